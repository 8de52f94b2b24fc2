# Landshut-BF SINR scenes at the element ports

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "solver"))

import adapt_model as am  # noqa: E402
import scenarios as base  # noqa: E402

N_SCENARIO = 200
N_TAP = 3
D0 = (N_TAP - 1) // 2
TRAIN_LEN = 256
STRIDE = 4
LAG = 8
# Shortest spacing the lane allows for a full slot, so that both sequences fit one block
SPACING = TRAIN_LEN + 64
# Each scenario owns one block of tags, its window starting LEAD tags into it
BLOCK = 1024
LEAD = 64
TRAIN_RMS = 8000.0
FS_REF = am.FS_REF_RESET

CLEAN_SNR_DB = (-5.0, 0.0, 10.0, 20.0)
CLEAN_FRACTIONS = (0.0, 0.25, 0.5)
HALF_OFF_SNR_DB = (20.0, 10.0, 0.0, -5.0)
OFFSET_LIMIT_HZ = 200.0e3

# First index of each added kind, in the range that the solver scenarios draw at random
CLEAN_FIRST = 72
HALF_OFF_FIRST = CLEAN_FIRST + len(CLEAN_SNR_DB) * len(CLEAN_FRACTIONS)
HALF_OFF_COUNT = 8
OFFSET_FIRST = HALF_OFF_FIRST + HALF_OFF_COUNT
OFFSET_COUNT = 12
RANDOM_FIRST = OFFSET_FIRST + OFFSET_COUNT


# ---------------------------------------------------------------------------
# Scenario plan


