#!/usr/bin/env python3
"""Closed-loop dump-level runs of rb_comb and rb_loop in the compiled harness."""

import argparse
import concurrent.futures
import math
import os
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT))

from dv.model import dumpgen  # noqa: E402
from dv.model.comb import Combiner  # noqa: E402
from dv.model.packing import Package  # noqa: E402

LANES = 8
MODE_OPEN, MODE_CODE_ONLY, MODE_FLL, MODE_PLL, MODE_SUBCARRIER, MODE_COAST = range(6)
MODE_NAMES = ("open", "code-only", "fll", "pll", "subcarrier", "coast")
MASK32 = (1 << 32) - 1


def gain_field(value):
    """Gain register value closest to `value` (a term of value * e), with the finest shift that fits."""
    if value <= 0:
        return 0
    for shift in range(31, -1, -1):
        mantissa = int(round(value * 2.0 ** (shift - 12)))
        if mantissa <= 2047:
            if mantissa == 0:
                return 0
            return (shift << 11) | mantissa
    raise ValueError(f"gain {value} too large")


def gain_value(field):
    return (field & 0x7FF) * 2.0 ** (12 - (field >> 11))


def layout(package, type_name):
    """Least significant bit and width of each field of a packed struct."""
    kind = package.types[type_name]
    fields = {}
    position = kind.width
    for name, field_type in kind.fields:
        position -= field_type.width
        fields[name] = (position, field_type.width)
    return fields


def field(bits, place):
    position, width = place
    return (bits >> position) & ((1 << width) - 1)


class Harness:
    """The compiled harness on a pipe: start initializations and dumps in, updates and records out."""

    def __init__(self, binary, package):
        self.package = package
        self.update_fields = layout(package, "nco_update_t")
        self.ctl_fields = layout(package, "nco_ctl_t")
        self.process = subprocess.Popen([str(binary)], stdin=subprocess.PIPE, stdout=subprocess.PIPE,
                                        text=True, bufsize=1)
        self.lines = []
        self.cycles = 0

    def init(self, channel, gen, carr_rate, code_rate):
        self.lines.append(f"I {channel:x} {gen:x} {carr_rate & MASK32:x} {code_rate & MASK32:x}\n")

    def dump(self, lane, bits):
        self.lines.append(f"D {lane} {bits:x}\n")

    def write(self, unit, address, data):
        """Register write to unit "l" (loop) or "c" (combiner) at its word address."""
        self.lines.append(f"W {unit} {address:x} {data & MASK32:x}\n")

    def e5_mode(self, sideband):
        self.lines.append(f"M {int(sideband)}\n")

    def read(self, unit, address):
        self.process.stdin.write("".join(self.lines) + f"X {unit} {address:x} 0\n")
        self.process.stdin.flush()
        self.lines = []
        line = self.process.stdout.readline()
        if not line.startswith("V "):
            raise RuntimeError("harness: " + line.strip())
        return int(line[2:], 16)

    def go(self):
        self.lines.append("G\n")
        self.process.stdin.write("".join(self.lines))
        self.process.stdin.flush()
        self.lines = []
        updates, records = [], []
        while True:
            line = self.process.stdout.readline()
            if not line:
                raise RuntimeError("harness ended during a batch")
            if line.startswith("U "):
                updates.append(self.decode_update(int(line[2:], 16)))
            elif line.startswith("R "):
                bits = int(line[2:], 16)
                records.append(decode_record(self.package, bits & ((1 << 128) - 1), bits >> 128))
            elif line.startswith("E "):
                self.cycles, self.lock_events, self.coast_events = (int(word) for word in line[2:].split())
                return updates, records
            elif "failed" in line or "Error" in line or "error" in line:
                raise RuntimeError("harness: " + line.strip())
            else:
                print(line.rstrip())

    def decode_update(self, bits):
        ctl_bits = field(bits, self.update_fields["ctl"])
        update = {name: field(bits, self.update_fields[name]) for name in ("ch", "gen", "write")}
        update["ctl_bits"] = ctl_bits
        update["ctl"] = {name: field(ctl_bits, self.ctl_fields[name])
                         for name in ("carr_rate", "code_rate", "sc_offset", "mode", "epoch_delta", "sec_delta")}
        return update

    def close(self):
        try:
            self.process.stdin.write("Q\n")
            self.process.stdin.flush()
        except BrokenPipeError:
            pass
        self.process.wait(timeout=30)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def decode_record(package, beat0, beat1):
    header = layout(package, "rec_header_t")
    return {
        "ch": field(beat0, header["ch"]),
        "gen": field(beat0, header["gen"]),
        "seq": field(beat0, header["seq"]),
        "code_disc": signed(beat1, 16),
        "pll_disc": signed(beat1 >> 16, 16),
        "fll_disc": signed(beat1 >> 32, 16),
        "sc_disc": signed(beat1 >> 48, 16),
        "cn0": ((beat1 >> 64) & 0xFFFF) / 256.0,
        "phase_lock": (beat1 >> 80) & 1,
        "code_lock": (beat1 >> 81) & 1,
        "mode": (beat1 >> 82) & 7,
        "sc_offset": signed(beat1 >> 96, 32),
    }


class DumpPacker:
    """Packs dump_t quickly: the fixed fields once, the varying ones at their bit offsets."""

    VARYING = ("ch", "gen", "chunk", "offset", "ctl", "sums")

    def __init__(self, package, fixed):
        self.package = package
        self.offsets = layout(package, "dump_t")
        self.fixed = package.pack("dump_t", {key: value for key, value in fixed.items() if key not in self.VARYING})

    def pack(self, channel, gen, chunk, offset, ctl_bits, sums):
        words = (sums[..., 1].astype(np.int64) & MASK32) << 32 | (sums[..., 0].astype(np.int64) & MASK32)
        sums_bits = int.from_bytes(words.reshape(-1).astype("<u8").tobytes(), "little")
        bits = self.fixed | sums_bits << self.offsets["sums"][0]
        bits |= ctl_bits << self.offsets["ctl"][0]
        for name, value in (("ch", channel), ("gen", gen), ("chunk", chunk), ("offset", offset)):
            position, width = self.offsets[name]
            bits |= (value & ((1 << width) - 1)) << position
        return bits


