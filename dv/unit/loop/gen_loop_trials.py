#!/usr/bin/env python3
"""Closed-loop trials of the loop unit at dump level.

A small signal model turns the tracking errors into discriminator sets, the reference model of
the loop answers them, and its updates move the replica. The trial outcome (main peak, lock
sequence) is checked here on the model; the testbench then replays the same sets and checks the
design's updates bit for bit against the model's, so the design takes the same path.

The discriminator shapes are textbook forms, not the split correlator statistics of the combiner:
a normalized early-minus-late power envelope of a triangular correlation, a subcarrier
discriminator sin(2 * theta) with theta the subcarrier phase error, four-quadrant carrier phase
and a per-dump phase difference for the FLL, each with Gaussian noise.
"""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from gen_loop_cases import (AID_CTL, AID_LIMIT, AID_RATE, COAST, FLOCK, SETTLE,  # noqa: E402
                            SIDEPEAK, Bench, chan_addr)
from model.loop import (MODE_CODE_ONLY, MODE_COAST, MODE_FLL, MODE_PLL,  # noqa: E402
                        MODE_SUBCARRIER, to_signed)

FS = 81.84e6
SAMPLES = 81840
PERIOD = SAMPLES / FS
CHIP_RATE = 10.23e6
CARRIER = 1191.795e6
RATIO = 1.5
EL_SPACING = 0.3
WORD = 2.0 ** 32
NOMINAL = round(CHIP_RATE / FS * WORD)


def gain_field(value):
    """Gain field (shift, mantissa) closest to a gain of `value` per discriminator unit."""
    for shift in range(32):
        mantissa = round(value * 2.0 ** (shift - 12))
        if 1024 <= mantissa < 2048:
            return (shift << 11) | mantissa
    raise ValueError(value)


def clip16(value):
    return max(-32768, min(32767, int(round(value))))


def triangle(offset):
    return max(0.0, 1.0 - abs(offset))


def envelope_disc(error):
    early, late = triangle(error - EL_SPACING / 2), triangle(error + EL_SPACING / 2)
    power = early * early + late * late
    return 0.0 if power == 0 else (early * early - late * late) / power


def wrap_cycles(value):
    return value - math.floor(value + 0.5)


def loop_cfg(pll_bandwidth=15.0, dll_loop=0.02, narrow_loop=0.004, sdll_loop=0.04):
    omega = pll_bandwidth / 0.7845
    unit = WORD / FS
    code_slope = 32768.0 * 2.0 / (1.0 - EL_SPACING / 2)
    sc_slope = 32768.0 * 4.0 * math.pi * RATIO
    return dict(
        loop_closed=1,
        pll_k1=gain_field(2.4 * omega * unit), pll_k2=gain_field(1.1 * omega ** 2 * PERIOD * unit),
        pll_k3=gain_field(omega ** 3 * PERIOD ** 2 * unit),
        fll_k1=gain_field(0.005 * unit / PERIOD), fll_k2=gain_field(0.0002 * unit / PERIOD),
        dll_k1=gain_field(dll_loop / (code_slope * SAMPLES / WORD)),
        dll_k2=gain_field(narrow_loop / (code_slope * SAMPLES / WORD)),
        sdll_k1=gain_field(sdll_loop / sc_slope * WORD),
        sc_half_period=round(65536 / (2 * RATIO)),
        code_rate_nominal=NOMINAL, carrier_to_code=round(CHIP_RATE / CARRIER * WORD))


