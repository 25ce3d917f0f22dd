#!/usr/bin/env python3
# =============================================================================
# btp_vectors.py : vectors for the FIR unit and NumPy top-level tests
# =============================================================================

import argparse
import os
import sys

import numpy as np
from scipy.signal import lfilter

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import btp_numpy_model as model  # noqa: E402

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
SAMPLE_MAX = 4095
COEF_MIN = -512
COEF_MAX = 511
FIR_W = 26
SAMPLE_W = 13

# Pulse shape: CR-RC^4 with its peak 8 samples (two crossings) after the start
SHAPE_ORDER = 4
SHAPE_TAU = 2.0
SHAPE_PEAK = SHAPE_ORDER * SHAPE_TAU

# Alignment of the pulses test, in crossings
ALIGN_DELAY = 7
PEAK_TAP = 3
PULSE_LATENCY = ALIGN_DELAY + 2
PULSE_SCALE = 12


# -----------------------------------------------------------------------------
# Hex files for $readmemh
# -----------------------------------------------------------------------------
def write_hex(out, name, values, digits):
    mask = (1 << (4 * digits)) - 1
    path = os.path.join(out, name)
    with open(path, "w") as handle:
        for value in values:
            handle.write(f"{int(value) & mask:0{digits}x}\n")
    return path


def to_unsigned(value, width):
    return int(value) & ((1 << width) - 1)


# -----------------------------------------------------------------------------
# FIR unit vectors
# -----------------------------------------------------------------------------
def random_taps(rng, channels):
    taps = np.zeros((channels, model.TAPS), dtype=np.int64)
    for channel in range(channels):
        kind = rng.integers(0, 6)
        if kind == 0:
            taps[channel] = COEF_MIN
        elif kind == 1:
            taps[channel] = COEF_MAX
        elif kind == 2:
            taps[channel] = rng.choice([COEF_MIN, COEF_MAX], size=model.TAPS)
        elif kind == 3:
            taps[channel] = rng.integers(-8, 8, size=model.TAPS)
        else:
            taps[channel] = rng.integers(COEF_MIN, COEF_MAX + 1, size=model.TAPS)
    return taps