class Setup:
    """Signal, channel configuration and loop gains of one kind of run."""

    def __init__(self, kind, el_offset, vel_offset, dll_norm=1, dll_type=0, signal="altboc"):
        self.kind = kind
        self.signal = signal
        self.ms = 1
        self.lobe_ratio = 3072
        self.lobe_phase = 0
        self.sc_half_period = 21845
        if kind != "split":
            self.spec = dumpgen.SignalSpec(kind="bpsk", pilot_power=0.5, data_power=0.5)
            self.lobe_ratio = self.sc_half_period = 0
        elif signal == "altboc":
            self.spec = dumpgen.SignalSpec(kind="split", pilot_power=0.25, data_power=0.25)
        elif signal == "sideband":
            # E5a and E5b from separate RF paths, each stream at half the full-band rate
            self.spec = dumpgen.SignalSpec(kind="split", pilot_power=0.25, data_power=0.25,
                                           sample_rate=dumpgen.RATE_L1, path_phase=SIDEBAND_PATH_PHASE)
        elif signal == "boc11":
            # sine-phased BOC(1,1) pilot over 4 ms integrations, lower lobe half a cycle from the upper
            self.ms = 4
            self.spec = dumpgen.SignalSpec(kind="split", pilot_power=0.5, data_power=0.0,
                                           sample_rate=dumpgen.RATE_L1, chip_rate=dumpgen.CHIP_RATE_L1,
                                           carrier=dumpgen.CARRIER_L1, ratio=1.0, lobe_phase=0.5)
            self.lobe_ratio = 2048
            self.lobe_phase = 32768
            self.sc_half_period = 32768
        self.el_offset = el_offset
        self.vel_offset = vel_offset
        self.offsets = np.zeros(6)
        self.offsets[dumpgen.TAP_E], self.offsets[dumpgen.TAP_L] = el_offset, -el_offset
        self.offsets[dumpgen.TAP_VE], self.offsets[dumpgen.TAP_VL] = vel_offset, -vel_offset
        self.samples = int(round(self.spec.sample_rate * self.ms * 1e-3))
        self.nominal = int(round(self.spec.chip_rate / self.spec.sample_rate * 2 ** 32))
        self.carrier_to_code = int(round(self.spec.chip_rate / self.spec.carrier * 2 ** 32))
        self.cfg = {
            "dll_type": dll_type, "dll_norm": dll_norm, "pll_type": 1, "loop_closed": 1,
            "dump_ms_log2": int(round(math.log2(self.ms))), "cn0_threshold": 30, "lobe_phase": self.lobe_phase,
            "code_rate_nominal": self.nominal, "carrier_to_code": self.carrier_to_code,
            "pli_threshold": 0x4000, "sc_half_period": self.sc_half_period,
        }

    def set_carrier_loop(self, pll_bandwidth, fll_alpha):
        """Third-order PLL of noise bandwidth `pll_bandwidth` Hz and a first-order FLL assist."""
        t = self.ms * 1e-3
        omega = pll_bandwidth / 0.7845
        scale = 2.0 ** 32 / self.spec.sample_rate
        self.cfg["pll_k1"] = gain_field(2.4 * omega * scale)
        self.cfg["pll_k2"] = gain_field(1.1 * omega ** 2 * t * scale)
        self.cfg["pll_k3"] = gain_field(omega ** 3 * t * t * scale)
        self.cfg["fll_k1"] = gain_field(fll_alpha * 2.0 ** 32 / self.samples)
        self.cfg["fll_k2"] = 0

    def code_slope(self):
        """Slope of the normalized envelope discriminator at zero error, Q1.15 per chip."""
        d = self.el_offset
        return 2.0 / (1.0 - d) * 32768.0

    def dll_gain_field(self, loop_gain):
        """dll gain whose first-order loop moves the code by `loop_gain` of the error per dump."""
        return gain_field(loop_gain * 2.0 ** 32 / (self.samples * self.code_slope()))

    def sc_moments(self, cn0_dbhz):
        """Slope, variance and mean denominator of the subcarrier discriminator at zero error.

        Early and late are the split prompt with the subcarrier turned an
        eighth of a cycle either way, so each has the mean of the split prompt
        and, with independent lobes, the noise of one lobe sum, uncorrelated
        between the two (the split correlator paper, section III, equations
        16 to 18, with the subcarrier spacing at an eighth of a cycle).
        """
        generator = dumpgen.DumpGenerator(self.spec, self.offsets, 0)
        amplitude = float(generator.component_amplitude(cn0_dbhz, self.spec.pilot_power)) * self.samples
        sigma2 = generator.sigma(self.ms) ** 2
        slope = 4.0 * amplitude ** 2 * 2.0 * np.pi * self.spec.ratio
        variance = dumpgen.nelp_variance(amplitude, amplitude, sigma2, 0.0)
        power = 2.0 * amplitude ** 2 + 4.0 * sigma2
        return slope, variance, power

    def sdll_gain_field(self, loop_gain, cn0_dbhz):
        slope, _, power = self.sc_moments(cn0_dbhz)
        return gain_field(loop_gain * 2.0 ** 32 / (32768.0 * slope / power))

    def fixed_fields(self):
        return {
            "split": 1 if self.kind == "split" else 0,
            "lobe_ratio": self.lobe_ratio,
            "int_len": 1,
            "cfg": self.cfg,
        }


class Run:
    """Trials on channels 0 to n-1 of one harness, started together and stepped one integration at a time."""

    def __init__(self, harness, setup, trials, gen=1):
        self.harness = harness
        self.setup = setup
        self.trials = trials
        self.count = trials.count
        self.gen = gen
        self.ctl = [None] * self.count
        self.ctl_bits = [0] * self.count
        self.packer = DumpPacker(harness.package, setup.fixed_fields())
        self.seq = [0] * self.count
        self.sync_corrections = 0

    def start(self, carr_rate, code_rate):
        for channel in range(self.count):
            self.harness.init(channel, self.gen, int(carr_rate[channel]), int(code_rate[channel]))
        updates, records = self.harness.go()
        if records or len(updates) != self.count:
            raise RuntimeError(f"start: {len(updates)} updates and {len(records)} records")
        self._take(updates)

    def _take(self, updates):
        seen = set()
        carr = np.zeros(self.count, dtype=np.int64)
        code = np.zeros(self.count, dtype=np.int64)
        offset = np.zeros(self.count, dtype=np.int64)
        for update in updates:
            channel = update["ch"]
            if channel in seen or channel >= self.count or update["gen"] != self.gen or not update["write"]:
                raise RuntimeError(f"unexpected update {update}")
            seen.add(channel)
            self.ctl[channel] = update["ctl"]
            self.sync_corrections += bool(update["ctl"]["epoch_delta"] or update["ctl"]["sec_delta"])
            self.ctl_bits[channel] = update["ctl_bits"]
        if len(seen) != self.count:
            raise RuntimeError(f"{self.count - len(seen)} channels got no update")
        for channel, ctl in enumerate(self.ctl):
            carr[channel] = signed(ctl["carr_rate"], 32)
            code[channel] = ctl["code_rate"]
            offset[channel] = signed(ctl["sc_offset"], 32)
        self.trials.apply(carr, code, offset)

    def step(self):
        boundary = self.trials.boundary + self.trials.samples
        sums = self.trials.step()
        self.dumped = (boundary, sums, [dict(ctl) for ctl in self.ctl])
        for channel in range(self.count):
            chunk, offset = divmod(int(boundary[channel]), dumpgen.CHUNK_SAMPLES)
            bits = self.packer.pack(channel, self.gen, chunk, offset, self.ctl_bits[channel], sums[channel])
            self.harness.dump(channel % LANES, bits)
        updates, records = self.harness.go()
        if len(records) != self.count:
            raise RuntimeError(f"{len(records)} records for {self.count} dumps")
        for record in records:
            channel = record["ch"]
            if record["seq"] != self.seq[channel] or record["gen"] != self.gen:
                raise RuntimeError(f"channel {channel}: record seq {record['seq']} gen {record['gen']}, "
                                   f"expected seq {self.seq[channel]} gen {self.gen}")
            self.seq[channel] = (self.seq[channel] + 1) & 0xFFFF
        self._take(updates)
        return records

    def modes(self):
        return np.array([ctl["mode"] for ctl in self.ctl])

    def write_loop(self, address, data):
        self.harness.write("l", address, data)