def describe(index):
    """Kind, array, mast and interferers of scenario 'index'. The solver scenarios' draws are
    kept, and indices from CLEAN_FIRST to RANDOM_FIRST - 1 get the added kinds."""
    scn = base.describe(index)
    rng = np.random.default_rng(scn["seed"] + 3_000_017)
    scn["offset_hz"] = 0.0
    scn["phase"] = float(rng.uniform(0.0, 2.0 * np.pi))

    if CLEAN_FIRST <= index < HALF_OFF_FIRST:
        step = index - CLEAN_FIRST
        scn["kind"] = "clean"
        scn["snr_db"] = CLEAN_SNR_DB[step // len(CLEAN_FRACTIONS)]
        scn["frac_delay"] = CLEAN_FRACTIONS[step % len(CLEAN_FRACTIONS)]
        scn["interferers"] = []
    elif HALF_OFF_FIRST <= index < OFFSET_FIRST:
        step = index - HALF_OFF_FIRST
        scn["kind"] = "first_window_half_off"
        scn["snr_db"] = HALF_OFF_SNR_DB[step % len(HALF_OFF_SNR_DB)]
        # The request holds the prediction rounded to a whole sample, and the mast arrives half
        # a sample after the prediction itself
        scn["frac_delay"] = float(rng.uniform(-0.5, 0.5)) + 0.5
        if step < len(HALF_OFF_SNR_DB):
            scn["interferers"] = []
        elif not scn["interferers"]:
            u, v = base.separated_direction(rng, [scn["look"]], scn["layout"])
            scn["interferers"] = [{"u": u, "v": v, "inr_db": float(rng.uniform(10.0, 30.0))}]
    elif OFFSET_FIRST <= index < RANDOM_FIRST:
        step = index - OFFSET_FIRST
        scn["kind"] = "carrier_offset"
        sign = 1.0 if step % 2 == 0 else -1.0
        if step < 2:
            scn["offset_hz"] = sign * OFFSET_LIMIT_HZ
        else:
            scn["offset_hz"] = sign * float(rng.uniform(0.1, 1.0)) * OFFSET_LIMIT_HZ
    return scn


def run_key(scn):
    """Scenarios that can share one run: the element positions and the global settings."""
    return (scn["n_elem"], scn["layout"], scn["load"], scn["q_thresh"])


# ---------------------------------------------------------------------------
# Registers of a scenario


def registers(scn):
    """POS, DIR and CARRIER register values, and the design's taps and steering vector."""
    n = scn["n_elem"]
    x, y = base.array_positions(n, scn["layout"])
    pos_x = np.round(x * 2 ** am.POS_FRAC).astype(np.int64)
    pos_y = np.round(y * 2 ** am.POS_FRAC).astype(np.int64)
    u, v = (int(round(c * 2 ** am.DIR_FRAC)) for c in scn["look"])
    carrier = int(round(scn["carrier"] / am.F_REF * 2 ** 14))
    taps = am.beam_taps(pos_x, pos_y, u, v, FS_REF, N_TAP)
    phase = am.steering_phase(am.path_units(pos_x, pos_y, u, v), carrier)
    nco = int(round(scn["offset_hz"] / am.FS * 2 ** 32)) & 0xFFFFFFFF
    return {
        "x": x,
        "y": y,
        "pos_x": pos_x,
        "pos_y": pos_y,
        "dir": (u & 0xFFFF) | (v & 0xFFFF) << 16,
        "carrier": carrier,
        "taps": taps,
        "steering": am.steering_vector(phase),
        "nco": nco,
    }


# ---------------------------------------------------------------------------
# Signals


def periodic_shift(spectrum, delays):
    """One period of a periodic band-limited signal delayed by 'delays' samples per element,
    shape (period, N)."""
    period = spectrum.shape[0]
    freqs = np.fft.fftfreq(period)
    shift = np.exp(-2j * np.pi * freqs[:, None] * np.asarray(delays)[None, :])
    return np.fft.ifft(spectrum[:, None] * shift, axis=0)


def mast_frame(rng):
    """The mast's frame of SPACING samples, training sequence first, as 16-bit integers. It
    repeats, so the second sequence follows the first SPACING samples later."""
    inside = np.abs(np.fft.fftfreq(SPACING) * am.FS) <= base.BAND_HZ / 2
    bins = np.where(inside, np.exp(2j * np.pi * rng.random(SPACING)), 0.0)
    wave = np.fft.ifft(bins)
    wave *= TRAIN_RMS / np.sqrt(np.mean(np.abs(wave) ** 2))
    return base.quantize16(wave)


def build(scn):
    """Element samples of one block, the mast's own share of them and the true covariances."""
    rng = np.random.default_rng(scn["seed"] + 2_000_003)
    n = scn["n_elem"]
    regs = registers(scn)
    x, y = regs["x"], regs["y"]
    alive = np.ones(n)
    if scn["dead"] is not None:
        alive[scn["dead"]] = 0.0
    scn["alive"] = alive
    taps = regs["taps"] / 2.0 ** am.LTAP_FRAC

    noise_power = (base.FULL_SCALE * 10.0 ** (base.NOISE_DBFS / 20.0)) ** 2
    if scn["kind"] == "saturating_40db":
        noise_power *= 10.0 ** 0.5
    signal_power = noise_power * 10.0 ** (scn["snr_db"] / 10.0)

    # Mast: the frame at its true delay, carrier phase and offset
    frame = mast_frame(rng)
    slot = frame[:TRAIN_LEN]
    arrival = LEAD + LAG - D0 + scn["frac_delay"]
    tau = am.plane_delays(x, y, *scn["look"])
    period = periodic_shift(np.fft.fft(frame), arrival - tau * am.FS)
    tags = np.arange(BLOCK)
    mast = period[tags % SPACING] * np.sqrt(signal_power) / TRAIN_RMS
    mast *= np.exp(2j * np.pi * scn["carrier"] * tau)[None, :]
    rotation = scn["phase"] + 2.0 * np.pi * scn["offset_hz"] * (tags - arrival) / am.FS
    mast *= np.exp(1j * rotation)[:, None]
    mast *= alive[None, :]

    # Interferers and noise
    total = mast.copy()
    for intf in scn["interferers"]:
        power = noise_power * 10.0 ** (intf["inr_db"] / 10.0)
        spec = base.source_spectrum(rng, power, False)
        total += base.element_series(spec, am.plane_delays(x, y, intf["u"], intf["v"]), 0.0,
                                     scn["carrier"])
    sigma = np.sqrt(noise_power / 2.0)
    total += sigma * (rng.normal(size=total.shape) + 1j * rng.normal(size=total.shape))
    total *= alive[None, :]
    elements = base.quantize16(total)

    # True covariances of the filtered elements across the band
    r_signal = base.band_covariance(base.response(scn, x, y, taps, *scn["look"]), signal_power)
    r_rest = np.diag(noise_power * alive * np.sum(taps ** 2, axis=1)).astype(complex)
    for intf in scn["interferers"]:
        power = noise_power * 10.0 ** (intf["inr_db"] / 10.0)
        r_rest += base.band_covariance(base.response(scn, x, y, taps, intf["u"], intf["v"]), power)
    channel = np.sum(taps, axis=1) * np.exp(2j * np.pi * scn["carrier"] * tau) * alive

    clipped = int(np.sum((np.abs(elements.real) >= 32767) | (np.abs(elements.imag) >= 32767)))
    return {
        "regs": regs,
        "slot": slot,
        "elements": elements,
        "mast": mast,
        "r_signal": r_signal,
        "r_rest": r_rest,
        "channel": channel,
        "clipped": clipped,
    }


def filtered(signal, taps, tags):
    """sum over j of Lt[e][j] / 2^16 * signal[t - j] at the given tags, in float64."""
    out = np.zeros((len(tags), signal.shape[1]), dtype=complex)
    for j in range(taps.shape[1]):
        out += signal[np.asarray(tags) - j] * (taps[:, j] / 2.0 ** am.LTAP_FRAC)[None, :]
    return out


def snapshot_tags(stride=STRIDE):
    """Block tags of the snapshot rows: t_n = T0 + n D."""
    return LEAD + stride * np.arange(am.N_SNAP)