class Truth:
    """One channel's signal and replica, advanced one dump at a time."""

    def __init__(self, bench, ch, split, cfg, doppler, code_error, rng, noise=1.0):
        self.bench, self.ch, self.split, self.cfg, self.rng = bench, ch, split, cfg, rng
        self.doppler = doppler
        self.code_error = code_error
        self.phase_error = rng.random()
        self.noise = noise
        self.code_lock = 1
        self.signal = True
        self.force_sc = None
        self.gen = rng.randint(0, 3)
        self.carr = round(doppler * WORD / FS)
        self.code = round(NOMINAL * (1 + doppler / CARRIER))
        bench.init(ch, self.gen, self.carr, self.code)
        self.sc = 0
        self.modes = []
        self.events = []
        self.form = None
        self.warm = 16

    def fine_error(self):
        return self.code_error - self.sc / WORD

    def step(self):
        rng = self.rng
        # the replica ran the last update's rates over this dump
        freq_error = self.doppler - self.carr * FS / WORD
        step_cycles = freq_error * PERIOD
        self.phase_error = wrap_cycles(self.phase_error + step_cycles)
        true_chips = CHIP_RATE * (1 + self.doppler / CARRIER) * PERIOD
        self.code_error += true_chips - self.code * SAMPLES / WORD

        amplitude = triangle(self.code_error) if self.signal else 0.0
        sigma = self.noise
        code = envelope_disc(self.code_error) * 32768 * (amplitude > 0)
        sc_theta = 2 * math.pi * RATIO * self.fine_error()
        sc = 32768 * math.sin(2 * sc_theta) * amplitude * amplitude
        if self.force_sc is not None:
            sc = self.force_sc
        pll = self.phase_error * 65536 * (amplitude > 0)
        fll = step_cycles * 65536 * (amplitude > 0)
        phase_lock = int(self.signal and abs(self.phase_error) < 0.08)
        # the combiner restarts its detectors at a start and when a split channel changes
        # between the envelope and the coherent form, and holds both indicators low meanwhile
        mode = self.modes[-1] if self.modes else MODE_CODE_ONLY
        form = self.split and mode not in (MODE_CODE_ONLY, 0)
        if form != self.form:
            self.form, self.warm = form, 16
        if self.warm:
            self.warm -= 1
            self.code_lock_seen = 0
            phase_lock = 0
        else:
            self.code_lock_seen = int(self.signal and self.code_lock)
        fields = dict(code_disc=clip16(code + rng.gauss(0, 600 * sigma)),
                      sc_disc=clip16(sc + rng.gauss(0, 2500 * sigma)),
                      pll_disc=clip16(pll + rng.gauss(0, 600 * sigma)),
                      fll_disc=clip16(fll + rng.gauss(0, 200 * sigma)),
                      sp_disc=clip16(rng.gauss(0, 300)),
                      code_lock=self.code_lock_seen, phase_lock=phase_lock)
        disc = self.bench.make_disc(self.ch, self.cfg, self.split, **fields)
        out = self.bench.dump(disc)
        ctl = out["ctl"]
        self.carr = to_signed(ctl["carr_rate"], 32)
        self.code = ctl["code_rate"]
        self.sc = to_signed(ctl["sc_offset"], 32)
        self.modes.append(ctl["mode"])
        if out["irq_lock"] or out["irq_coast_timeout"]:
            self.events.append((len(self.modes), out["irq_lock"], out["irq_coast_timeout"]))


def require(condition, text):
    if not condition:
        raise SystemExit("loop trials: " + text)


def run_interleaved(truths, dumps, before=None):
    for index in range(dumps):
        for truth in truths:
            if before is not None:
                before(truth, index)
            truth.step()


def scenario_sidepeak(bench, trials=24, dumps=420):
    """AltBOC starts within half a chip, some on the direct-tracking side peaks at a third of a
    chip; every trial must settle on the main peak, also after a forced subcarrier slip."""
    rng = bench.rng
    bench.write(SETTLE, 0x0014_0C00)
    bench.write(SIDEPEAK, 0x0000_0003)
    cfg = loop_cfg()
    starts = [-0.5, 0.5, -1 / 3, 1 / 3, -0.34, 0.34, 0.0]
    starts += [rng.uniform(-0.5, 0.5) for _ in range(trials - len(starts))]
    truths = [Truth(bench, ch * 5 % 128, 1, cfg, rng.uniform(-4000, 4000), start, rng)
              for ch, start in enumerate(starts)]

    def slip(truth, index):
        # a burst that drives the subcarrier loop past the quarter period in a third of the trials
        truth.force_sc = 32767 if truth.ch % 3 == 0 and 200 <= index < 300 else None

    run_interleaved(truths, dumps, slip)
    worst = 0.0
    for truth in truths:
        tail = truth.modes[-40:]
        require(all(mode == MODE_SUBCARRIER for mode in tail),
                "channel %d ends in modes %s" % (truth.ch, sorted(set(tail))))
        require(abs(truth.fine_error()) < 0.05,
                "channel %d ends %.3f chip off the main peak" % (truth.ch, truth.fine_error()))
        worst = max(worst, abs(truth.fine_error()))
    slipped = [truth for truth in truths if truth.ch % 3 == 0]
    steps = sum(bench.loop.state[truth.ch].sp_steps for truth in slipped)
    require(steps > 0, "the forced slips gave no side-peak step")
    for truth in truths:
        bench.read(chan_addr(truth.ch, 2))
    print("sidepeak: %d trials on the main peak, largest fine-delay offset %.4f chip, %d side-peak steps"
          % (len(truths), worst, steps))


