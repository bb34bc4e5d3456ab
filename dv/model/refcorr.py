"""Double-precision reference correlator and the correlation-loss measurement."""

import argparse
import sys

import numpy as np

from . import signals
from .cases import altboc_cfg, start_job
from .codes import CodeSlot, CodeStore, random_code, team_lfsr_slot
from .lane import CHUNK, LaneCfg, TAP_P, run_job

BLOCK_CHUNKS = 64


def snr(prompts):
    """Coherent SNR of a set of complex prompts: squared mean over the variance per component."""
    mean = np.mean(prompts)
    variance = np.mean(np.abs(prompts - mean) ** 2) / 2.0
    return np.abs(mean) ** 2 / variance


def loss_db(fixed, reference):
    return 10.0 * np.log10(snr(reference) / snr(fixed))


def jackknife(fixed, reference, groups=20):
    """Standard error of the loss figure by leaving out one group of integrations at a time."""
    count = len(fixed)
    edges = np.linspace(0, count, groups + 1).astype(int)
    values = []
    for group in range(groups):
        keep = np.ones(count, dtype=bool)
        keep[edges[group]:edges[group + 1]] = False
        values.append(loss_db(fixed[keep], reference[keep]))
    values = np.array(values)
    return np.sqrt((groups - 1) / groups * np.sum((values - values.mean()) ** 2))


def setup(kind, cn0_dbhz):
    codes = CodeStore()
    if kind == "l1":
        bits = random_code(1023, 21)
        codes.load_ram(0, bits)
        codes.set_slot(0, CodeSlot(length=1023))
        signal = signals.bpsk_signal(bits, doppler=1717.3, code_phase=400.7, cn0_dbhz=cn0_dbhz)
        stream = signals.l1_stream(seed=31)
        cfg = LaneCfg(int_len=1, code_len=1023, el_off=512, vel_off=1024)
        return codes, signal, stream, cfg, (0, 0)
    slots = []
    for index in range(4):
        codes.set_slot(8 + index, team_lfsr_slot(10230, 500 + index))
        slots.append(codes.code_bits(8 + index))
    signal = signals.altboc_signal(slots, doppler=-2222.2, code_phase=6000.3, cn0_dbhz=cn0_dbhz)
    stream = signals.e5_stream(intermediate=1.5e6, seed=32)
    cfg = altboc_cfg(8)
    cfg.sec_len = [0, 0, 0, 0]
    return codes, signal, stream, cfg, (0, 1)


def measure(kind="l1", integrations=400, cn0_dbhz=45.0):
    """Loss of the lane's prompt SNR against the double-precision correlator on the same samples."""
    codes, signal, stream, cfg, (lobe_index, component_index) = setup(kind, cn0_dbhz)
    job = start_job(signal, stream, 0, cfg)
    fixed = []
    reference = []
    boundary_sample = None
    chunk = 0
    block = None
    while len(fixed) < integrations:
        if chunk % BLOCK_CHUNKS == 0:
            block = signals.generate(stream, [signal], chunk * CHUNK, BLOCK_CHUNKS * CHUNK)
            block_levels = (2 * block[0] + 1) + 1j * (2 * block[1] + 1)
            block_start = chunk * CHUNK
        part = slice((chunk % BLOCK_CHUNKS) * CHUNK, (chunk % BLOCK_CHUNKS + 1) * CHUNK)
        samples = [(block[0][part], block[1][part])] * 2
        job.chunk = chunk
        result = run_job(job, samples, codes)
        if result.boundary:
            sample = chunk * CHUNK + result.offset
            if boundary_sample is not None:
                sums = result.dump_sums[lobe_index, TAP_P]
                fixed.append(sums[0] + 1j * sums[1])
                reference.append(double_reference(signal, stream, lobe_index, component_index,
                                                  boundary_sample, sample))
            boundary_sample = sample
        job.dyn = result.dyn
        chunk += 1
    fixed = np.array(fixed)
    reference = np.array(reference)
    if signal.lobes[lobe_index].components[component_index].quadrature:
        fixed = fixed / 1j
    return {"kind": kind, "integrations": integrations, "cn0_dbhz": cn0_dbhz,
            "loss_db": loss_db(fixed, reference), "stderr_db": jackknife(fixed, reference),
            "snr_fixed_db": 10 * np.log10(snr(fixed)), "snr_reference_db": 10 * np.log10(snr(reference))}


def double_reference(signal, stream, lobe_index, component_index, first, stop):
    """Prompt of one component over stream samples first..stop-1, wiped by the true phase."""
    codes_i, codes_q = signals.generate(stream, [signal], first, stop - first)
    levels = (2 * codes_i + 1) + 1j * (2 * codes_q + 1)
    n = np.arange(first, stop, dtype=np.float64)
    t = n / stream.rate
    lobe = signal.lobes[lobe_index]
    component = lobe.components[component_index]
    chip_phase = signal.chip_phase(t)
    replica = component.chips(chip_phase) / component.amplitude
    if component.quadrature:
        replica = replica / 1j
    cycles = (signal.carrier_cycles(t) + np.mod(n * (stream.offset_frequency() / stream.rate), 1.0)
              + stream.path_phase + lobe.phase + lobe.side * signal.subcarrier_ratio * chip_phase)
    return np.sum(levels * np.exp(-2j * np.pi * np.mod(cycles, 1.0)) * replica.real)


def main(argv=None):
    parser = argparse.ArgumentParser(description="measure the lane's correlation loss")
    parser.add_argument("--kind", choices=("l1", "altboc"), default="l1")
    parser.add_argument("--integrations", type=int, default=400)
    parser.add_argument("--cn0", type=float, default=45.0)
    parser.add_argument("--limit", type=float, default=None)
    args = parser.parse_args(argv)
    result = measure(args.kind, args.integrations, args.cn0)
    print("{kind}: loss {loss_db:.3f} dB (standard error {stderr_db:.3f} dB) over {integrations} "
          "integrations at {cn0_dbhz:.1f} dB-Hz, prompt SNR {snr_fixed_db:.2f} dB fixed, "
          "{snr_reference_db:.2f} dB double".format(**result))
    if args.limit is not None and not result["loss_db"] <= args.limit:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