def aid_word(doppler, setup):
    return int(round(doppler / setup.spec.sample_rate * 2 ** 32))


def aid_rate_address(channel):
    return 0x8000 + 16 * channel


def aid_ctl_address(channel):
    return 0x8000 + 16 * channel + 1


SIDEBAND_PATH_PHASE = 0.3
SB_CAL = 0
COMB_CN0 = 0x08 // 4
LOOP_FLOCK = 0x04 // 4
LOOP_COAST = 0x08 // 4
LOOP_EVENTS = 0x14 // 4


def altboc_setup(cn0_dbhz, sdll_loop, narrow_loop, wide_loop=0.02, signal="altboc"):
    """AltBOC(15,10): E-L 0.3 chip, very early and late at half a subcarrier period."""
    setup = Setup("split", el_offset=154 / 1024, vel_offset=341 / 1024, signal=signal)
    setup.set_carrier_loop(10.0, 0.005)
    setup.cfg["dll_k1"] = setup.dll_gain_field(wide_loop)
    setup.cfg["dll_k2"] = setup.dll_gain_field(narrow_loop)
    setup.cfg["sdll_k1"] = setup.sdll_gain_field(sdll_loop, cn0_dbhz)
    return setup


def start_trials(setup, count, code_error, cn0_dbhz, seed, doppler_span=3000.0, frequency_offset=5.0,
                 doppler_rate=0.0, doppler_center=0.0):
    rng = np.random.Generator(np.random.PCG64(seed))
    generator = dumpgen.DumpGenerator(setup.spec, setup.offsets, seed)
    doppler = doppler_center + rng.uniform(-doppler_span, doppler_span, count)
    truth = dumpgen.Truth(code_error=np.asarray(code_error, dtype=float).copy(),
                          phase_error=rng.uniform(0, 1, count), doppler=doppler,
                          doppler_rate=np.full(count, doppler_rate))
    carr = np.round((doppler + rng.uniform(-frequency_offset, frequency_offset, count))
                    / setup.spec.sample_rate * 2 ** 32)
    code = np.full(count, setup.nominal) + np.floor(carr * setup.carrier_to_code / 2 ** 32)
    trials = dumpgen.Trials(generator, truth, carr, code, setup.ms, cn0_dbhz, seed + 1)
    return trials, carr, code


def harness_binary():
    if os.environ.get("DL_BINARY"):
        return Path(os.environ["DL_BINARY"])
    built = subprocess.run([str(ROOT / "dv" / "dumplevel" / "build.sh")], capture_output=True, text=True)
    if built.returncode != 0:
        print(built.stdout + built.stderr)
        raise SystemExit("test failed: the dump-level harness did not build")
    return Path(built.stdout.strip().splitlines()[-1])


def package():
    return Package(os.environ.get("DL_PACKAGE", str(ROOT / "rtl" / "pkg" / "rb_pkg.sv")))


def first_order_jitter(loop_gain, variance, slope):
    """Steady-state jitter of a first-order loop: 2 B_L T D / S^2 with B_L T = G / (2 (2 - G))."""
    return math.sqrt(loop_gain / (2.0 - loop_gain) * variance / slope ** 2)


def nemlp_moments(amplitude, sigma2, spacing, acf):
    """Slope (per chip) and variance at zero error of |E|^2 - |L|^2 for one correlator."""
    step = 1e-4
    mean = lambda delta: amplitude ** 2 * (acf(delta - spacing) ** 2 - acf(delta + spacing) ** 2)  # noqa: E731
    slope = (mean(step) - mean(-step)) / (2 * step)
    mean_e = amplitude * acf(-spacing)
    variance = dumpgen.nelp_variance(mean_e, mean_e, sigma2, acf(2 * spacing))
    power = 2 * amplitude ** 2 * acf(spacing) ** 2 + 4 * sigma2  # mean of |E|^2 + |L|^2
    return slope, variance, power


def bpsk_jitter(binary, arguments):
    """Single-lobe BPSK(10) pilot at 45 dB-Hz: code jitter of the normalized NEMLP DLL against theory."""
    setup = Setup("bpsk", el_offset=0.25, vel_offset=0.5)
    setup.set_carrier_loop(10.0, 0.02)
    loop_gain = 0.01
    setup.cfg["dll_k1"] = setup.dll_gain_field(loop_gain)
    trials_count = arguments.trials
    rng = np.random.Generator(np.random.PCG64(arguments.seed))
    generator = dumpgen.DumpGenerator(setup.spec, setup.offsets, arguments.seed)
    doppler = rng.uniform(-2000, 2000, trials_count)
    truth = dumpgen.Truth(code_error=rng.uniform(-0.02, 0.02, trials_count),
                          phase_error=rng.uniform(0, 1, trials_count),
                          doppler=doppler, doppler_rate=np.zeros(trials_count))
    carr = np.round((doppler + rng.uniform(-5, 5, trials_count)) / setup.spec.sample_rate * 2 ** 32)
    code = np.full(trials_count, setup.nominal) + np.round(carr * setup.carrier_to_code / 2 ** 32)
    trials = dumpgen.Trials(generator, truth, carr, code, setup.ms, arguments.cn0, arguments.seed + 1)
    harness = Harness(binary, package())
    run = Run(harness, setup, trials)
    run.start(carr, code)
    errors = []
    for index in range(arguments.ms):
        run.step()
        if index >= arguments.settle:
            errors.append(trials.fine_error().copy())
    harness.close()
    errors = np.array(errors)

    # theory: NEMLP of one lobe, normalized by the mean power at zero error
    amplitude = generator.component_amplitude(arguments.cn0, setup.spec.pilot_power) * setup.samples
    sigma2 = generator.sigma(setup.ms) ** 2
    slope, variance, power = nemlp_moments(amplitude, sigma2, setup.el_offset, dumpgen.acf_bpsk)
    actual_gain = gain_value(setup.cfg["dll_k1"]) * setup.samples * 32768.0 * slope / power / 2 ** 32
    theory = first_order_jitter(actual_gain, variance, slope)

    # the thesis's closed form for the NEMLP DLL (section 3.5, equation 3.65 with unit slope)
    bandwidth = actual_gain / (2.0 * (2.0 - actual_gain)) / (setup.ms * 1e-3)
    spacing = 2.0 * setup.el_offset
    density = 10.0 ** (arguments.cn0 / 10.0) * setup.spec.pilot_power * quantization_loss(generator)
    closed = math.sqrt(bandwidth * spacing / (2.0 * density)
                       * (1.0 + 2.0 / ((2.0 - spacing) * setup.ms * 1e-3 * density)))
    print(f"  noise bandwidth {bandwidth:.2f} Hz; closed form of the thesis {closed:.5f} chip")
    return report_jitter("BPSK(10) NEMLP", errors, theory, arguments)