def fir_samples(rng, crossings, channels):
    samples = np.zeros((crossings, channels, 2), dtype=np.int64)
    for n in range(crossings):
        block = (n // 24) % 5
        if block == 3:
            samples[n] = -SAMPLE_MAX
            continue
        if block == 4:
            samples[n] = SAMPLE_MAX
            continue
        kind = rng.integers(0, 4, size=(channels, 2))
        uniform = rng.integers(-SAMPLE_MAX, SAMPLE_MAX + 1, size=(channels, 2))
        extreme = rng.choice([-SAMPLE_MAX, SAMPLE_MAX], size=(channels, 2))
        small = np.clip(np.rint(rng.normal(0, 60, size=(channels, 2))), -SAMPLE_MAX, SAMPLE_MAX)
        samples[n] = np.where(kind == 0, extreme, np.where(kind == 1, small, uniform))
    return samples


def fir_masks(rng, crossings, channels):
    mask = np.zeros((crossings, channels), dtype=bool)
    for channel in range(channels):
        kind = rng.integers(0, 10)
        if kind == 0:
            mask[:, channel] = True
        elif kind < 5:
            continue
        else:
            state = bool(rng.integers(0, 2))
            for n in range(crossings):
                if rng.random() < 0.08:
                    state = not state
                mask[n, channel] = state
    return mask


def fir_schedule(rng, crossings, channels):
    """Bank of each crossing and coefficient set of each crossing.

    A set differs from the one before only in the bank that is inactive in
    both that crossing and the one before it, so no running job sees a change.
    """
    sets = [np.stack([random_taps(rng, channels), random_taps(rng, channels)])]
    bank = np.zeros(crossings, dtype=np.int64)
    set_index = np.zeros(crossings, dtype=np.int64)
    active = 0
    next_swap = int(rng.integers(20, 50))
    for n in range(crossings):
        if n == next_swap:
            active ^= 1
            next_swap = n + int(rng.integers(20, 50))
        elif n == next_swap - 5:
            changed = sets[-1].copy()
            changed[active ^ 1] = random_taps(rng, channels)
            sets.append(changed)
        bank[n] = active
        set_index[n] = len(sets) - 1
    return bank, set_index, sets


def gen_fir(args):
    build = model.BUILDS[args.build]
    channels = build["channels"]
    engines = build["engines"]
    jobs = 2 * channels
    crossings = args.crossings or (320 if args.build == "large" else 800)
    rng = np.random.default_rng(args.seed)

    samples = fir_samples(rng, crossings, channels)
    sat = rng.random((crossings, channels, 2)) < 0.04
    mask = fir_masks(rng, crossings, channels)
    bank, set_index, sets = fir_schedule(rng, crossings, channels)

    # Expected results from lfilter on each channel's stream of kept samples
    expect = np.zeros((crossings, jobs), dtype=np.int64)
    coverage = np.zeros((2, model.TAPS), dtype=np.int64)
    largest = 0
    checked = 0
    for channel in range(channels):
        enabled = np.nonzero(~mask[:, channel])[0]
        stream = samples[enabled, channel, :].reshape(-1).astype(np.float64)
        flags = sat[enabled, channel, :].reshape(-1)
        filtered = {}
        for order, n in enumerate(enabled):
            key = (int(set_index[n]), int(bank[n]))
            if key not in filtered:
                taps = sets[key[0]][key[1], channel].astype(np.float64)
                filtered[key] = lfilter(taps, [1.0], stream)
            newest = 2 * order + 1
            for half in range(2):
                last = newest - 1 + half
                care = last - (model.TAPS - 1) >= 0
                value = int(np.rint(filtered[key][last]))
                assert value == filtered[key][last]
                span = flags[max(last - model.TAPS + 1, 0) : last + 1][::-1]
                flag = bool(span.any())
                if care:
                    checked += 1
                    largest = max(largest, abs(value))
                    if span.sum() == 1:
                        coverage[half, int(np.nonzero(span)[0][0])] += 1
                word = (int(care) << 28) | (1 << 27) | (int(flag) << 26) | to_unsigned(value, FIR_W)
                expect[n, 2 * channel + half] = word

    missing = [(half, position) for half in range(2) for position in range(model.TAPS) if coverage[half, position] == 0]
    if missing:
        sys.exit(f"fir vectors: saturation flag not covered at {missing}")
    if largest < 8 * 512 * SAMPLE_MAX:
        sys.exit(f"fir vectors: largest output {largest} misses the extreme")

    # Samples: {sat1, sat0, ch_valid, sample1, sample0}
    words = []
    for n in range(crossings):
        for channel in range(channels):
            if mask[n, channel]:
                words.append(0)
                continue
            y0, y1 = samples[n, channel]
            s0, s1 = sat[n, channel]
            words.append(
                (int(s1) << 28)
                | (int(s0) << 27)
                | (1 << 26)
                | (to_unsigned(y1, SAMPLE_W) << 13)
                | to_unsigned(y0, SAMPLE_W)
            )

    coefs = []
    for taps in sets:
        for value in taps.reshape(-1):
            coefs.append(to_unsigned(value, 10))

    os.makedirs(args.out, exist_ok=True)
    write_hex(args.out, "fir_params.hex", [crossings, channels, engines, len(sets)], 8)
    write_hex(args.out, "fir_samples.hex", words, 8)
    write_hex(args.out, "fir_expect.hex", expect.reshape(-1), 8)
    write_hex(args.out, "fir_xing.hex", [(int(s) << 4) | int(b) for s, b in zip(set_index, bank)], 8)
    write_hex(args.out, "fir_coef.hex", coefs, 3)
    swaps = int(np.count_nonzero(np.diff(bank)))
    print(
        f"fir vectors: {args.build} crossings {crossings} channels {channels} sets {len(sets)} "
        f"swaps {swaps} results {checked} largest |f| {largest} "
        f"sat coverage min {coverage.min()}"
    )


# -----------------------------------------------------------------------------
# Pulse shape and matched filter
# -----------------------------------------------------------------------------
def shape(t):
    t = np.asarray(t, dtype=np.float64)
    x = np.clip(t, 0.0, None) / SHAPE_PEAK
    return np.where(t > 0, x**SHAPE_ORDER * np.exp(SHAPE_ORDER * (1.0 - x)), 0.0)


def matched_taps():
    # Tap 0 meets the newest sample, PEAK_TAP samples (two ADC samples each)
    # after the peak.
    times = SHAPE_PEAK + 2.0 * (PEAK_TAP - np.arange(model.TAPS))
    template = shape(times)
    return np.rint(COEF_MAX * template / template.max()).astype(np.int64)


def lut_table():
    entries = np.arange(model.LUT_DEPTH)
    table = np.clip(np.rint(entries / 4.0), 1, 255).astype(np.int64)
    table[0] = 0
    return table


# -----------------------------------------------------------------------------
# Chain vectors
# -----------------------------------------------------------------------------
def add_pulse(signal, channel, start, amplitude):
    samples = signal.shape[0] * 4
    t = np.arange(samples, dtype=np.float64) - start
    first = max(int(start) - 1, 0)
    last = min(int(start + 60), samples)
    flat = signal[:, channel, :].reshape(-1)
    flat[first:last] += amplitude * shape(t[first:last])
    signal[:, channel, :] = flat.reshape(-1, 4)


def gen_chain(args):
    build = model.BUILDS[args.build]
    channels = build["channels"]
    crossings = args.crossings or 200
    rng = np.random.default_rng(args.seed)
    swap = crossings // 2
    quiet = 28

    cfg = model.ChainConfig(channels)
    baseline = rng.integers(50, 400, size=channels)
    cfg.pedestal[:] = baseline + rng.integers(-3, 4, size=channels)
    cfg.phase_sel[:] = rng.integers(0, 2, size=channels)
    cfg.delay[:] = rng.integers(0, 8, size=channels)
    matched = matched_taps()
    for channel in range(channels):
        for bank in range(model.BANKS):
            kind = rng.integers(0, 4)
            if kind == 0:
                cfg.coef[bank, channel] = matched
            elif kind == 1:
                cfg.coef[bank, channel] = np.roll(matched, int(rng.integers(-2, 3)))
            elif kind == 2:
                cfg.coef[bank, channel] = rng.integers(COEF_MIN, COEF_MAX + 1, size=model.TAPS)
            else:
                cfg.coef[bank, channel] = rng.choice([COEF_MIN, COEF_MAX], size=model.TAPS)
    cfg.scale[:] = rng.choice([0, 3, 6, 8, 9, 10, 11, 12, 13, 15], size=channels)
    for channel in range(channels):
        cfg.lut[channel] = rng.integers(1, 256, size=model.LUT_DEPTH)
        cfg.lut[channel, 0] = 0
        cfg.lut[channel, 1023] = 200

    mask_static = rng.random(channels) < 0.2
    mask_static[0] = False
    mask = np.tile(mask_static, (crossings, 1))
    bank = np.where(np.arange(crossings) >= swap, 1, 0)

    # Signal: noise, pulses, negative steps, saturating pulses after the
    # first quiet crossings so that no USED bit depends on the unknown
    # state left from before the run
    signal = rng.normal(0.0, 2.0, size=(crossings, channels, 4))
    signal += baseline[None, :, None]
    for channel in range(channels):
        position = 4.0 * rng.integers(2, 8)
        while position < 4 * crossings - 40:
            if position > 4 * quiet and rng.random() < 0.25:
                amplitude = rng.uniform(4000, 12000)
            elif rng.random() < 0.1:
                amplitude = -rng.uniform(10, 300)
            else:
                amplitude = np.exp(rng.uniform(np.log(2), np.log(3000)))
            add_pulse(signal, channel, position + rng.uniform(0, 4), amplitude)
            position += 4.0 * rng.integers(2, 10) + rng.uniform(0, 4)
    raw = np.clip(np.rint(signal), 0, SAMPLE_MAX).astype(np.int64)
    raw[:quiet] = np.minimum(raw[:quiet], SAMPLE_MAX - 1)

    result = model.run_chain(raw, cfg, bank, mask)
    energy = result["energy"]
    unknown = energy == model.UNKNOWN
    if unknown[model.WARMUP_XINGS :].any():
        sys.exit("chain vectors: energy after warm-up depends on state before the run")

    os.makedirs(args.out, exist_ok=True)
    write_hex(args.out, "chain_params.hex", [crossings, channels, swap, model.WARMUP_XINGS], 8)
    write_hex(args.out, "chain_cfg.hex", [cfg.ch_cfg_word(c) for c in range(channels)], 8)
    write_hex(args.out, "chain_mask.hex", mask_static.astype(np.int64), 1)
    write_hex(args.out, "chain_coef.hex", [to_unsigned(v, 10) for v in cfg.coef.reshape(-1)], 3)
    write_hex(args.out, "chain_lut.hex", cfg.lut.reshape(-1), 2)
    write_hex(args.out, "chain_samples.hex", raw.reshape(-1), 3)
    write_hex(args.out, "chain_expect.hex", np.where(unknown, 0xFFF, energy).reshape(-1), 3)
    checked = energy[model.WARMUP_XINGS :][~mask[model.WARMUP_XINGS :]]
    print(
        f"chain vectors: {args.build} crossings {crossings} channels {channels} swap at {swap} "
        f"masked {int(mask_static.sum())} non-zero energies {int(np.count_nonzero(checked))} "
        f"forced {int(result['forced'].sum())} of {checked.size}"
    )


# -----------------------------------------------------------------------------
# Pulses for the accuracy test
# -----------------------------------------------------------------------------
def gen_pulses(args):
    build = model.BUILDS[args.build]
    channels = build["channels"]
    crossings = args.crossings or (640 if args.build == "large" else 1800)
    rng = np.random.default_rng(args.seed)
    first = 12
    last = crossings - PULSE_LATENCY - 4

    # Arrival of a pulse from collision crossing N on channel c: peak at
    # sample 4*(N + arrival) + phase + jitter, where arrival is in crossings
    # and phase in ADC samples. DELAY and PHASE_SEL undo arrival and phase.
    arrival = rng.integers(0, ALIGN_DELAY + 1, size=channels)
    phase = rng.uniform(-0.25, 3.25, size=channels)
    nearest = np.rint(phase).astype(np.int64)
    baseline = rng.integers(60, 400, size=channels)

    cfg = model.ChainConfig(channels)
    cfg.pedestal[:] = baseline
    cfg.phase_sel[:] = nearest % 2
    cfg.delay[:] = ALIGN_DELAY - arrival
    cfg.scale[:] = PULSE_SCALE
    cfg.coef[:, :] = matched_taps()
    cfg.lut[:] = lut_table()

    signal = rng.normal(0.0, 1.0, size=(crossings, channels, 4)) + baseline[None, :, None]
    pulses = []
    for channel in range(channels):
        collision = first + int(rng.integers(0, 8))
        while collision <= last:
            amplitude = float(np.exp(rng.uniform(np.log(2.0), np.log(4400.0))))
            jitter = rng.uniform(-0.25, 0.25)
            peak = 4.0 * (collision + arrival[channel]) + phase[channel] + jitter
            add_pulse(signal, channel, peak - SHAPE_PEAK, amplitude)
            pulses.append((channel, collision, collision + PULSE_LATENCY, amplitude, peak))
            collision += int(rng.integers(10, 21))
    raw = np.clip(np.rint(signal), 0, SAMPLE_MAX).astype(np.int64)

    # Model prediction, printed as a sanity figure only
    mask = np.zeros((crossings, channels), dtype=bool)
    bank = np.zeros(crossings, dtype=np.int64)
    energy = model.run_chain(raw, cfg, bank, mask)["energy"]
    graded = [p for p in pulses if p[3] > 10.0]
    assigned = sum(1 for p in graded if assigned_in(energy, p[0], p[2]))

    words = []
    for channel, collision, right, amplitude, _ in pulses:
        words.append(
            (channel << 56) | (right << 40) | (collision << 24) | int(round(amplitude * 100))
        )

    os.makedirs(args.out, exist_ok=True)
    write_hex(args.out, "pulse_params.hex", [crossings, channels, len(pulses), PULSE_LATENCY], 8)
    write_hex(args.out, "pulse_cfg.hex", [cfg.ch_cfg_word(c) for c in range(channels)], 8)
    write_hex(args.out, "pulse_coef.hex", [to_unsigned(v, 10) for v in matched_taps()], 3)
    write_hex(args.out, "pulse_lut.hex", lut_table(), 2)
    write_hex(args.out, "pulse_samples.hex", raw.reshape(-1), 3)
    write_hex(args.out, "pulse_list.hex", words, 16)
    with open(os.path.join(args.out, "pulse_list.txt"), "w") as handle:
        handle.write("channel collision right amplitude peak_sample\n")
        for channel, collision, right, amplitude, peak in pulses:
            handle.write(f"{channel} {collision} {right} {amplitude:.2f} {peak:.3f}\n")
    percent = 100.0 * assigned / max(len(graded), 1)
    print(
        f"pulse vectors: {args.build} crossings {crossings} pulses {len(pulses)} "
        f"graded {len(graded)} model assigns {assigned} ({percent:.2f} %)"
    )


def assigned_in(energy, channel, right):
    # Energy in the right crossing and none in the crossings either side
    return (
        energy[right, channel] != 0
        and energy[right - 1, channel] == 0
        and energy[right + 1, channel] == 0
    )


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Vectors for the FIR unit and NumPy tests")
    parser.add_argument("command", choices=["fir", "chain", "pulses"])
    parser.add_argument("--build", choices=sorted(model.BUILDS), default="large")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--crossings", type=int, default=0)
    args = parser.parse_args()
    {"fir": gen_fir, "chain": gen_chain, "pulses": gen_pulses}[args.command](args)


if __name__ == "__main__":
    main()
