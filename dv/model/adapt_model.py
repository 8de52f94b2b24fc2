# Landshut-BF adaptive loop reference model

import os

import numpy as np

# Sizes of the adaptive loop
N_LAG = 16
N_SNAP = 64
N_SLOT = 4
SLOT_LEN = 256
STRIDE_MIN = 4
MANT_W = 24
LOAD_FRAC = 12
QTH_FRAC = 16
LTAP_FRAC = 16
DIR_FRAC = 14
POS_FRAC = 12

# Register values after reset
TRAIN_SPACING_RESET = 8000
LOAD_RESET = 0x0010
Q_THRESH_RESET = 0x1000
PEAK_THRESH_RESET = 0x40
TX_LEVEL_RESET = 0x4000
FS_REF_RESET = 0x03A83B
CARRIER_RESET = 0x4000
TRAIN_CFG_RESET = 0x00040100
# Apply lead of timed commands: a swap of sample T applies in the cycle of now = T - A_LEAD
A_LEAD = 16

# Physical constants of the reference flow
FS = 400.0e6
F_REF = 28.0e9

MANT_MAX = (1 << (MANT_W - 1)) - 1
W_EXP_MIN = -128
W_EXP_MAX = 127


def signed(value, bits):
    value = np.asarray(value, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(value >> (bits - 1) & 1, value - (1 << bits), value)


def unpack_words(words):
    """Complex samples from {Q[15:0], I[15:0]} words."""
    words = np.asarray(words, dtype=np.int64)
    return signed(words, 16) + 1j * signed(words >> 16, 16)


def pack_words(values):
    """{Q[15:0], I[15:0]} words from integer-valued complex samples."""
    values = np.asarray(values)
    re = np.asarray(np.real(values), dtype=np.int64) & 0xFFFF
    im = np.asarray(np.imag(values), dtype=np.int64) & 0xFFFF
    return im << 16 | re


def from_mantissas(mant_i, mant_q, exponent):
    """Block floating point to complex: mantissa times 2^exponent."""
    mant_i = signed(mant_i, MANT_W).astype(float)
    mant_q = signed(mant_q, MANT_W).astype(float)
    return (mant_i + 1j * mant_q) * 2.0 ** exponent


def to_mantissas(vector):
    """Block floating point of a complex vector: the smallest exponent whose
    rounded mantissas fit 24 bits."""
    vector = np.asarray(vector, dtype=complex)
    peak = max(np.max(np.abs(vector.real)), np.max(np.abs(vector.imag)), 1e-300)
    exponent = int(np.ceil(np.log2(peak / MANT_MAX)))
    while True:
        scaled = vector / 2.0 ** exponent
        mant_i = np.round(scaled.real).astype(np.int64)
        mant_q = np.round(scaled.imag).astype(np.int64)
        if max(np.max(np.abs(mant_i)), np.max(np.abs(mant_q))) <= MANT_MAX:
            return mant_i, mant_q, exponent
        exponent += 1


# ---------------------------------------------------------------------------
# MVDR in float64, the independent reference of the solver


def covariance(snapshots):
    """R = (1/64) sum over rows of x x^H, rows of shape (64, N)."""
    x = np.asarray(snapshots, dtype=complex)
    return x.T @ x.conj() / x.shape[0]


def loading(load, snap_energy, n_elem):
    """d = LOAD / 2^12 * trace(R) / N with trace(R) = SNAP_ENERGY / 64."""
    return load / 2.0 ** LOAD_FRAC * (snap_energy / N_SNAP) / n_elem


def mvdr(r, h, d):
    """u = (R + dI)^-1 h, q = h^H u, w = u / q. Returns (w, q). A zero channel
    vector gives q = 0 and no weights, and a singular R + dI gives neither."""
    n = r.shape[0]
    h = np.asarray(h, dtype=complex)
    if not np.any(h):
        return None, 0.0
    loaded = r + d * np.eye(n)
    try:
        np.linalg.cholesky(loaded)
    except np.linalg.LinAlgError:
        return None, None
    u = np.linalg.solve(loaded, h)
    q = np.vdot(h, u).real
    return u / q, q


def weak_test(q, q_thresh, e_ref):
    """Training is weak when h^H u < (Q_THRESH / 2^16) * E_REF."""
    return q < q_thresh / 2.0 ** QTH_FRAC * e_ref


def weak_margin(q, q_thresh, e_ref):
    """Relative distance of h^H u from the weak threshold."""
    limit = q_thresh / 2.0 ** QTH_FRAC * e_ref
    return (q - limit) / limit if limit > 0 else np.inf


def output_sinr_db(w, r_signal, r_interference):
    """Output SINR of weights w (y = w^H x) for signal and interference-plus-noise
    covariances."""
    signal = np.real(np.vdot(w, r_signal @ w))
    rest = np.real(np.vdot(w, r_interference @ w))
    if rest <= 0:
        return np.inf
    return 10.0 * np.log10(max(signal, 1e-300) / rest)


def w_exp_range(w):
    """Shared exponents that put the largest part of w between 2^20 and 2^22,
    widened by the solver's error bound."""
    peak = max(np.max(np.abs(np.real(w))), np.max(np.abs(np.imag(w))))
    low = int(np.ceil(np.log2(peak * (1 - 2.0 ** -10)) - 22))
    high = int(np.floor(np.log2(peak * (1 + 2.0 ** -10)) - 20))
    return low, high


def unrepresentable(w, q, d):
    """Whether a result that is not weak must fall back (True), must not (False) or
    may do either (None), from the fallback causes other than weak training."""
    if q is None:
        return True, "singular loaded covariance"
    if q <= 0:
        return True, "non-positive h^H u"
    low, high = w_exp_range(w)
    if high < W_EXP_MIN or low > W_EXP_MAX:
        return True, "W_EXP %d to %d out of range" % (low, high)
    if low < W_EXP_MIN or high > W_EXP_MAX:
        return None, "W_EXP %d to %d at the edge of its range" % (low, high)

    # Without loading an ill-conditioned covariance may overflow the solves
    if d == 0:
        return None, "no loading"
    return False, "representable"


def solve_scenario(n_elem, load, q_thresh, e_ref, snap_energy, h, snapshots):
    """Float64 view of one solver run: weights, h^H u, loading, the weak test and
    the other fallback causes."""
    r = covariance(snapshots)
    d = loading(load, snap_energy, n_elem)
    w, q = mvdr(r, h, d)

    # A singular covariance gives no h^H u, so the weak test cannot find it weak
    if q is None:
        weak, margin = False, np.inf
    else:
        weak, margin = bool(weak_test(q, q_thresh, e_ref)), weak_margin(q, q_thresh, e_ref)
    fallback, cause = unrepresentable(w, q, d)
    return {
        "w": w,
        "q": q,
        "d": d,
        "weak": weak,
        "margin": margin,
        "unrepresentable": fallback,
        "cause": cause,
    }


# ---------------------------------------------------------------------------
# Geometry and steering


def plane_delays(x_wl, y_wl, u, v):
    """tau_e in seconds: element e at (X_e, Y_e) reference wavelengths sees a plane
    wave from (u, v) earlier than the array origin by (X_e u + Y_e v) / f_ref."""
    return (np.asarray(x_wl) * u + np.asarray(y_wl) * v) / F_REF


def steering(x_wl, y_wl, u, v, carrier):
    """Narrowband response exp(j 2 pi f_c tau_e) of the elements."""
    tau = plane_delays(x_wl, y_wl, u, v)
    return np.exp(2j * np.pi * carrier * tau)


def lagrange_taps(delay, n_tap):
    """Lagrange fractional-delay taps L_k (k = 0 .. n_tap-1) for a delay in samples
    measured from the centre tap, so that sum_k L_k x[t-k] estimates x(t - c - delay)
    with c = (n_tap - 1) / 2."""
    centre = (n_tap - 1) / 2.0
    point = centre + delay
    taps = np.ones(n_tap)
    for k in range(n_tap):
        for m in range(n_tap):
            if m != k:
                taps[k] *= (point - m) / (k - m)
    return taps


# ---------------------------------------------------------------------------
# Coefficient generator, bit-exact steering phase, element delay and Lagrange taps


def path_units(x, y, u, v):
    """p_e = X_e U + Y_e V in 2^-26 wavelengths, from signed register values."""
    return np.asarray(x, dtype=np.int64) * int(u) + np.asarray(y, dtype=np.int64) * int(v)


def steering_phase(p, carrier):
    """phi_e = ((p_e C + 2^15) >> 16) mod 2^24, in 2^-24 turns."""
    p = np.asarray(p, dtype=object)
    return np.array([((int(q) * int(carrier) + (1 << 15)) >> 16) % (1 << 24) for q in p],
                    dtype=np.int64)


def element_delay(p, fs_ref):
    """d_e = clamp((p_e F + 2^33) >> 34, -2^15, 2^15), in 2^-16 samples."""
    return np.array([min(max((int(q) * int(fs_ref) + (1 << 33)) >> 34, -(1 << 15)), 1 << 15)
                     for q in np.asarray(p, dtype=object)], dtype=np.int64)


def steering_vector(phase):
    return np.exp(2j * np.pi * np.asarray(phase, dtype=float) / 2.0 ** 24)


def lagrange_constants(n_tap):
    """C_k = sign(q_k) floor(2^20 / |q_k| + 1/2), q_k = product over m != k of (k - m)."""
    constants = []
    for k in range(n_tap):
        q = 1
        for m in range(n_tap):
            if m != k:
                q *= k - m
        magnitude = ((1 << 21) + abs(q)) // (2 * abs(q))
        constants.append(magnitude if q > 0 else -magnitude)
    return constants


def lagrange_taps_exact(delay, n_tap):
    """Q2.16 Lagrange taps of one element for its delay in 2^-16 samples."""
    if n_tap == 1:
        return [1 << 16]
    big_d = int(delay) + (n_tap - 1) * (1 << 15)
    taps = []
    for k, constant in enumerate(lagrange_constants(n_tap)):
        t = constant
        for m in range(n_tap):
            if m != k:
                t = (t * (big_d - m * (1 << 16)) + (1 << 15)) >> 16
        taps.append((t + (1 << 3)) >> 4)
    return taps


def beam_taps(x, y, u, v, fs_ref, n_tap):
    """Lagrange taps of every element of a beam, shape (N, N_TAP)."""
    delays = element_delay(path_units(x, y, u, v), fs_ref)
    return np.array([lagrange_taps_exact(d, n_tap) for d in delays], dtype=np.int64)


# ---------------------------------------------------------------------------
# Registers and windows of the adaptive loop, as the register model sees them

OKAY = 0
SLVERR = 2

# Offset: (name, type, reset, writable mask)
GLOBAL_REGS = {
    0x098: ("TRAIN_SPACING", "RW", TRAIN_SPACING_RESET, 0xFFFFFFFF),
    0x09C: ("LOAD", "RW", LOAD_RESET, 0xFFFF),
    0x0A0: ("Q_THRESH", "RW", Q_THRESH_RESET, 0xFFFF),
    0x0A4: ("PEAK_THRESH", "RW", PEAK_THRESH_RESET, 0xFF),
    0x0A8: ("TX_LEVEL", "RW", TX_LEVEL_RESET, 0xFFFF),
    0x0AC: ("FS_REF", "RW", FS_REF_RESET, 0xFFFFFF),
}
BEAM_REGS = {
    0x1C: ("TRAIN_OFFSET", "RW", 0, 0xFFFFFFFF),
    0x20: ("TRAIN_CFG", "RW", TRAIN_CFG_RESET, 0x03FFF1FF),
    0x24: ("DIR", "RW", 0, 0xFFFFFFFF),
    0x28: ("CARRIER", "RW", CARRIER_RESET, 0xFFFF),
    0x2C: ("TRAIN_CTRL", "RWAC", 0, 0x1),
    0x30: ("TRAIN_STAT", "RO", 0, 0),
    0x34: ("RESID_FREQ", "RO", 0, 0),
    0x38: ("PHI_MEAS", "RO", 0, 0),
    0x3C: ("THETA_REF", "RO", 0, 0),
}
ELEM_REGS = {
    0x24: ("POS", "RW", 0, 0xFFFFFFFF),
}
GLOBAL_FIRST = 0x098
GLOBAL_LAST = 0x0BC
BEAM_FIRST = 0x1C
ELEM_FIRST = 0x24

TRAIN_CFG_EN = 1 << 24
CTRL_AUTO = 1 << 2

SHADOW_FREE = 0
SHADOW_READY = 1
SHIFT_FIELDS = 0x00FF1F1F
COEF_FIELD = 0x3FFFF

# Interrupt bits that the adaptive loop sets at times the specification leaves open, and those
# of them that the correlator's logged events place outside automatic mode
IRQ_ADAPT = (1 << 8) | (1 << 9) | (1 << 10) | (1 << 11) | (1 << 17)
IRQ_CORRELATOR = (1 << 8) | (1 << 9)


def pos_reset(elem, n_elem):
    """POS after reset: a centred half-wavelength line along X."""
    return (2048 * elem - 1024 * (n_elem - 1)) & 0xFFFF


def decode(addr, params):
    """Decode an address of the adaptive loop, None for every other address."""
    if GLOBAL_FIRST <= addr <= GLOBAL_LAST:
        entry = GLOBAL_REGS.get(addr)
        return ("adapt", "global", entry[0], None) if entry else ("error",)
    if 0x100 <= addr < 0x200 and addr & 0x3F >= BEAM_FIRST:
        beam = (addr - 0x100) >> 6
        entry = BEAM_REGS.get(addr & 0x3F)
        if beam >= params.n_beam or entry is None:
            return ("error",)
        return ("adapt", "beam", entry[0], beam)
    if 0x800 <= addr < 0x1000 and addr & 0x3F >= ELEM_FIRST:
        elem = (addr - 0x800) >> 6
        entry = ELEM_REGS.get(addr & 0x3F)
        if elem >= params.n_elem or entry is None:
            return ("error",)
        return ("adapt", "elem", entry[0], elem)
    if 0x2000 <= addr < 0x3000:
        return ("adapt", "train", (addr >> 10) & 3, (addr >> 2) & 0xFF)
    if 0x3000 <= addr < 0x3800:
        beam = (addr >> 8) & 3
        elem = (addr >> 3) & 0x1F
        if beam >= params.n_beam or elem >= params.n_elem:
            return ("error",)
        kind = "weight" if addr >> 10 & 1 else "channel"
        return ("adapt", kind, beam, elem, (addr >> 2) & 1)
    if addr >= 0x8000:
        beam = (addr >> 13) & 3
        row = (addr >> 7) & 0x3F
        elem = (addr >> 2) & 0x1F
        if beam >= params.n_beam or elem >= params.n_elem:
            return ("error",)
        return ("adapt", "snap", beam, row, elem)
    return None


def _merge(old, data, strb, field):
    mask = 0
    for k in range(4):
        if strb >> k & 1:
            mask |= 0xFF << (8 * k)
    mask &= field
    return (old & ~mask) | (data & mask)


class AdaptRegs:
    """Register values of the adaptive loop in one reset epoch. Values that hardware
    changes at times the specification leaves open are predicted only until the
    loop first runs, and checked afterwards from the log by the adaptive checks."""

    def __init__(self, params):
        self.params = params
        self.globals = {entry[0]: entry[2] for entry in GLOBAL_REGS.values()}
        self.beams = [{entry[0]: entry[2] for entry in BEAM_REGS.values()}
                      for _ in range(params.n_beam)]
        self.elems = [{"POS": pos_reset(e, params.n_elem)} for e in range(params.n_elem)]
        self.slots = np.zeros((N_SLOT, SLOT_LEN), dtype=np.int64)
        self.slot_known = np.zeros((N_SLOT, SLOT_LEN), dtype=np.int64)
        self.active_from = None
        self.learned = []
        self.unknown_banks = set()
        self.marks = []
        self.history = []

    def _entry(self, table, name):
        for entry in table.values():
            if entry[0] == name:
                return entry
        raise KeyError(name)

    def loop_started(self, cycle):
        """Mark the first cycle from which the adaptive loop may act."""
        if self.active_from is None:
            self.active_from = cycle

    def active(self, cycle):
        return self.active_from is not None and cycle >= self.active_from

    def judge_write(self, where, event, control):
        kind = where[1]
        if kind in ("channel", "weight", "snap"):
            return SLVERR
        if kind == "beam" and where[2] == "TRAIN_CFG":
            value = _merge(self.beams[where[3]]["TRAIN_CFG"], event.data, event.strb,
                           self._entry(BEAM_REGS, "TRAIN_CFG")[3])
            length = value & 0x1FF
            stride = value >> 16 & 0xFF
            if length == 0 or length > SLOT_LEN or stride < STRIDE_MIN:
                return SLVERR
        return OKAY

    def apply_write(self, where, event, resp, cycle, control):
        if resp != OKAY:
            return
        kind = where[1]
        data = event.data
        strb = event.strb
        if kind == "global":
            entry = self._entry(GLOBAL_REGS, where[2])
            self.globals[where[2]] = _merge(self.globals[where[2]], data, strb, entry[3])
        elif kind == "beam":
            name, beam = where[2], where[3]
            entry = self._entry(BEAM_REGS, name)
            if entry[1] == "RW":
                self.beams[beam][name] = _merge(self.beams[beam][name], data, strb, entry[3])
                if name == "TRAIN_CFG" and self.beams[beam][name] & TRAIN_CFG_EN:
                    self.loop_started(cycle)
            elif entry[1] == "RWAC" and _merge(0, data, strb, entry[3]):
                self.loop_started(cycle)
        elif kind == "elem":
            name, elem = where[2], where[3]
            entry = self._entry(ELEM_REGS, name)
            self.elems[elem][name] = _merge(self.elems[elem][name], data, strb, entry[3])
        elif kind == "train":
            slot, k = where[2], where[3]
            self.slots[slot, k] = _merge(int(self.slots[slot, k]), data, strb, 0xFFFFFFFF)
            self.slot_known[slot, k] = _merge(int(self.slot_known[slot, k]), 0xFFFFFFFF, strb,
                                              0xFFFFFFFF)
        self.history.append((cycle, where, int(data), int(strb)))

    def ctrl_written(self, cycle, ctrl):
        if ctrl & CTRL_AUTO:
            self.loop_started(cycle)

    def read(self, where, cycle):
        """(resp, value, mask) of a read sampled in cycle."""
        kind = where[1]
        if kind == "global":
            return OKAY, self.globals[where[2]], 0xFFFFFFFF
        if kind == "beam":
            name, beam = where[2], where[3]
            entry = self._entry(BEAM_REGS, name)
            if entry[1] == "RWAC":
                return OKAY, 0, 0xFFFFFFFF
            if entry[1] == "RO":
                if self.active(cycle):
                    return OKAY, 0, 0
                return OKAY, entry[2], 0xFFFFFFFF
            return OKAY, self.beams[beam][name], 0xFFFFFFFF
        if kind == "elem":
            return OKAY, self.elems[where[3]][where[2]], 0xFFFFFFFF
        if kind == "train":
            slot, k = where[2], where[3]
            return OKAY, int(self.slots[slot, k]), int(self.slot_known[slot, k])
        if self.active(cycle):
            return OKAY, 0, 0
        return OKAY, 0, 0xFFFFFFFF

    def int_stat_mask(self, cycle):
        """INT_STAT bits whose value the register model leaves to the adaptive checks. In an
        epoch with automatic mode the logs place every one of them."""
        if not self.active(cycle):
            return 0
        if getattr(self, "predicted_from", None) is not None and cycle >= self.predicted_from:
            return 0
        if getattr(self, "correlator_from", None) is not None and cycle >= self.correlator_from:
            return IRQ_ADAPT & ~IRQ_CORRELATOR
        return IRQ_ADAPT

    # Shadows that the generator writes: the register model learns their contents
    # from read-back, and the adaptive checks judge them

    def learn_register(self, control, event, name, index, cycle):
        if name == "SHADOW_STATE" and self.active(cycle):
            for beam in range(self.params.n_beam):
                seen = event.data >> (2 * beam) & 3
                if control.shadow[beam] == SHADOW_FREE and seen == SHADOW_READY:
                    control.shadow[beam] = SHADOW_READY
                    self.unknown_banks.add((1 - control.master[beam], beam))
                    self.marks.append((cycle, beam))
            return False
        if name in ("SHIFT0", "SHIFT1"):
            bank = 0 if name == "SHIFT0" else 1
            if (bank, index) in self.unknown_banks and bank != control.master[index]:
                control.shift[index][bank] = event.data & SHIFT_FIELDS
                self.learned.append((cycle, "shift", bank, index, event.data & SHIFT_FIELDS))
                return True
        return False

    def learn_coef(self, control, event, where, cycle):
        _, bank, beam, elem, tap, part = where
        if (bank, beam) not in self.unknown_banks or bank == control.master[beam]:
            return False
        control.coef[bank, beam, elem, tap, part] = event.data & COEF_FIELD
        self.learned.append((cycle, "coef", bank, beam, (elem, tap, part), event.data & COEF_FIELD))
        return True


# ---------------------------------------------------------------------------
# Training correlator, bit-exact


def ones(value):
    """v for v >= 0 and -v - 1 for v < 0."""
    return value if value >= 0 else -value - 1


def bit_length(value):
    return int(value).bit_length()


def slot_sequence(words, length):
    """Integer I and Q of a slot's first 'length' samples, zero from 'length' on."""
    words = np.asarray(words, dtype=np.int64)
    si = np.zeros(SLOT_LEN + N_LAG, dtype=np.int64)
    sq = np.zeros(SLOT_LEN + N_LAG, dtype=np.int64)
    si[:length] = signed(words[:length], 16)
    sq[:length] = signed(words[:length] >> 16, 16)
    return si, sq


def e_ref(words, length):
    """e_ref = L * sum over k < L of si^2 + sq^2."""
    si, sq = slot_sequence(words, length)
    return int(length) * int(np.sum(si[:length] ** 2 + sq[:length] ** 2))


def beam_correlation(ri, rq, first, si, sq, length):
    """C[l] for l < 16 over tags first + l + k, from beam arrays indexed by tag offset."""
    ci = []
    cq = []
    for lag in range(N_LAG):
        a = ri[first + lag:first + lag + length].astype(object)
        b = rq[first + lag:first + lag + length].astype(object)
        s_i = si[:length].astype(object)
        s_q = sq[:length].astype(object)
        ci.append(int(np.sum(a * s_i + b * s_q)))
        cq.append(int(np.sum(b * s_i - a * s_q)))
    return ci, cq


def peak_test(ci, cq, peak_thresh):
    """Block-scaled peak: (p, detect, a[p], b[p], P, Psum)."""
    merged = 0
    for x, y in zip(ci, cq):
        merged |= ones(x) | ones(y)
    shift = max(bit_length(merged) - 17, 0)
    a = [x >> shift for x in ci]
    b = [y >> shift for y in cq]
    power = [x * x + y * y for x, y in zip(a, b)]
    peak = max(power)
    p = power.index(peak)
    total = sum(power)
    detect = peak > 0 and 256 * peak >= peak_thresh * total
    return p, detect, a, b, power, total


def scaled_at(ci, cq, p):
    """a[p], b[p] of a sequence with its own block scale."""
    merged = 0
    for x, y in zip(ci, cq):
        merged |= ones(x) | ones(y)
    shift = max(bit_length(merged) - 17, 0)
    return ci[p] >> shift, cq[p] >> shift


def angle16(a, b):
    """round(atan2(b, a) 2^16 / 2 pi) mod 2^16, 0 for a = b = 0. The block may differ by 1."""
    if a == 0 and b == 0:
        return 0
    return int(np.round(np.arctan2(b, a) * 65536.0 / (2.0 * np.pi))) % 65536


def angle_close(seen, expected, tolerance=1):
    diff = (int(seen) - int(expected)) % 65536
    return min(diff, 65536 - diff) <= tolerance


def resid_freq(phi1, phi2, spacing):
    """RESID_FREQ from the two phases and SP, 32-bit two's complement."""
    delta = ((phi2 - phi1 + (1 << 15)) % (1 << 16)) - (1 << 15)
    e = bit_length(spacing)
    n = spacing << (24 - e) if e <= 24 else spacing >> (e - 24)
    r = (1 << 47) // n
    return ((delta * r + (1 << (e + 6))) >> (e + 7)) & 0xFFFFFFFF


def channel_vector(xi, xq, first, lag, si, sq, length, taps):
    """V[e] = sum over j of Lt[e][j] G[e][lag - j], G[e][m] = sum over k of
    x_e[T0 + m + k] conj(s[k]). xi, xq indexed [tag - T0 + N_TAP, e] from 'first'."""
    n_elem = xi.shape[1]
    n_tap = taps.shape[1]
    s_i = si[:length].astype(object)
    s_q = sq[:length].astype(object)
    v_re = []
    v_im = []
    for e in range(n_elem):
        acc_re = 0
        acc_im = 0
        for j in range(n_tap):
            m = lag - j
            a = xi[first + m:first + m + length, e].astype(object)
            b = xq[first + m:first + m + length, e].astype(object)
            g_re = int(np.sum(a * s_i + b * s_q))
            g_im = int(np.sum(b * s_i - a * s_q))
            acc_re += int(taps[e, j]) * g_re
            acc_im += int(taps[e, j]) * g_im
        v_re.append(acc_re)
        v_im.append(acc_im)
    return v_re, v_im


def h_mantissas(v_re, v_im):
    """24-bit mantissas and h_exp of the channel vector."""
    merged = 0
    for x, y in zip(v_re, v_im):
        merged |= ones(x) | ones(y)
    shift = bit_length(merged) - 23
    limit = (1 << 23) - 1

    def scale(value):
        if shift <= 0:
            m = value << -shift
        else:
            m = (value + (1 << (shift - 1))) >> shift
        return min(max(m, -(1 << 23)), limit)

    return [scale(x) for x in v_re], [scale(y) for y in v_im], shift - 16


def snapshot_rows(xi, xq, first, stride, taps):
    """Snapshot words (64, N) and snap_energy, with xi, xq indexed [tag - T0 + N_TAP, e]
    from 'first' (the index of tag T0)."""
    n_elem = xi.shape[1]
    n_tap = taps.shape[1]
    rows_i = np.zeros((N_SNAP, n_elem), dtype=np.int64)
    rows_q = np.zeros((N_SNAP, n_elem), dtype=np.int64)
    for n in range(N_SNAP):
        t = first + n * stride
        acc_i = np.zeros(n_elem, dtype=np.int64)
        acc_q = np.zeros(n_elem, dtype=np.int64)
        for j in range(n_tap):
            acc_i += taps[:, j] * xi[t - j]
            acc_q += taps[:, j] * xq[t - j]
        rows_i[n] = np.clip((acc_i + (1 << 15)) >> 16, -32768, 32767)
        rows_q[n] = np.clip((acc_q + (1 << 15)) >> 16, -32768, 32767)
    energy = int(np.sum(rows_i ** 2 + rows_q ** 2))
    return rows_i, rows_q, energy


def describe(where):
    """Short name of a decoded address of the adaptive loop."""
    kind = where[1]
    if kind in ("global", "beam", "elem"):
        return where[2] if where[3] is None else "%s[%d]" % (where[2], where[3])
    return "%s%s" % (kind, list(where[2:]))


# ---------------------------------------------------------------------------
# Checks of a logged run against the adaptive loop's specification

OFS_TRAIN_STAT = 0x30
OFS_RESID_FREQ = 0x34
OFS_PHI_MEAS = 0x38
OFS_THETA_REF = 0x3C
STAT_CORR_MASK = 0x00FF01FF
H_EXP_ZERO = -39
TX_GAIN_TOL = 0.01
SHIFT_GAIN_TOL = 2.0 ** -8
COEF_RESIDUAL = 2.0
ROT_TOL_TURNS = 2.0 ** -16


def sign_extend24(value):
    value &= 0xFFFFFF
    return value - (1 << 24) if value >> 23 else value


def replay(control, cycle):
    """Register values of the adaptive loop as they stood at the end of a cycle."""
    regs = AdaptRegs(control.params)
    for when, where, data, strb in control.adapt.history:
        if when > cycle:
            break

        class _Write:
            pass

        event = _Write()
        event.data = data
        event.strb = strb
        regs.apply_write(where, event, OKAY, when, None)
    return regs


def zero_delay_taps(n_elem, n_tap):
    return np.array([lagrange_taps_exact(0, n_tap)] * n_elem, dtype=np.int64)


def register_taps(regs, beam, n_elem, n_tap):
    """The generator's taps of a beam from POS, DIR and FS_REF."""
    x = [signed(regs.elems[e]["POS"] & 0xFFFF, 16) for e in range(n_elem)]
    y = [signed(regs.elems[e]["POS"] >> 16, 16) for e in range(n_elem)]
    direction = regs.beams[beam]["DIR"]
    u = int(signed(direction & 0xFFFF, 16))
    v = int(signed(direction >> 16, 16))
    return beam_taps(np.array(x, dtype=np.int64), np.array(y, dtype=np.int64), u, v,
                     regs.globals["FS_REF"], n_tap)


def register_steering(regs, beam, n_elem):
    x = [int(signed(regs.elems[e]["POS"] & 0xFFFF, 16)) for e in range(n_elem)]
    y = [int(signed(regs.elems[e]["POS"] >> 16, 16)) for e in range(n_elem)]
    direction = regs.beams[beam]["DIR"]
    u = int(signed(direction & 0xFFFF, 16))
    v = int(signed(direction >> 16, 16))
    carrier = regs.beams[beam]["CARRIER"] & 0xFFFF
    return steering_vector(steering_phase(path_units(x, y, u, v), carrier))


class Window:
    """One training window declared by the bench, with its predicted results."""

    def __init__(self, beam, t0, slot, taps_kind, where):
        self.beam = beam
        self.t0 = t0
        self.slot = slot
        self.taps_kind = taps_kind
        self.where = where
        self.error = None


class AdaptChecker:
    def __init__(self, log, prediction, tally):
        self.log = log
        self.prediction = prediction
        self.tally = tally
        self.params = log.params
        self.windows = []
        self.lags = {}
        self.lag_time = {}

    def fail(self, cycle, what, expected, seen):
        self.tally.fail(cycle, what, expected, seen)

    def epoch_of(self, cycle):
        for control, datapath in self.prediction.epochs:
            if control.start <= cycle <= control.stop:
                return control, datapath
        return None, None

    def reads_between(self, addr, first, last):
        return [e for e in self.log.events
                if e.kind == "R" and e.addr == addr and first <= e.cycle <= last]

    # Windows

    def declare(self, words, where):
        try:
            beam, t0, slot = int(words[1]), int(words[2]), int(words[3])
            taps_kind = words[4]
        except (ValueError, IndexError):
            self.fail(-1, "MEASURE ADAPT_WINDOW", "beam T0 slot zero|dir", " ".join(words))
            return
        if taps_kind not in ("zero", "dir") or beam >= self.params.n_beam or slot >= N_SLOT:
            self.fail(-1, "MEASURE ADAPT_WINDOW", "beam T0 slot zero|dir", " ".join(words))
            return
        self.windows.append(Window(beam, t0, slot, taps_kind, where))

    def predict_window(self, window, next_cycle):
        params = self.params
        n_elem = params.n_elem
        n_tap = params.n_tap
        found = None
        for control, datapath in self.prediction.epochs:
            rows = np.nonzero(control.now_trace == np.uint64(window.t0))[0]
            if len(rows):
                found = (control, datapath, int(rows[0]))
                break
        if found is None:
            window.error = "tag %d never occurs" % window.t0
            return
        control, datapath, row0 = found
        window.control = control
        window.datapath = datapath
        window.cycle0 = control.start + row0
        regs = replay(control, window.cycle0 - 1)
        window.regs = regs
        cfg = regs.beams[window.beam]["TRAIN_CFG"]
        length = cfg & 0x1FF
        stride = max(cfg >> 16 & 0xFF, STRIDE_MIN)
        spacing = max(regs.globals["TRAIN_SPACING"], length + 64)
        window.length = length
        window.stride = stride
        window.spacing = spacing
        if not 1 <= length <= SLOT_LEN:
            window.error = "TRAIN_CFG.LEN %d outside 1 to 256" % length
            return
        known = regs.slot_known[window.slot, :length]
        if np.any(known != 0xFFFFFFFF):
            window.error = "slot %d not fully written before the window" % window.slot
            return
        last_row = row0 + spacing + length + N_LAG
        if last_row >= datapath.length or row0 < n_tap:
            window.error = "window runs past the logged cycles"
            return

        # Tracked lag before the window
        lag = self.lags.get(window.beam, 0)
        for when, where, data, strb in control.adapt.history:
            if when >= window.cycle0:
                break
            if (where[1] == "beam" and where[2] == "TRAIN_CFG" and where[3] == window.beam
                    and strb >> 1 & 1 and when > self.lag_time.get(window.beam, -1)):
                lag = data >> 12 & 0xF
                self.lag_time[window.beam] = when
        window.lag = lag

        # Beam correlation, both sequences
        si, sq = slot_sequence(regs.slots[window.slot], length)
        ri = datapath.out_i[:, window.beam]
        rq = datapath.out_q[:, window.beam]
        ci1, cq1 = beam_correlation(ri, rq, row0, si, sq, length)
        ci2, cq2 = beam_correlation(ri, rq, row0 + spacing, si, sq, length)
        p, detect, a, b, _, _ = peak_test(ci1, cq1, regs.globals["PEAK_THRESH"])
        a2, b2 = scaled_at(ci2, cq2, p)
        window.peak = p
        window.detect = detect
        window.phi1 = angle16(a[p], b[p])
        window.phi2 = angle16(a2, b2)
        window.theta = int(datapath.phase[row0 + p, window.beam]) & 0xFFFFFFFF
        window.new_lag = p if detect else lag
        self.lags[window.beam] = window.new_lag

        # Channel vector, snapshots, energies
        if window.taps_kind == "zero":
            taps = zero_delay_taps(n_elem, n_tap)
        else:
            taps = register_taps(regs, window.beam, n_elem, n_tap)
        window.taps = taps
        xi = datapath.aligned_i
        xq = datapath.aligned_q
        v_re, v_im = channel_vector(xi, xq, row0, lag, si, sq, length, taps)
        window.h_i, window.h_q, window.h_exp = h_mantissas(v_re, v_im)
        if not any(v_re) and not any(v_im):
            window.h_exp = H_EXP_ZERO
        window.rows_i, window.rows_q, window.snap_energy = snapshot_rows(xi, xq, row0, stride, taps)
        window.e_ref = e_ref(regs.slots[window.slot], length)
        window.res_cycle = window.cycle0 + max(lag + length + 2 * n_elem + 22, 63 * stride + 18)
        window.meas_cycle = window.cycle0 + spacing + length + 90
        window.next_cycle = next_cycle

        # Float64 MVDR on the same inputs
        h = from_mantissas(np.array(window.h_i), np.array(window.h_q), window.h_exp)
        snaps = window.rows_i + 1j * window.rows_q
        window.h = h
        window.solution = solve_scenario(n_elem, regs.globals["LOAD"], regs.globals["Q_THRESH"],
                                         window.e_ref, window.snap_energy, h, snaps)

    def check_window(self, window):
        tally = self.tally
        beam = window.beam
        base = 0x100 + 0x40 * beam
        label = "window beam %d T0 %d" % (beam, window.t0)
        first = window.meas_cycle + 3
        last = window.next_cycle
        marks = [c for c, b in window.control.adapt.marks if b == beam and c > window.cycle0]
        solved = marks[0] if marks else None

        # Registers of the correlator
        for event in self.reads_between(base + OFS_TRAIN_STAT, first, last):
            expected = (window.new_lag | window.peak << 4 | int(window.detect) << 8
                        | (window.h_exp & 0xFF) << 16)
            if event.resp != OKAY:
                self.fail(event.cycle, "%s TRAIN_STAT response" % label, "OKAY", event.resp)
            elif (event.data ^ expected) & STAT_CORR_MASK:
                self.fail(event.cycle, "%s TRAIN_STAT" % label,
                          "%08x under mask %08x" % (expected, STAT_CORR_MASK), "%08x" % event.data)
            else:
                tally.ok()
            if solved is not None and event.cycle > solved + 3:
                self.check_solver_stat(window, event, label)
        for event in self.reads_between(base + OFS_PHI_MEAS, first, last):
            phi1 = event.data & 0xFFFF
            phi2 = event.data >> 16
            if not angle_close(phi1, window.phi1) or not angle_close(phi2, window.phi2):
                self.fail(event.cycle, "%s PHI_MEAS" % label,
                          "%04x %04x within 1" % (window.phi2, window.phi1), "%08x" % event.data)
                continue
            tally.ok()
            expected = resid_freq(phi1, phi2, window.spacing)
            for read in self.reads_between(base + OFS_RESID_FREQ, first, last):
                if read.data != expected:
                    self.fail(read.cycle, "%s RESID_FREQ from PHI_MEAS %08x" % (label, event.data),
                              "%08x" % expected, "%08x" % read.data)
                else:
                    tally.ok()
            window.phi_seen = (phi1, phi2)
        for event in self.reads_between(base + OFS_THETA_REF, first, last):
            if event.data != window.theta:
                self.fail(event.cycle, "%s THETA_REF" % label, "%08x" % window.theta,
                          "%08x" % event.data)
            else:
                tally.ok()

        # Channel vector and snapshots
        for e in range(self.params.n_elem):
            for part, value in ((0, window.h_i[e]), (1, window.h_q[e])):
                addr = 0x3000 + 0x100 * beam + 8 * e + 4 * part
                for event in self.reads_between(addr, first, last):
                    if sign_extend24(event.data) != value or event.data != value & 0xFFFFFFFF:
                        self.fail(event.cycle, "%s h[%d] %s" % (label, e, "IQ"[part]),
                                  "%08x" % (value & 0xFFFFFFFF), "%08x" % event.data)
                    else:
                        tally.ok()
        for n in range(N_SNAP):
            for e in range(self.params.n_elem):
                addr = 0x8000 + 0x2000 * beam + 0x80 * n + 4 * e
                expected = ((int(window.rows_q[n, e]) & 0xFFFF) << 16
                            | int(window.rows_i[n, e]) & 0xFFFF)
                for event in self.reads_between(addr, window.res_cycle + 3, last):
                    if event.data != expected:
                        self.fail(event.cycle, "%s snapshot %d element %d" % (label, n, e),
                                  "%08x" % expected, "%08x" % event.data)
                    else:
                        tally.ok()

        # Weights of the solver
        if solved is not None:
            self.check_weights(window, solved + 3, last, label)

    def check_solver_stat(self, window, event, label):
        sol = window.solution
        border = abs(sol["margin"]) < 2.0 ** -9
        weak = (event.data >> 9) & 1
        fallback = (event.data >> 10) & 1
        w_exp = int(signed(event.data >> 24, 8))
        if not border and weak != int(sol["weak"]):
            self.fail(event.cycle, "%s TRAIN_STAT.WEAK" % label,
                      "%d (float64 h^H u margin %.3g)" % (sol["weak"], sol["margin"]), weak)
        elif weak and not fallback:
            self.fail(event.cycle, "%s TRAIN_STAT.FALLBACK" % label, 1, fallback)
        elif not weak and not fallback and sol["unrepresentable"] is True:
            self.fail(event.cycle, "%s TRAIN_STAT.FALLBACK" % label,
                      "1 (%s)" % sol["cause"], fallback)
        elif fallback and not weak and sol["unrepresentable"] is False:
            self.fail(event.cycle, "%s TRAIN_STAT.FALLBACK" % label,
                      "0 (not weak, %s)" % sol["cause"], fallback)
        elif fallback and w_exp != 0:
            self.fail(event.cycle, "%s TRAIN_STAT.W_EXP on fallback" % label, 0, w_exp)
        else:
            self.tally.ok()
        window.stat_seen = event.data

    def check_weights(self, window, first, last, label):
        n_elem = self.params.n_elem
        beam = window.beam
        mant = np.zeros((n_elem, 2), dtype=np.int64)
        have = np.zeros((n_elem, 2), dtype=bool)
        for e in range(n_elem):
            for part in (0, 1):
                addr = 0x3400 + 0x100 * beam + 8 * e + 4 * part
                reads = self.reads_between(addr, first, last)
                if reads:
                    value = reads[-1].data
                    if value != sign_extend24(value) & 0xFFFFFFFF:
                        self.fail(reads[-1].cycle, "%s weight %d sign extension" % (label, e),
                                  "24-bit value sign-extended", "%08x" % value)
                    mant[e, part] = sign_extend24(value)
                    have[e, part] = True
        if not have.any():
            return
        if not have.all():
            self.fail(-1, "%s weights" % label, "every weight read", "%d of %d" % (
                int(have.sum()), 2 * n_elem))
            return
        stat = getattr(window, "stat_seen", None)
        if stat is None:
            self.fail(-1, "%s weights" % label, "TRAIN_STAT read with the weights", "none")
            return
        fallback = stat >> 10 & 1
        w_exp = int(signed(stat >> 24, 8))
        if fallback:
            if mant.any():
                self.fail(-1, "%s weights on fallback" % label, "0", "nonzero mantissas")
            else:
                self.tally.ok()
            window.weights = None
            return
        peak = int(np.max(np.abs(mant)))
        if not (1 << 20) <= peak <= (1 << 22):
            self.fail(-1, "%s weight mantissa range" % label, "2^20 to 2^22", peak)
        w = (mant[:, 0] + 1j * mant[:, 1]) * 2.0 ** w_exp
        ref = window.solution["w"]
        if ref is None:
            self.fail(-1, "%s weights" % label, "none (%s)" % window.solution["cause"],
                      "adaptive weights")
            window.weights = None
            return
        error = np.linalg.norm(w - ref) / np.linalg.norm(ref)
        print("check: adapt: %s weight error %.2e against float64 MVDR (bound %.2e)" % (
            label, error, 2.0 ** -10))
        if error > 2.0 ** -10:
            self.fail(-1, "%s weights" % label, "relative error <= 2^-10", "%.2e" % error)
        else:
            self.tally.ok()
        window.weights = w

    # Shadow bank written by the generator after the window

    def learned_bank(self, control, beam, first, last, label):
        """Coefficients and SHIFT of a beam read back after the first ready mark in
        first .. last, or None."""
        n_elem = self.params.n_elem
        n_tap = self.params.n_tap
        marks = [c for c, b in control.adapt.marks if b == beam and first < c <= last]
        if not marks:
            return None
        later = [c for c, b in control.adapt.marks if b == beam and c > marks[0]]
        if later:
            last = min(last, later[0])

        # A swap makes the bank active, and a later read of the beam's shadow is another bank
        swaps = [sample - A_LEAD for sample, *_ in control.bank_segments[beam][1:]
                 if sample - A_LEAD > marks[0]]
        if swaps:
            last = min(last, swaps[0])
        coef = {}
        shift = None
        for cycle, kind, *rest in control.adapt.learned:
            if not marks[0] < cycle <= last or rest[1] != beam:
                continue
            if kind == "coef":
                coef[rest[2]] = rest[3]
            elif kind == "shift":
                shift = rest[2]
        if not coef and shift is None:
            return None
        if len(coef) != 2 * n_elem * n_tap or shift is None:
            self.fail(-1, label, "every coefficient and the SHIFT register read back",
                      "%d coefficient words, shift %s" % (
                          len(coef), "read" if shift is not None else "not read"))
            return None
        c = np.zeros((n_elem, n_tap), dtype=complex)
        for (e, k, part), value in coef.items():
            if part == 0:
                c[e, k] += int(signed(value, 18))
            else:
                c[e, k] += 1j * int(signed(value, 18))
        return c, shift

    def check_generated(self, window):
        n_elem = self.params.n_elem
        beam = window.beam
        label = "window beam %d T0 %d generated bank" % (beam, window.t0)
        found = self.learned_bank(window.control, beam, window.cycle0, window.next_cycle, label)
        if found is None:
            return
        c, shift = found

        # Weights and rotation of the run
        regs = window.regs
        steer = register_steering(regs, beam, n_elem)
        stat = getattr(window, "stat_seen", None)
        fallback = stat is not None and stat >> 10 & 1
        steer_mode = regs.beams[beam]["TRAIN_CFG"] >> 25 & 1
        weights = getattr(window, "weights", None)
        if fallback or steer_mode or window.solution["w"] is None:
            w = steer / n_elem
        elif weights is not None:
            w = weights
        else:
            w = window.solution["w"]
        phi1 = getattr(window, "phi_seen", (window.phi1, 0))[0]
        w_h = np.vdot(w, window.h)
        rot = (window.theta / 2.0 ** 32 + phi1 / 2.0 ** 16
               - (np.angle(w_h) / (2 * np.pi) if abs(w_h) > 0 else 0.0))
        window.tx_gain = self.judge_bank(label, regs, beam, c, shift, w, rot)

    def judge_bank(self, label, regs, beam, c, shift, w, rot):
        """Check a generated bank against the generator's rules; returns the transmit gain."""
        n_elem = self.params.n_elem
        n_tap = self.params.n_tap
        steer = register_steering(regs, beam, n_elem)
        taps = register_taps(regs, beam, n_elem, n_tap)
        shape = np.exp(2j * np.pi * rot) * np.conj(w)[:, None] * taps / 2.0 ** 16

        # One scale and one small phase error for the bank, residual of 2 LSB
        alpha = np.vdot(shape.ravel(), c.ravel()) / np.vdot(shape.ravel(), shape.ravel())
        eps = np.angle(alpha) / (2 * np.pi)
        eps_used = min(max(eps, -ROT_TOL_TURNS), ROT_TOL_TURNS)
        turned = shape * np.exp(2j * np.pi * eps_used)
        gain = np.real(np.vdot(turned.ravel(), c.ravel())) / np.real(
            np.vdot(turned.ravel(), turned.ravel()))
        residual = c - gain * turned
        worst = max(np.max(np.abs(residual.real)), np.max(np.abs(residual.imag)))
        print("check: adapt: %s: scale %.4g, phase error %.2e turns, worst residual %.2f LSB" % (
            label, gain, eps, worst))
        if gain <= 0 or worst > COEF_RESIDUAL + 0.25:
            self.fail(-1, label, "g exp(j 2 pi (rot + eps)) conj(w) L / 2^16 within 2 LSB",
                      "worst residual %.2f LSB, phase error %.2e turns" % (worst, eps))
        else:
            self.tally.ok()
        peak = max(np.max(np.abs(c.real)), np.max(np.abs(c.imag)))
        if not (1 << 16) <= peak <= (1 << 17) - 1:
            self.fail(-1, "%s largest part" % label, "2^16 to 2^17 - 1", int(peak))
        else:
            self.tally.ok()

        # Receive shift and transmit gain
        rx_shift = shift & 0x1F
        tx_shift = shift >> 8 & 0x1F
        tx_mant = shift >> 16 & 0xFF
        centre = c.sum(axis=1)
        g_rx = abs(np.sum(centre * steer)) / 2.0 ** rx_shift
        print("check: adapt: %s: SHIFT %08x, G_rx %.4f, TX_MANT %d TX_SHIFT %d" % (
            label, shift, g_rx, tx_mant, tx_shift))
        in_range = 2.0 * (1 - SHIFT_GAIN_TOL) <= g_rx <= 4.0 * (1 + SHIFT_GAIN_TOL)
        if not in_range and 0 < rx_shift < 31:
            self.fail(-1, "%s receive shift" % label, "G_rx from 2 to 4", "%.4f" % g_rx)
        else:
            self.tally.ok()
        rho = np.sqrt(np.sum(np.abs(centre) ** 2) / n_elem)
        level = regs.globals["TX_LEVEL"] / 2.0 ** 14
        achieved = rho * tx_mant / 2.0 ** tx_shift
        saturated = (tx_mant == 255 and tx_shift == 0) or tx_shift == 31
        print("check: adapt: %s: transmit gain %.5f for TX_LEVEL %.5f (rho %.1f)" % (
            label, achieved, level, rho))
        if not saturated and (abs(achieved / level - 1) > TX_GAIN_TOL or not 128 <= tx_mant <= 255):
            self.fail(-1, "%s transmit gain" % label,
                      "rho TX_MANT / 2^TX_SHIFT = %.5f within 1 %%" % level, "%.5f" % achieved)
        else:
            self.tally.ok()
        return achieved

    # Measurements

    def read_sig(self, name):
        path = os.path.join(self.folder, name)
        rows = {}
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if words:
                    rows[int(words[0])] = np.array([float(w) for w in words[1:]])
        return rows

    def port_samples(self, port, tags):
        out = self.log.outputs
        pick = out["port"] == port
        by_tag = dict(zip(out["tuser"][pick].astype(np.int64).tolist(), out["data"][pick].tolist()))
        values = []
        for tag in tags:
            if tag not in by_tag:
                return None
            word = by_tag[tag]
            values.append(int(signed(word, 16)) + 1j * int(signed(word >> 16, 16)))
        return np.array(values)

    def measure_sinr(self, words, where):
        try:
            port, beam, first, count = (int(w) for w in words[1:5])
            sigfile = words[5]
        except (ValueError, IndexError):
            self.fail(-1, "MEASURE ADAPT_SINR", "port beam first_tag count file", " ".join(words))
            return
        n_elem = self.params.n_elem
        n_tap = self.params.n_tap
        label = "SINR beam %d port %d tags %d+%d" % (beam, port, first, count)
        windows = [w for w in self.windows if w.beam == beam and w.t0 < first and w.error is None]
        if not windows:
            self.fail(-1, label, "a checked training window before it", "none")
            return
        window = windows[-1]
        control, datapath = window.control, window.datapath
        rows = np.nonzero((control.now_trace >= np.uint64(first))
                          & (control.now_trace < np.uint64(first + count)))[0]
        sig = self.read_sig(sigfile)
        cycles = rows + control.start
        if len(rows) != count or any(int(c) - k not in sig for c in cycles for k in range(n_tap)):
            self.fail(-1, label, "signal log over the tags", "missing")
            return
        y = self.port_samples(port, control.now_trace[rows].astype(np.int64).tolist())
        if y is None:
            self.fail(-1, label, "m_beam samples of every tag", "missing")
            return

        # Desired component and the rest at the elements, per tap
        xs = np.array([[sig[int(c) - k][0:2 * n_elem:2] + 1j * sig[int(c) - k][1:2 * n_elem:2]
                        for k in range(n_tap)] for c in cycles])
        xt = np.array([[datapath.aligned_i[r - k] + 1j * datapath.aligned_q[r - k]
                        for k in range(n_tap)] for r in rows])

        # Active bank of the beam over the tags
        segments = control.bank_segments[beam]
        active = [s for s in segments if s[0] <= cycles[0]][-1]
        coef = signed(active[1][:, :, 0], 18) + 1j * signed(active[1][:, :, 1], 18)
        shift = active[2]
        z = np.einsum("tke,ek->t", xs, coef) / 2.0 ** shift
        derot = np.exp(-2j * np.pi * datapath.phase[rows, beam] / 2.0 ** 32)
        z = z * derot * SINCOS_SCALE
        gain = np.vdot(z, y) / np.vdot(z, z)
        rest = y - gain * z
        sinr_port = 10 * np.log10(
            abs(gain) ** 2 * np.mean(np.abs(z) ** 2) / np.mean(np.abs(rest) ** 2))

        # Float64 MVDR of the window on the same element streams
        w = window.solution["w"]
        if w is None:
            self.fail(-1, label, "float64 MVDR weights of the window",
                      "none (%s)" % window.solution["cause"])
            return
        taps = window.taps / 2.0 ** 16
        f_sig = np.einsum("tke,ek->te", xs, taps)
        f_all = np.einsum("tke,ek->te", xt, taps)
        y_sig = f_sig @ np.conj(w)
        y_rest = (f_all - f_sig) @ np.conj(w)
        sinr_ref = 10 * np.log10(np.mean(np.abs(y_sig) ** 2) / np.mean(np.abs(y_rest) ** 2))
        h_sig = np.einsum("tke,ek->t", xs, coef)
        h_rest = np.einsum("tke,ek->t", xt - xs, coef)
        sinr_bank = 10 * np.log10(np.mean(np.abs(h_sig) ** 2) / np.mean(np.abs(h_rest) ** 2))
        print("measure: ADAPT_SINR %s: m_beam %.2f dB, bank in float %.2f dB, float64 MVDR %.2f dB,"
              " difference %+.2f dB (limit -%.1f)" % (label, sinr_port, sinr_bank, sinr_ref,
                                                      sinr_port - sinr_ref, SINR_LIMIT_DB))
        if sinr_port < sinr_ref - SINR_LIMIT_DB:
            self.fail(-1, label, "within %.1f dB of %.2f dB" % (SINR_LIMIT_DB, sinr_ref),
                      "%.2f dB" % sinr_port)
        else:
            self.tally.ok()

    def measure_phase(self, words, where):
        try:
            port, beam, swap, span = (int(w) for w in words[1:5])
            sigfile = words[5]
            noise = float(words[6])
        except (ValueError, IndexError):
            self.fail(-1, "MEASURE ADAPT_PHASE", "port beam swap_tag span file noise_power",
                      " ".join(words))
            return
        label = "phase beam %d port %d across the swap at tag %d" % (beam, port, swap)
        n_elem = self.params.n_elem
        n_tap = self.params.n_tap
        delay = (n_tap - 1) // 2
        sig = self.read_sig(sigfile)
        control, datapath = None, None
        for c, d in self.prediction.epochs:
            if np.any(c.now_trace == np.uint64(swap)):
                control, datapath = c, d
        if control is None:
            self.fail(-1, label, "the swap tag in the log", "none")
            return
        row = int(np.nonzero(control.now_trace == np.uint64(swap))[0][0])
        segments = control.bank_segments[beam]
        after = [i for i, (first, _, _) in enumerate(segments) if first == control.start + row]
        if not after or after[0] == 0:
            self.fail(-1, label, "a bank swap applied on that tag", "none")
            return
        windows = [w for w in self.windows if w.beam == beam and w.t0 < swap and w.error is None]
        if not windows:
            self.fail(-1, label, "a checked training window before the swap", "none")
            return
        window = windows[-1]
        banks = [segments[after[0] - 1][1], segments[after[0]][1]]
        banks = [signed(b[:, :, 0], 18) + 1j * signed(b[:, :, 1], 18) for b in banks]

        # Desired component at the port and through each bank, before and after the swap
        port_gains = []
        port_sigma = []
        bank_gains = []
        for side, (first, last) in enumerate(((swap - span, swap - 8),
                                              (swap + 8 + n_tap, swap + span))):
            rows = np.nonzero((control.now_trace >= np.uint64(first))
                              & (control.now_trace < np.uint64(last)))[0]
            cycles = rows + control.start
            if not len(rows) or any(int(c) - k not in sig for c in cycles for k in range(n_tap)):
                self.fail(-1, label, "signal log around the swap", "missing")
                return
            y = self.port_samples(port, control.now_trace[rows].astype(np.int64).tolist())
            if y is None:
                self.fail(-1, label, "m_beam samples around the swap", "missing")
                return
            ref = np.array([sig[int(c) - delay][-2] + 1j * sig[int(c) - delay][-1] for c in cycles])
            gain = np.vdot(ref, y) / np.vdot(ref, ref)
            rest = y - gain * ref
            port_gains.append(gain)
            port_sigma.append(np.sqrt(np.mean(np.abs(rest) ** 2) / (2 * np.vdot(ref, ref).real))
                              / abs(gain))
            xs = np.array([[sig[int(c) - k][0:2 * n_elem:2] + 1j * sig[int(c) - k][1:2 * n_elem:2]
                            for k in range(n_tap)] for c in cycles])
            derot = np.exp(-2j * np.pi * datapath.phase[rows, beam] / 2.0 ** 32)
            z = np.einsum("tke,ek->t", xs, banks[side]) * derot
            bank_gains.append(np.vdot(ref, z) / np.vdot(ref, ref))
        step_port = np.angle(port_gains[1] / port_gains[0]) / (2 * np.pi)
        step_bank = np.angle(bank_gains[1] / bank_gains[0]) / (2 * np.pi)

        # Bound of the specification from the training SNR and the rounding of the rotation
        h = window.h
        taps = window.taps / 2.0 ** 16
        si, sq = slot_sequence(window.regs.slots[window.slot], window.length)
        energy = float(np.sum(si.astype(float) ** 2 + sq.astype(float) ** 2))
        spread = np.sum(taps ** 2, axis=1)
        steer = register_steering(window.regs, beam, n_elem)
        sigmas = []
        gains = []
        for c in banks:
            u = np.array([np.vdot(taps[e], c[e]) / np.vdot(taps[e], taps[e]) for e in range(n_elem)])
            gains.append(abs(np.sum(u * steer)) / np.linalg.norm(u) / np.linalg.norm(steer))
            response = abs(np.sum(u * h))
            if response == 0:
                self.fail(-1, label, "a bank with a response to h", "none")
                return
            sigmas.append(np.sqrt(noise * energy * np.sum(np.abs(u) ** 2 * spread) / 2) / response)
        rounding = 3 * n_tap * np.sum(np.abs(h)) / abs(np.sum(banks[1].sum(axis=1) * h))
        bound = (PHASE_SIGMAS * (sigmas[0] + sigmas[1]) + rounding) / (2 * np.pi) + PHASE_QUANT_TURNS
        allowance = bound + PHASE_SIGMAS * np.hypot(port_sigma[0], port_sigma[1]) / (2 * np.pi)
        print("measure: ADAPT_PHASE %s: step %.2e turns through the banks (bound %.2e, sigma old %.2e"
              " new %.2e, white-noise gain old %.3f new %.3f), %.2e at the port (bound with its own"
              " error %.2e), gain %.3g to %.3g" % (
                  label, step_bank, bound, sigmas[0] / (2 * np.pi), sigmas[1] / (2 * np.pi),
                  gains[0], gains[1], step_port, allowance, abs(port_gains[0]), abs(port_gains[1])))
        if abs(step_bank) > bound:
            self.fail(-1, label, "phase step through the banks within %.2e turns" % bound,
                      "%.2e turns" % step_bank)
        else:
            self.tally.ok()
        if abs(step_port) > allowance:
            self.fail(-1, label + " at the port", "phase step within %.2e turns" % allowance,
                      "%.2e turns" % step_port)
        else:
            self.tally.ok()

    def measure_resteer(self, words, where):
        """A re-steer before any training: weights a / N_ELEM and no rotation."""
        try:
            beam, cycle = int(words[1]), int(words[2])
        except (ValueError, IndexError):
            self.fail(-1, "MEASURE ADAPT_RESTEER", "beam cycle", " ".join(words))
            return
        label = "re-steer of beam %d at cycle %d" % (beam, cycle)
        control, _ = self.epoch_of(cycle)
        if control is None:
            self.fail(-1, label, "a cycle inside the log", cycle)
            return
        regs = replay(control, cycle)
        found = self.learned_bank(control, beam, cycle, control.stop, label)
        if found is None:
            self.fail(-1, label, "a ready mark and the bank read back", "none")
            return
        c, shift = found
        w = register_steering(regs, beam, self.params.n_elem) / self.params.n_elem
        self.judge_bank(label, regs, beam, c, shift, w, 0.0)

    def measure_latency(self, words, where):
        try:
            cycles, limit = int(words[1]), int(words[2])
        except (ValueError, IndexError):
            self.fail(-1, "MEASURE ADAPT_LATENCY", "cycles limit", " ".join(words))
            return
        print("measure: ADAPT_LATENCY last training sample to the last shadow ready: %d cycles"
              " (limit %d)" % (cycles, limit))
        if cycles < 0 or cycles > limit:
            self.fail(-1, "MEASURE ADAPT_LATENCY", "<= %d" % limit, cycles)
        else:
            self.tally.ok()

    def run(self, folder):
        self.folder = folder
        for words, where in self.log.measures:
            if words[0] == "ADAPT_WINDOW":
                self.declare(words, where)
        self.windows.sort(key=lambda w: w.t0)
        for index, window in enumerate(self.windows):
            later = [w.t0 for w in self.windows[index + 1:] if w.beam == window.beam]
            next_cycle = self.log.end
            self.predict_window(window, next_cycle)
            if window.error is None and later:
                rows = np.nonzero(window.control.now_trace == np.uint64(later[0]))[0]
                if len(rows):
                    window.next_cycle = window.control.start + int(rows[0])
            if window.error is not None:
                self.fail(-1, "adaptive window beam %d T0 %d" % (window.beam, window.t0),
                          "a window the model can follow", window.error)
                continue
            print("check: adapt: window beam %d T0 %d: peak %d detect %d lag %d, h_exp %d, "
                  "snap_energy %d, e_ref %d, float64 h^H u margin %.3g" % (
                      window.beam, window.t0, window.peak, window.detect, window.lag,
                      window.h_exp, window.snap_energy, window.e_ref, window.solution["margin"]))
            self.check_window(window)
            self.check_generated(window)
        for words, where in self.log.measures:
            if words[0] == "ADAPT_SINR":
                self.measure_sinr(words, where)
            elif words[0] == "ADAPT_PHASE":
                self.measure_phase(words, where)
            elif words[0] == "ADAPT_LATENCY":
                self.measure_latency(words, where)
            elif words[0] == "ADAPT_RESTEER":
                self.measure_resteer(words, where)


MEASURES = ("ADAPT_WINDOW", "ADAPT_SINR", "ADAPT_PHASE", "ADAPT_LATENCY", "ADAPT_RESTEER")
SINR_LIMIT_DB = 0.5
# Phase step across a swap: standard deviations allowed and the rounding of the rotation in turns
PHASE_SIGMAS = 4.0
PHASE_QUANT_TURNS = 2.5 * 2.0 ** -16 + 2.0 ** -25
# Beam output per combiner output: sin/cos amplitude 131071 over the rotator's 2^19
SINCOS_SCALE = 131071.0 / 2.0 ** 19


def check_log(log, prediction, tally, folder):
    """Adaptive-loop checks of a log, run after the register and output comparisons."""
    if not any(words[0] in MEASURES for words, _ in log.measures):
        return
    print("check: checking the adaptive loop")
    AdaptChecker(log, prediction, tally).run(folder)