def quantization_loss(generator):
    """Fraction of C/N0 left after the front end's quantizer and the wipeoff table."""
    return generator.amplitude_gain ** 2 / generator.noise_power


def altboc_jitter(binary, arguments):
    """AltBOC(15,10) at 45 dB-Hz: jitter of the fine delay (code phase plus sc_offset) against theory."""
    sdll_loop, narrow_loop = 0.02, 0.001
    setup = altboc_setup(arguments.cn0, sdll_loop, narrow_loop)
    rng = np.random.Generator(np.random.PCG64(arguments.seed + 7))
    trials, carr, code = start_trials(setup, arguments.trials, rng.uniform(-0.01, 0.01, arguments.trials),
                                      arguments.cn0, arguments.seed)
    harness = Harness(binary, package())
    run = Run(harness, setup, trials)
    run.start(carr, code)
    errors = []
    for index in range(arguments.ms):
        run.step()
        if index >= arguments.settle:
            errors.append(trials.fine_error().copy())
    modes = run.modes()
    harness.close()
    errors = np.array(errors)
    print(f"  updates carrying a synchronization correction: {run.sync_corrections}")

    slope, variance, power = setup.sc_moments(arguments.cn0)
    loop_gain = gain_value(setup.cfg["sdll_k1"]) * 32768.0 * slope / power / 2 ** 32
    theory = first_order_jitter(loop_gain, variance, slope)
    print(f"  subcarrier loop gain {loop_gain:.4f} per dump (noise bandwidth "
          f"{loop_gain / (2 * (2 - loop_gain)) / (setup.ms * 1e-3):.2f} Hz), "
          f"discriminator noise {math.sqrt(variance) / slope:.4f} chip per dump")
    tracking = np.count_nonzero(modes == MODE_SUBCARRIER)
    print(f"  {tracking} of {len(modes)} channels in subcarrier mode at the end")
    return report_jitter("AltBOC(15,10) fine delay", errors, theory, arguments) and tracking == len(modes)


def pullin_errors(count, seed, ratio=1.5):
    """Initial code errors over the half-chip span, a fifth of them within 0.03 chip of a side peak."""
    rng = np.random.Generator(np.random.PCG64(seed))
    near = count // 5
    peak = 0.5 / ratio
    side = rng.choice([-1.0, 1.0], near) * np.minimum(0.5, peak + rng.uniform(-0.03, 0.03, near))
    spread = rng.uniform(-0.5, 0.5, count - near)
    spread[:2] = (-0.5, 0.5)
    return np.concatenate((side, spread))