def scenario_outage(bench, dumps=1000):
    """Lock loss and C/N0 outages with the monitor on: aided and unaided coasts, aiding switched
    on while locked, an aiding jump and a coast past the time limit."""
    rng = bench.rng
    bench.write(SETTLE, 0x000A_1000)
    bench.write(FLOCK, 0x0005_0400)
    bench.write(COAST, 0x0014_012C)
    bench.write(AID_LIMIT, round(40.0 * WORD / FS))
    cfg = loop_cfg()
    names = ["aided", "unaided", "switch_on", "jump", "timeout", "split"]
    truths = []
    for index, name in enumerate(names):
        truth = Truth(bench, 40 + index, int(name == "split"), cfg, rng.uniform(-3000, 3000),
                      rng.uniform(-0.1, 0.1), rng, noise=0.5)
        truth.name = name
        truths.append(truth)
        bench.write(chan_addr(truth.ch, AID_CTL), 2)

    def aid_word(truth, error_hz=1.5):
        return round((truth.doppler + error_hz) * WORD / FS) & 0xFFFFFFFF

    def script(truth, index):
        name = truth.name
        # a slow Doppler ramp on every channel
        truth.doppler += 0.05 if name != "unaided" else 0.0
        if name in ("aided", "jump", "timeout") and index >= 100:
            if index == 100:
                bench.write(chan_addr(truth.ch, AID_CTL), 3)
            if name == "jump" and index == 400:
                # a step of the receiver clock moves signal and aiding together
                truth.doppler += 200.0
                truth.jump_word = aid_word(truth)
            if name == "jump" and index == 401:
                truth.rate_at_jump = truth.carr & 0xFFFFFFFF
            bench.write(chan_addr(truth.ch, AID_RATE), aid_word(truth))
        if name == "switch_on" and index == 300:
            bench.write(chan_addr(truth.ch, AID_RATE), aid_word(truth))
            bench.write(chan_addr(truth.ch, AID_CTL), 3)
            truth.rate_before = truth.carr
        if name == "switch_on" and index == 301:
            truth.rate_after = truth.carr
        outage = {"aided": (200, 350), "unaided": (200, 260), "timeout": (200, 880),
                  "split": (250, 300)}.get(name)
        truth.signal = outage is None or not outage[0] <= index < outage[1]
        if name == "split" and 150 <= index < 170:
            truth.phase_error = wrap_cycles(truth.phase_error + 0.3)

    run_interleaved(truths, dumps, script)
    by_name = {truth.name: truth for truth in truths}
    for name in ("aided", "unaided", "split"):
        truth = by_name[name]
        require(MODE_COAST in truth.modes, "%s never coasts" % name)
        require(truth.modes[-1] in (MODE_PLL, MODE_SUBCARRIER),
                "%s ends in mode %d" % (name, truth.modes[-1]))
        after = truth.modes[truth.modes.index(MODE_COAST):]
        require(MODE_FLL in after, "%s recovers without the FLL" % name)
        require(any(event[1] for event in truth.events), "%s raised no lock event" % name)
    truth = by_name["split"]
    require(MODE_FLL in truth.modes[150:200], "split channel keeps the PLL through a phase slip")
    settled = truth.modes.index(MODE_SUBCARRIER)
    require(MODE_COAST not in truth.modes[settled:settled + 40],
            "split channel coasts while the combiner restarts its indicators")
    truth = by_name["switch_on"]
    jump = abs(truth.rate_after - truth.rate_before) * FS / WORD
    require(jump < 20.0, "switching aiding on moved the carrier by %.1f Hz" % jump)
    truth = by_name["timeout"]
    timeouts = sum(event[2] for event in truth.events)
    require(timeouts == 1, "%d coast time-outs in one outage" % timeouts)
    require(MODE_CODE_ONLY in truth.modes[500:560], "the time-out did not return to code-only")
    truth = by_name["jump"]
    aid = truth.jump_word
    require(truth.rate_at_jump == aid, "the aiding jump left the carrier at %08x, aiding %08x"
            % (truth.rate_at_jump, aid))
    require(truth.modes[-1] == MODE_PLL, "jump channel ends in mode %d" % truth.modes[-1])
    for truth in truths:
        bench.read(chan_addr(truth.ch, 2))
    bench.read(0x5)
    print("outage: modes at the end %s, aiding switch moved the carrier %.2f Hz, jump aid %08x"
          % ([truth.modes[-1] for truth in truths], jump, aid))


SCENARIOS = dict(sidepeak=scenario_sidepeak, outage=scenario_outage)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--case", choices=sorted(SCENARIOS), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    bench = Bench(args.seed)
    SCENARIOS[args.case](bench)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "ops.txt").write_text("\n".join(bench.lines) + "\nE\n")


if __name__ == "__main__":
    main()
