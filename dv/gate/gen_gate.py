#!/usr/bin/env python3
"""Short two-lane case folders for tb_top on the gate-level netlist."""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests" / "top"))

import gen_top  # noqa: E402
from gen_top import (STREAM_E5, STREAM_L1, Case, Channel, await_records,  # noqa: E402
                     build_streams, closing_checks, signals, stop_all)


def case_gate_two_lane():
    """Two channels a band with two dumps each, so that chunks wait for both lanes at once."""
    case = Case("gate_two_lane", lanes=2)
    l1 = signals.l1_stream(seed=41)
    e5 = signals.e5_stream(seed=42)
    start_chunk = 3
    channels = [
        Channel(case, 0, STREAM_L1, l1, 0, 101, start_chunk, 2, 1500.0, secondary=10, extra=2),
        Channel(case, 1, STREAM_L1, l1, 1, 102, start_chunk, 2, -2200.0, sym_per_chip=2,
                extra=2),
        Channel(case, 4, STREAM_E5, e5, 2, 104, start_chunk + 1, 2, 900.0, source=1,
                secondary=20, extra=2),
        Channel(case, 5, STREAM_E5, e5, 3, 105, start_chunk + 1, 2, -3100.0, chip_rate=10.23e6,
                extra=2),
    ]
    build_streams(case, {STREAM_L1: l1, STREAM_E5: e5}, channels, margin=2, extra=2)

    script = case.script
    script.wait(0x1000)
    script.add("samples", "l1", "1")
    script.add("samples", "e5", "1")
    case.setup()
    case.load_codes()
    for channel in channels:
        case.commit(channel.ch, channel.cfg, channel.loop_cfg)
    script.add("wait_samples", "l1", "%x" % gen_top.CHUNK, "%x" % 0x10000)
    for channel in channels:
        case.start(channel.ch, channel.start_chunk, channel.nco, channel.state["carr_rate"],
                   channel.state["code_rate"], lfsr=channel.lfsr)
    script.note("three channels held at once, so the second lane holds jobs")
    mask = sum(1 << channel.ch for channel in channels)
    script.add("busy_together", "3", "%x" % mask, "%x" % 0x20000)
    for channel in channels:
        case.track(channel.ch, channel.cfg, channel.loop_cfg, channel.start_chunk, channel.state,
                   channel.chunks, channel.dumps)
    await_records(case)
    stop_all(case, channels)
    closing_checks(case)
    return case


CASES = {"gate_two_lane": case_gate_two_lane}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    case = CASES[args.case]()
    case.write(args.out, "dv/gate/gen_gate.py --case %s" % args.case)
    mandatory = sum(1 for _, flags in case.records if not flags & 1)
    print("%s: %d expected dump records, %d mandatory" % (args.case, len(case.records), mandatory))
    return 0


if __name__ == "__main__":
    sys.exit(main())
