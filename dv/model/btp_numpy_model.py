#!/usr/bin/env python3
# =============================================================================
# btp_numpy_model.py : crossing-level float64 model of the trigger path
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
ADC_MAX = 4095
TAPS = 8
BANKS = 2
LUT_DEPTH = 1024
LUT_MAX_ADDR = LUT_DEPTH - 1
DELAY_XINGS = 8
WARMUP_XINGS = 16
ENERGY_SAT = 255

# Energy that the model cannot predict, because it depends on delay-line or
# window contents written before the run (the design does not reset them).
UNKNOWN = -1

BUILDS = {
    "large": {"channels": 64, "engines": 12},
    "small": {"channels": 16, "engines": 3},
}


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------
class ChainConfig:
    def __init__(self, channels):
        self.channels = channels
        self.pedestal = np.zeros(channels, dtype=np.int64)
        self.phase_sel = np.zeros(channels, dtype=np.int64)
        self.delay = np.zeros(channels, dtype=np.int64)
        self.scale = np.zeros(channels, dtype=np.int64)
        self.coef = np.zeros((BANKS, channels, TAPS), dtype=np.int64)
        self.lut = np.zeros((channels, LUT_DEPTH), dtype=np.int64)

    def ch_cfg_word(self, channel):
        return (
            (int(self.pedestal[channel]) & 0xFFF)
            | (int(self.phase_sel[channel]) & 1) << 12
            | (int(self.delay[channel]) & 7) << 16
            | (int(self.scale[channel]) & 15) << 20
        )


# -----------------------------------------------------------------------------
# Energy of one fired output
# -----------------------------------------------------------------------------
def lut_address(value, scale):
    clipped = max(value, 0.0)
    scaled = np.floor(clipped / 2.0**scale)
    return int(min(scaled, LUT_MAX_ADDR))


# -----------------------------------------------------------------------------
# Chain
# -----------------------------------------------------------------------------
def run_chain(raw, cfg, bank, mask):
    """Energies of every crossing.

    raw  : int array [crossings, channels, 4], 12-bit ADC samples
    cfg  : ChainConfig
    bank : int array [crossings], active coefficient bank of each crossing
    mask : bool array [crossings, channels], True where the channel is masked

    Returns a dict with 'energy' [crossings, channels] (UNKNOWN where the
    value depends on state from before the run), 'forced' (energy forced to
    255) and 'warm' (energy forced to 0 by warm-up).
    """
    crossings, channels = raw.shape[0], raw.shape[1]
    energy = np.zeros((crossings, channels), dtype=np.int64)
    forced = np.zeros((crossings, channels), dtype=bool)
    warm = np.zeros((crossings, channels), dtype=bool)
    for channel in range(channels):
        result = run_channel(raw[:, channel, :], cfg, channel, bank, mask[:, channel])
        energy[:, channel] = result[0]
        forced[:, channel] = result[1]
        warm[:, channel] = result[2]
    return {"energy": energy, "forced": forced, "warm": warm}


def condition(samples, pedestal, phase_sel):
    kept = [samples[phase_sel], samples[phase_sel + 2]]
    values = [float(int(r) - int(pedestal)) for r in kept]
    flags = [int(r) == ADC_MAX for r in kept]
    return values, flags


def run_channel(raw, cfg, channel, bank, mask):
    crossings = raw.shape[0]
    pedestal = cfg.pedestal[channel]
    phase_sel = int(cfg.phase_sel[channel])
    delay = int(cfg.delay[channel])
    scale = int(cfg.scale[channel])
    lut = cfg.lut[channel]

    # Unknown samples are NaN and unknown flags are None.
    delay_line = [None] * DELAY_XINGS
    window = [np.nan] * (TAPS + 1)
    window_flag = [None] * (TAPS + 1)
    previous = [(np.nan, None), (np.nan, None)]
    used = False
    warmup = WARMUP_XINGS

    energy = np.zeros(crossings, dtype=np.int64)
    forced = np.zeros(crossings, dtype=bool)
    warm = np.zeros(crossings, dtype=bool)

    for n in range(crossings):
        if mask[n]:
            used = False
            warmup = WARMUP_XINGS
            continue

        # Sample conditioning and delay line
        delay_line[n % DELAY_XINGS] = condition(raw[n], pedestal, phase_sel)
        stored = delay_line[(n - delay) % DELAY_XINGS]
        if stored is None:
            stored = ([np.nan, np.nan], [None, None])
        values, flags = stored

        # Window, newest first
        window = [values[1], values[0]] + window[:-2]
        window_flag = [flags[1], flags[0]] + window_flag[:-2]

        # Both FIR outputs of the crossing
        taps = cfg.coef[int(bank[n]), channel].astype(np.float64)
        outputs = []
        for half in range(2):
            span = slice(1 - half, 1 - half + TAPS)
            value = float(np.dot(taps, np.array(window[span], dtype=np.float64)))
            span_flags = window_flag[span]
            if any(f is True for f in span_flags):
                flag = True
            elif any(f is None for f in span_flags):
                flag = None
            else:
                flag = False
            outputs.append((value, flag))

        # Outputs 2n-2, 2n-1, 2n, 2n+1
        series = [previous[0], previous[1], outputs[0], outputs[1]]
        previous = outputs

        # Peak decision on 2n-1 and 2n
        values4 = [s[0] for s in series]
        known = not any(np.isnan(v) for v in values4)
        fires = []
        for position in (1, 2):
            fire = values4[position] > values4[position - 1] and values4[position] >= values4[position + 1]
            fires.append(fire)
        assert not (known and fires[0] and fires[1])

        # Energy and saturation override
        result = 0 if known else UNKNOWN
        for index, position in enumerate((1, 2)):
            value, flag = series[position]
            fire = known and fires[index] and lut_address(value, scale) != 0
            if fire:
                result = int(lut[lut_address(value, scale)])
            if flag is False:
                used = False
            elif not known:
                used = True if used is True else None
            elif flag is None:
                if fire:
                    result = UNKNOWN
                used = False if used is False and not fire else None
            elif fire:
                if used is None:
                    result = UNKNOWN
                elif not used:
                    result = ENERGY_SAT
                    forced[n] = True
                used = True

        # Warm-up
        if warmup > 0:
            warmup -= 1
            warm[n] = True
            result = 0
        energy[n] = result

    return energy, forced, warm