def pullin(binary, arguments, setup, name, prepare=None, frequency_offset=5.0, doppler_span=3000.0,
           doppler_center=0.0):
    """Start every trial off by up to half a chip and count those that end on the main peak."""
    start = pullin_errors(arguments.trials, arguments.seed + 11, setup.spec.ratio)
    trials, carr, code = start_trials(setup, arguments.trials, start, arguments.cn0, arguments.seed,
                                      doppler_span=doppler_span, frequency_offset=frequency_offset,
                                      doppler_center=doppler_center)
    harness = Harness(binary, package())
    run = Run(harness, setup, trials)
    if prepare:
        prepare(harness)
    run.start(carr, code)
    window = min(100, arguments.ms // 4)
    worst = np.zeros(arguments.trials)
    tail = []
    settled_at = np.full(arguments.trials, -1)
    for index in range(arguments.ms):
        run.step()
        modes = run.modes()
        newly = (settled_at < 0) & (modes == MODE_SUBCARRIER)
        settled_at[newly] = index
        if index >= arguments.ms - window:
            worst = np.maximum(worst, np.abs(trials.fine_error()))
            tail.append(trials.fine_error().copy())
    modes = run.modes()
    events = harness.read("l", LOOP_EVENTS)
    harness.close()
    print(f"  updates carrying a synchronization correction: {run.sync_corrections}")

    quarter = 0.25 / setup.spec.ratio
    on_peak = (modes == MODE_SUBCARRIER) & (worst < quarter)
    tail = np.array(tail)[:, on_peak]
    bias = float(np.mean(tail)) if tail.size else float("nan")
    spread = float(np.sqrt(np.mean((tail - bias) ** 2))) if tail.size else float("nan")
    print(f"{name} pull-in: {arguments.trials} trials at {arguments.cn0:.0f} dB-Hz, "
          f"starts from {start.min():+.3f} to {start.max():+.3f} chip, {arguments.ms} dumps of {setup.ms} ms")
    print(f"  settled on the main peak: {np.count_nonzero(on_peak)} of {arguments.trials} "
          f"(fine delay within {quarter:.4f} chip over the last {window} dumps, subcarrier mode)")
    if np.any(settled_at >= 0):
        print(f"  subcarrier mode reached after {np.median(settled_at[settled_at >= 0]):.0f} dumps (median), "
              f"{np.max(settled_at):.0f} at most; side-peak steps {events & 0xFFFF}; "
              f"fine delay {bias:+.4f} chip mean, {spread:.4f} chip rms")
    for channel in np.flatnonzero(~on_peak):
        print(f"  trial {channel}: start {start[channel]:+.3f} chip, Doppler {trials.truth.doppler[channel]:+.0f} Hz, "
              f"mode {MODE_NAMES[modes[channel]]}, fine delay off by up to {worst[channel]:.4f} chip")
    return np.count_nonzero(on_peak), bias


def altboc_pullin(binary, arguments):
    """AltBOC(15,10) starts up to half a chip off: settled on the main peak in at least 98 of 100."""
    setup = altboc_setup(arguments.cn0, 0.02, 0.001)
    settled, _ = pullin(binary, arguments, setup, "AltBOC(15,10)")
    return settled >= math.ceil(0.98 * arguments.trials)


def boc11_setup(arguments):
    setup = Setup("split", el_offset=102 / 1024, vel_offset=512 / 1024, signal="boc11")
    setup.set_carrier_loop(10.0, 0.005)
    setup.cfg["dll_k1"] = setup.dll_gain_field(0.02)
    setup.cfg["dll_k2"] = setup.dll_gain_field(0.001)
    setup.cfg["sdll_k1"] = setup.sdll_gain_field(0.02, arguments.cn0)
    return setup


def dr6_boc11(binary, arguments):
    """Split-lobe tracking of sine-phased BOC(1,1), whose lower lobe arrives half a cycle from the upper."""
    settled, bias = pullin(binary, arguments, boc11_setup(arguments), "sine BOC(1,1), lobe phase half a cycle")
    return settled == arguments.trials and abs(bias) < 0.01


def dr6_sideband(binary, arguments):
    """Sideband AltBOC(15,10), the E5a path 0.3 cycle off the E5b path, with the calibration written."""
    calibration = int(round(SIDEBAND_PATH_PHASE * 65536)) & 0xFFFF

    def sideband(harness):
        harness.e5_mode(True)
        harness.write("c", SB_CAL, calibration)

    setup = altboc_setup(arguments.cn0, 0.02, 0.001, signal="sideband")
    settled, bias = pullin(binary, arguments, setup,
                           f"sideband AltBOC(15,10), path phase {SIDEBAND_PATH_PHASE} cycle",
                           prepare=sideband, doppler_span=arguments.doppler_span,
                           doppler_center=arguments.doppler_center)
    return settled == arguments.trials and abs(bias) < 0.01


def monitored_run(binary, arguments, count, aided, script, total_ms, coast_timeout, doppler_rate=2.0):
    """Split channels with the lock monitor on; script(index, run, trials, setup) acts before each dump."""
    setup = altboc_setup(arguments.cn0, 0.02, 0.001)
    setup.set_carrier_loop(15.0, 0.005)
    setup.cfg["cn0_threshold"] = arguments.cn0_threshold
    rng = np.random.Generator(np.random.PCG64(arguments.seed + 23))
    trials, carr, code = start_trials(setup, count, rng.uniform(-0.05, 0.05, count),
                                      arguments.cn0, arguments.seed, doppler_rate=doppler_rate)
    harness = Harness(binary, package())
    run = Run(harness, setup, trials)
    harness.write("c", COMB_CN0, cn0_word(arguments))
    run.write_loop(LOOP_COAST, (arguments.pll_grace << 16) | coast_timeout)
    run.write_loop(LOOP_FLOCK, (arguments.flock_dumps << 16) | arguments.flock_threshold)
    for channel in range(count):
        run.write_loop(aid_rate_address(channel), aid_word(trials.truth.doppler[channel], setup))
        run.write_loop(aid_ctl_address(channel), 2 | int(aided[channel]))
    run.start(carr, code)

    history = {"mode": [], "fine": [], "cn0": [], "code_lock": [], "carr": [], "doppler": []}
    locks = []
    for index in range(total_ms):
        script(index, run, trials, setup)
        records = run.step()
        cn0 = np.zeros(count)
        code_lock = np.zeros(count, dtype=int)
        for record in records:
            cn0[record["ch"]] = record["cn0"]
            code_lock[record["ch"]] = record["code_lock"]
        history["code_lock"].append(code_lock)
        history["mode"].append(run.modes())
        history["fine"].append(trials.fine_error().copy())
        history["cn0"].append(cn0)
        history["carr"].append(np.array([signed(ctl["carr_rate"], 32) for ctl in run.ctl]))
        history["doppler"].append(trials.truth.doppler + trials.truth.doppler_rate * trials.time)
        locks.append(harness.lock_events)
    events = harness.read("l", LOOP_EVENTS)
    setting = harness.read("c", COMB_CN0)
    history = {key: np.array(value) for key, value in history.items()}
    history["setting"] = (setting, setup.cfg["cn0_threshold"])
    history["locks"] = np.array(locks)
    history["coast_events"] = harness.coast_events
    history["coast_total"] = events >> 16
    history["quarter"] = 0.25 / setup.spec.ratio
    history["rate_hz"] = setup.spec.sample_rate / 2 ** 32
    harness.close()
    return history


def cn0_word(arguments):
    return (arguments.cn0_hysteresis & 0xFF) << 8 | (arguments.cn0_avg & 0xF)


def block_dumps(arguments):
    return 1 << min(10, max(1, arguments.cn0_avg))


def threshold_setting(arguments):
    loss = max(0, arguments.cn0_threshold - arguments.cn0_hysteresis)
    return (f"code lock at {arguments.cn0_threshold} dB-Hz, lost below {loss} dB-Hz, "
            f"blocks of {block_dumps(arguments)} dumps")


def coast_entries(mode):
    """Per dump and trial, whether the trial entered coast at that dump."""
    entered = mode == MODE_COAST
    entered[1:] &= mode[:-1] != MODE_COAST
    return entered


def coast_timeouts(mode):
    """Per dump and trial, whether a coast ended in code-only mode at that dump."""
    ended = np.zeros_like(mode, dtype=bool)
    ended[1:] = (mode[:-1] == MODE_COAST) & (mode[1:] == MODE_CODE_ONLY)
    return ended


def update_aiding(run, trials, setup, channels):
    doppler = trials.truth.doppler + trials.truth.doppler_rate * trials.time
    for channel in channels:
        run.write_loop(aid_rate_address(channel), aid_word(doppler[channel], setup))


def first_index(condition, start):
    """Per trial, the first index at or after `start` where condition (time, trials) holds, else -1."""
    hits = condition[start:]
    found = hits.any(axis=0)
    return np.where(found, np.argmax(hits, axis=0) + start, -1)


def check_outage(name, history, channels, track, outage, timeout, arguments):
    mode, fine = history["mode"][:, channels], history["fine"][:, channels]
    back = track + outage
    lag = 2 * block_dumps(arguments) + 2
    locked = np.all(mode[track - 1] == MODE_SUBCARRIER)
    coast_at = first_index(mode == MODE_COAST, track) - track
    recovered_at = first_index(mode == MODE_SUBCARRIER, back) - back
    final_peak = np.all(np.abs(fine[-100:]) < history["quarter"], axis=0) & (mode[-1] == MODE_SUBCARRIER)
    drift = np.abs(fine[back - 1] - fine[track - 1])
    noise_cn0 = np.quantile(history["cn0"][track + 100:back, channels], [0.5, 0.999])
    print(f"outage {name}: {len(channels)} trials, {outage} ms without signal, coast limit {timeout} dumps")
    print(f"  in subcarrier mode before: {locked}; coast after {coast_at.min()} to {coast_at.max()} dumps; "
          f"C/N0 on noise reads {noise_cn0[0]:.1f} dB-Hz (99.9% below {noise_cn0[1]:.1f})")
    print(f"  fine delay moved up to {drift.max():.4f} chip during the outage; subcarrier mode again "
          f"{recovered_at.min()} to {recovered_at.max()} dumps after the signal returned")
    if np.all(coast_at >= 0):
        trials = np.arange(len(channels))
        before = np.abs(fine[track + coast_at, trials] - fine[track - 1])
        print(f"  of that, up to {before.max():.4f} chip before the coast began")
        offset_hz = history["carr"][:, channels] * history["rate_hz"] - history["doppler"][:, channels]
        held = np.abs(offset_hz[track + coast_at, trials])
        print(f"  carrier rate held in the coast off the Doppler by {np.median(held):.2f} Hz (median), "
              f"up to {held.max():.2f} Hz")
    print(f"  on the main peak at the end: {np.count_nonzero(final_peak)} of {len(final_peak)}")
    for index in np.flatnonzero(~final_peak):
        modes_seen = [MODE_NAMES[value] for value in dict.fromkeys(mode[back:, index])]
        print(f"    trial {channels[index]}: modes after the signal returned {', '.join(modes_seen)}, "
              f"fine delay {fine[-1, index]:+.4f} chip at the end")

    # a block that closes after the signal returns may still hold noise, so coast entries
    # are counted only from two blocks after the return
    timeouts = np.sum(coast_timeouts(mode), axis=0)
    entries = coast_entries(mode)
    entries[track:back + lag] = False
    stray = int(np.count_nonzero(entries))
    print(f"  coast within 100 dumps of the outage: {np.all(coast_at <= 100)}; coast timeouts per trial "
          f"{timeouts.min()} to {timeouts.max()}, limit 1; coast entered with the signal at "
          f"{arguments.cn0:.0f} dB-Hz: {stray} times, limit 0")
    ok = locked and np.all(coast_at >= 0) and np.all(recovered_at >= 0) and np.all(final_peak)
    ok = ok and np.all(coast_at <= 100) and timeouts.max() <= 1 and stray == 0
    if name == "timeout":
        code_only = first_index(mode == MODE_CODE_ONLY, track) - track
        print(f"  code-only mode {np.min(code_only - coast_at)} to {np.max(code_only - coast_at)} dumps "
              f"after the coast began; coast timeouts: {history['coast_events']} interrupts, "
              f"counter {history['coast_total']}")
        ok = ok and history["coast_events"] == np.sum(timeouts) and timeouts.min() == 1
        ok = ok and history["coast_total"] == history["coast_events"]
        return ok and np.all(np.abs(code_only - coast_at - timeout) <= 1)
    print(f"  fine delay drift within 0.05 chip: {'met' if drift.max() < 0.05 else 'missed'}")
    return ok and drift.max() < 0.05


def check_aiding(history, channels, on, off, arguments):
    mode, fine = history["mode"][:, channels], history["fine"][:, channels]
    rate_hz = history["rate_hz"]
    offset_hz = history["carr"][:, channels] * rate_hz - history["doppler"][:, channels]
    before = np.max(np.abs(offset_hz[on - 100:on]))
    during = np.max(np.abs(offset_hz[on:off]))
    after = np.max(np.abs(offset_hz[off:]))
    locked = np.all(mode[on - 1:] == MODE_SUBCARRIER)
    peak = np.all(np.abs(fine[on:]) < history["quarter"])
    stray = int(np.count_nonzero(coast_entries(mode)))
    print(f"  coast entered with the signal at {arguments.cn0:.0f} dB-Hz: {stray} times, limit 0")
    print(f"aiding switched on at {on} ms and off at {off} ms: {len(channels)} trials, Doppler up to "
          f"{np.max(np.abs(history['doppler'][:, channels])):.0f} Hz")
    print(f"  carrier rate minus Doppler: up to {before:.2f} Hz before, {during:.2f} Hz with aiding, "
          f"{after:.2f} Hz after")
    print(f"  subcarrier mode throughout: {locked}; main peak throughout: {peak}")
    return locked and peak and during < 20.0 and after < 20.0 and stray == 0


def dr4(binary, arguments):
    """Outages with and without valid aiding, a coast timeout, and aiding switched on and off while locked."""
    track, outage, recover = 600, 1000, 600
    count = arguments.trials
    aided_group = np.arange(count)
    unaided_group = np.arange(count, 2 * count)
    switched_group = np.arange(2 * count, 3 * count)
    on, off = 800, 1500
    aided = np.zeros(3 * count, dtype=bool)
    aided[aided_group] = True

    def outages(index, run, trials, setup):
        lost = np.concatenate((aided_group, unaided_group))
        if index == track:
            trials.cn0[lost] = -np.inf
        if index == track + outage:
            trials.cn0[lost] = arguments.cn0
        if index % 10 == 0:
            update_aiding(run, trials, setup, aided_group)
        if index == on:
            update_aiding(run, trials, setup, switched_group)
            for channel in switched_group:
                run.write_loop(aid_ctl_address(channel), 3)
        elif on < index < off and index % 10 == 0:
            update_aiding(run, trials, setup, switched_group)
        elif index == off:
            for channel in switched_group:
                run.write_loop(aid_ctl_address(channel), 2)

    history = monitored_run(binary, arguments, 3 * count, aided, outages, track + outage + recover, 2000)
    print(f"one threshold setting for every channel of both runs: {threshold_setting(arguments)}")
    same_setting = history["setting"] == (cn0_word(arguments), arguments.cn0_threshold)
    passed = True
    passed = check_outage("aided", history, aided_group, track, outage, 2000, arguments) and passed
    passed = check_outage("unaided", history, unaided_group, track, outage, 2000, arguments) and passed
    passed = check_aiding(history, switched_group, on, off, arguments) and passed
    lost_lock = history["locks"][-1]
    print(f"  lock-loss interrupts over the run: {lost_lock}; coast timeouts: {history['coast_events']}")
    passed = passed and history["coast_events"] == 0

    def timeout_outage(index, run, trials, setup):
        if index == track:
            trials.cn0[:] = -np.inf
        if index == track + outage:
            trials.cn0[:] = arguments.cn0

    limit = 400
    history = monitored_run(binary, arguments, count, np.zeros(count, dtype=bool), timeout_outage,
                            track + outage + 1500, limit)
    same_setting = same_setting and history["setting"] == (cn0_word(arguments), arguments.cn0_threshold)
    print(f"  COMB_CN0 read back as {history['setting'][0]:#06x} and cn0_threshold {history['setting'][1]} "
          f"in both runs: {same_setting}")
    passed = check_outage("timeout", history, np.arange(count), track, outage, limit, arguments) and passed
    return passed and same_setting


CN0_LEVELS = (30.0, 35.0, 40.0, 45.0, 50.0)


def reference_cn0(setup, cn0_input):
    """C/N0 of the pilot that the prompt correlates, as the samples carry it after quantization."""
    generator = dumpgen.DumpGenerator(setup.spec, setup.offsets, 0)
    pilot = setup.spec.pilot_power * (2 if setup.kind == "split" else 1)
    return cn0_input + 10.0 * math.log10(pilot * quantization_loss(generator))


def estimator_run(binary, arguments, kind, per_level, noise_channels, seed):
    """Open-loop channels on an exact replica at each level and on noise alone, read at every block close."""
    if kind == "split":
        setup = altboc_setup(45.0, 0.02, 0.001)
    else:
        setup = Setup("bpsk", el_offset=0.25, vel_offset=0.5)
    setup.cfg["loop_closed"] = 0
    setup.cfg["cn0_threshold"] = arguments.cn0_threshold
    offset = reference_cn0(setup, 0.0)
    levels = np.repeat(CN0_LEVELS, per_level)
    inputs = np.concatenate((levels - offset, np.full(noise_channels, -np.inf)))
    count = len(inputs)
    rng = np.random.Generator(np.random.PCG64(seed))
    generator = dumpgen.DumpGenerator(setup.spec, setup.offsets, seed)
    truth = dumpgen.Truth(code_error=np.zeros(count), phase_error=rng.uniform(0, 1, count),
                          doppler=np.zeros(count), doppler_rate=np.zeros(count))
    carr = np.zeros(count)
    code = np.full(count, setup.nominal)
    trials = dumpgen.Trials(generator, truth, carr, code, setup.ms, inputs, seed + 1)
    harness = Harness(binary, package())
    run = Run(harness, setup, trials)
    harness.write("c", COMB_CN0, cn0_word(arguments))
    run.start(carr, code)

    # every sixteenth channel is also run through the model, record by record
    model = Combiner()
    model.cn0_avg, model.cn0_hyst = arguments.cn0_avg, arguments.cn0_hysteresis
    checked = range(0, count, 16)
    mismatches = []

    length = block_dumps(arguments)
    readings, locks = [], []
    for index in range(1, (arguments.cn0_blocks + 1) * length + 1):
        records = run.step()
        boundary, sums, ctls = run.dumped
        by_channel = {record["ch"]: record for record in records}
        for channel in checked:
            chunk, position = divmod(int(boundary[channel]), dumpgen.CHUNK_SAMPLES)
            dump = {"ch": channel, "gen": run.gen, "chunk": chunk, "offset": position,
                    "split": int(kind == "split"), "band": 1, "lobe_ratio": setup.lobe_ratio,
                    "saturated": 0, "overrun": 0, "sync_applied": 0, "ctl": ctls[channel],
                    "cfg": setup.cfg, "sums": [[list(map(int, sums[channel, lobe, tap])) for tap in range(6)]
                                               for lobe in range(2)]}
            disc, _ = model.process(dump)
            record = by_channel[channel]
            expected = {name: signed(disc[name], 16) for name in ("code_disc", "pll_disc", "fll_disc", "sc_disc")}
            expected.update(cn0=disc["cn0"] / 256.0, phase_lock=disc["phase_lock"], code_lock=disc["code_lock"])
            differ = {name: (value, record[name]) for name, value in expected.items() if record[name] != value}
            if differ:
                mismatches.append((channel, index, differ))
        if index % length == 0:
            closed = np.zeros(count)
            code_lock = np.zeros(count, dtype=int)
            for record in records:
                closed[record["ch"]] = record["cn0"]
                code_lock[record["ch"]] = record["code_lock"]
            readings.append(closed)
            locks.append(code_lock)
    harness.close()
    return {"kind": kind, "levels": levels, "offset": offset, "readings": np.array(readings)[1:],
            "locks": np.array(locks)[1:], "count": count, "per_level": per_level,
            "checked": len(checked) * (arguments.cn0_blocks + 1) * length, "mismatches": mismatches}


def lock_loss_run(binary, arguments, count, total_ms):
    """Monitored AltBOC channels at the run's C/N0 with one threshold setting, no outage."""
    history = monitored_run(binary, arguments, count, np.zeros(count, dtype=bool),
                            lambda index, run, trials, setup: None, total_ms, 2000, doppler_rate=2.0)
    setup = altboc_setup(arguments.cn0, 0.02, 0.001)
    history["reference"] = reference_cn0(setup, arguments.cn0)
    return history


def cn0_worker(job):
    binary, arguments, name = job
    if name.startswith("lock"):
        half = argparse.Namespace(**vars(arguments))
        half.seed = arguments.seed + (100 if name == "lock1" else 0)
        return name, lock_loss_run(binary, half, arguments.trials // 2, arguments.ms)
    return name, estimator_run(binary, arguments, name, arguments.cn0_channels, arguments.cn0_noise,
                               arguments.seed + (31 if name == "split" else 37))


def report_estimates(result, arguments):
    names = {"bpsk": "single (BPSK pilot)", "split": "envelope (AltBOC lobes)"}
    readings = result["readings"]
    per_level = result["per_level"]
    met = True
    fine = True
    print(f"  {names[result['kind']]}: {per_level} channels per level, {readings.shape[0]} blocks each, "
          f"input C/N0 = level + {-result['offset']:.2f} dB")
    print(f"    {'level':>6} {'bias':>6} {'dB mean':>8} {'spread':>7} {'std err':>8} {'zero':>6}")
    for index, level in enumerate(CN0_LEVELS):
        values = readings[:, index * per_level:(index + 1) * per_level].reshape(-1)
        bias = ratio_mean(values) - level
        spread = float(np.std(values))
        standard_error = spread / math.sqrt(values.size)
        zero = np.count_nonzero(values == 0) / values.size
        miss = abs(bias) > arguments.cn0_bound
        met = met and not miss
        fine = fine and (level < 35.0 or abs(bias) <= 0.2)
        print(f"    {level:6.1f} {bias:+6.2f} {float(np.mean(values)) - level:+8.2f} {spread:7.2f} "
              f"{standard_error:8.2f} {zero:6.1%}" + ("  MISS" if miss else ""))
    print(f"    bias within 0.2 dB from 35 dB-Hz up, as the specification states: {'yes' if fine else 'no'}")
    return met


def ratio_mean(values):
    """Mean of the readings taken as ratios, in dB-Hz."""
    return 10.0 * math.log10(float(np.mean(10.0 ** (np.asarray(values) / 10.0))))


def cn0(binary, arguments):
    """C/N0 estimate: bias and spread from 30 to 50 dB-Hz, false code lock on noise, lock loss at 45 dB-Hz."""
    # the lock-loss channels run as two halves so that the two workers finish together
    jobs = [(binary, arguments, name) for name in ("split", "bpsk", "lock0", "lock1")]
    with concurrent.futures.ProcessPoolExecutor(max_workers=2) as pool:
        results = dict(pool.map(cn0_worker, jobs))

    print(f"C/N0 estimate at 1 ms, {threshold_setting(arguments)}; the level is the C/N0 of the pilot "
          f"that the prompt correlates, after quantization; the bias is that of the mean ratio over the "
          f"blocks, bound {arguments.cn0_bound:.1f} dB, and the dB mean is that of the readings")
    exact = True
    for name in ("bpsk", "split"):
        result = results[name]
        print(f"  {name} records against the model: {len(result['mismatches'])} of {result['checked']} differ")
        for channel, index, differ in result["mismatches"][:5]:
            print(f"    channel {channel}, dump {index}: " + ", ".join(
                f"{field} model {want} design {got}" for field, (want, got) in differ.items()))
        exact = exact and not result["mismatches"]
    met = True
    for name in ("bpsk", "split"):
        met = report_estimates(results[name], arguments) and met

    decisions = 0
    false_locks = 0
    highest = 0.0
    for name in ("bpsk", "split"):
        result = results[name]
        noise = slice(len(result["levels"]), result["count"])
        locks = result["locks"][:, noise]
        decisions += locks.size
        false_locks += int(np.count_nonzero(locks))
        highest = max(highest, float(np.max(result["readings"][:, noise])))
    probability = (f"probability {false_locks / decisions:.4f}" if false_locks
                   else f"probability below {3.0 / decisions:.4f} at 95% confidence")
    print(f"false code lock on noise alone: {false_locks} of {decisions} block decisions ({probability}); "
          f"highest noise reading {highest:.1f} dB-Hz")

    warm = arguments.settle
    seconds, drops, interrupts, coasts, channels = 0.0, 0, 0, 0, 0
    tracking = True
    closing = []
    for name in ("lock0", "lock1"):
        history = results[name]
        mode = history["mode"][warm:]
        code_lock = history["code_lock"][warm:]
        seconds += mode.size * 1e-3
        channels += mode.shape[1]
        tracking = tracking and bool(np.all(history["mode"][warm - 1] == MODE_SUBCARRIER))
        drops += int(np.count_nonzero((code_lock[1:] == 0) & (code_lock[:-1] == 1)))
        interrupts += int(history["locks"][-1] - history["locks"][warm - 1])
        coasts += int(np.count_nonzero(coast_entries(history["mode"])[warm:]))
        closing.append(history["cn0"][warm:][::block_dumps(arguments)].reshape(-1))
    closing = np.concatenate(closing)
    def rate(events):
        if events:
            return f"{events} times, {events / seconds * 100.0:.2f} per 100 s"
        return f"0 times, below {300.0 / seconds:.2f} per 100 s at 95% confidence"

    print(f"lock loss at {arguments.cn0:.0f} dB-Hz (AltBOC(15,10), monitor on, coherent form): "
          f"{channels} channels, {seconds:.1f} s of dumps after {warm} dumps of settling, "
          f"all in subcarrier mode then: {tracking}")
    print(f"  code lock lost {rate(drops)}; lock-loss interrupts {rate(interrupts)}; coast entered "
          f"{coasts} times")
    bias = ratio_mean(closing) - history["reference"]
    print(f"  estimate {ratio_mean(closing):.2f} dB-Hz for a pilot at {history['reference']:.2f} dB-Hz, "
          f"bias {bias:+.2f} dB (dB mean {float(np.mean(closing)) - history['reference']:+.2f} dB), "
          f"spread {np.std(closing):.2f} dB")
    met = met and abs(bias) <= arguments.cn0_bound and tracking
    print(f"bias bound {arguments.cn0_bound:.1f} dB: {'met' if met else 'missed'}")
    return met and exact


def report_jitter(name, errors, theory, arguments):
    bias = np.mean(errors)
    measured = float(np.sqrt(np.mean((errors - bias) ** 2)))
    ratio = measured / theory
    print(f"{name}: {errors.shape[1]} trials, {errors.shape[0]} dumps each after settling")
    print(f"  jitter measured {measured:.5f} chip, theory {theory:.5f} chip, ratio {ratio:.3f}, "
          f"mean offset {bias:+.5f} chip")
    centred = report_mean_error(errors)
    return abs(ratio - 1.0) <= arguments.tolerance and centred


def report_mean_error(errors):
    """Mean code error and its standard error, taken over the trial means.

    The errors of one trial are correlated over the loop's time constant, so
    the standard error comes from the spread of the independent trial means.
    """
    trial_means = np.mean(errors, axis=0)
    mean = float(np.mean(trial_means))
    standard_error = float(np.std(trial_means, ddof=1) / math.sqrt(len(trial_means)))
    centred = abs(mean) <= 2.0 * standard_error
    print(f"  mean code error {mean:+.6f} chip, standard error {standard_error:.6f} chip "
          f"({len(trial_means)} trial means), {abs(mean) / standard_error:.2f} standard errors from zero, "
          f"limit 2: {'met' if centred else 'missed'}")
    return centred


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario", choices=["bpsk_jitter", "altboc_jitter", "altboc_pullin", "dr4", "dr6_boc11",
                                                 "dr6_sideband", "cn0"])
    parser.add_argument("--doppler-span", type=float, default=3000.0, help="Doppler drawn within plus or minus, Hz")
    parser.add_argument("--doppler-center", type=float, default=0.0, help="centre of the Doppler span, Hz")
    parser.add_argument("--cn0-threshold", type=int, default=37, help="code lock gain threshold, dB-Hz")
    parser.add_argument("--cn0-hysteresis", type=int, default=4, help="gain less loss threshold, dB")
    parser.add_argument("--cn0-avg", type=int, default=7, help="C/N0 blocks of 2^n dumps")
    parser.add_argument("--cn0-blocks", type=int, default=12, help="blocks read per estimator channel")
    parser.add_argument("--cn0-channels", type=int, default=12, help="estimator channels per level")
    parser.add_argument("--cn0-noise", type=int, default=16, help="estimator channels on noise alone")
    parser.add_argument("--cn0-bound", type=float, default=1.0, help="bias bound of the estimate, dB")
    parser.add_argument("--flock-threshold", type=int, default=4000, help="frequency lock bound, 2^-16 cycle")
    parser.add_argument("--flock-dumps", type=int, default=8)
    parser.add_argument("--pll-grace", type=int, default=200, help="dumps before a low phase lock opens the PLL")
    parser.add_argument("--trials", type=int, default=64)
    parser.add_argument("--ms", type=int, default=3000)
    parser.add_argument("--settle", type=int, default=1000)
    parser.add_argument("--cn0", type=float, default=45.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tolerance", type=float, default=0.15)
    parser.add_argument("--budget", type=float, default=180.0, help="wall-time budget of the run, seconds")
    arguments = parser.parse_args()

    start = time.monotonic()
    binary = harness_binary()
    built = time.monotonic()
    passed = globals()[arguments.scenario](binary, arguments)
    seconds = time.monotonic() - built
    print(f"build {built - start:.1f} s, run {seconds:.1f} s, run budget {arguments.budget:.0f} s")
    if seconds > arguments.budget:
        print("test failed: over the wall-time budget")
        return 1
    if not passed:
        print("test failed: target missed")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
