"""Stimulus, stream framing and float64 references for Ladoga-MIMO top-level tests"""

import math
import zlib
from dataclasses import dataclass, field

import numpy as np

MAX_ANT = 64
MAX_LAYERS = 16
AXIS_BITS = [1, 2, 3, 4]
KAPPA = [math.sqrt(2 * (4**m - 1) / 3) for m in AXIS_BITS]
ALPHA = [(2**m - 1) / k for m, k in zip(AXIS_BITS, KAPPA)]
MODE_MMSE, MODE_BOX, MODE_DOWNLINK = 0, 1, 2
MOD_NAMES = {"qpsk": 0, "16qam": 1, "64qam": 2, "256qam": 3}


def seed_of(name):
    """Integer seed of a named seed"""
    return zlib.crc32(name.encode())


def rng_of(name):
    return np.random.default_rng(seed_of(name))


# Number formats


def fixed(value, exponent):
    """Q4.11 mantissa of value * 2^-exponent, rounded and saturated"""
    mantissa = np.round(np.asarray(value, dtype=float) * 2.0 ** (11 - exponent))
    return np.clip(mantissa, -32768, 32767).astype(np.int64)


def fixed_complex(value, exponent):
    return fixed(np.real(value), exponent) + 1j * fixed(np.imag(value), exponent)


def block_exponent(values, headroom=32767):
    """Smallest exponent at which every component fits the 16-bit mantissa"""
    largest = max(np.max(np.abs(np.real(values))), np.max(np.abs(np.imag(values))), 1e-30)
    return int(math.ceil(math.log2(largest * 2**11 / headroom)))


def mant_exp(value):
    """16-bit mantissa in [2^15, 2^16) and exponent of a positive value"""
    if value <= 0:
        return 0, 0
    exponent = math.floor(math.log2(value)) - 15
    mantissa = int(round(value / 2.0**exponent))
    if mantissa >= 65536:
        mantissa //= 2
        exponent += 1
    return mantissa, exponent


# Constellations


def qam_levels(modulation):
    m = AXIS_BITS[modulation]
    return np.array([2 * i - (2**m - 1) for i in range(2**m)], dtype=float)


def gray(index):
    return index ^ (index >> 1)


def random_symbols(rng, modulation, count):
    """Unit-power symbols and their level indices per axis"""
    m = AXIS_BITS[modulation]
    index_i = rng.integers(0, 2**m, count)
    index_q = rng.integers(0, 2**m, count)
    levels = qam_levels(modulation)
    symbols = (levels[index_i] + 1j * levels[index_q]) / KAPPA[modulation]
    return symbols, index_i, index_q


def symbol_bits(modulation, index_i, index_q, bit_order=None):
    """Bits of each symbol in output-bit order (canonical table unless given)"""
    m = AXIS_BITS[modulation]
    labels = [gray(np.asarray(index_i)), gray(np.asarray(index_q))]
    bits = []
    for o in range(2 * m):
        if bit_order is None:
            axis, source, invert = o % 2, m - 1 - (o >> 1), 0
        else:
            axis, source, invert = bit_order[modulation][o]
        value = (labels[axis] >> source) & 1 if source < m else np.zeros_like(labels[axis])
        bits.append(value ^ invert)
    return np.stack(bits, axis=-1)


# Bit-order table


def canonical_bit_order():
    table = []
    for modulation in range(4):
        m = AXIS_BITS[modulation]
        table.append([(o % 2, m - 1 - (o >> 1), 0) if o < 2 * m else (0, 0, 0) for o in range(8)])
    return table


def bit_order_words(table):
    """Eight BIT_ORDER register words of a table"""
    words = [0] * 8
    for modulation in range(4):
        for o in range(8):
            axis, source, invert = table[modulation][o]
            entry = (invert << 4) | (axis << 3) | source
            words[2 * modulation + (o >> 2)] |= entry << (8 * (o % 4))
    return words


# Jobs


@dataclass
class Job:
    """One job: descriptor fields and its data in fixed point"""

    mode: int = MODE_MMSE
    layers: int = 4
    iterations: int = 3
    antennas: int = 64
    bundle_size: int = 2
    symbols: int = 2
    first_bundle: int = 0
    bundle_count: int = 2
    modulation: list = field(default_factory=lambda: [1] * MAX_LAYERS)
    llr_scale: list = field(default_factory=lambda: [16] * MAX_LAYERS)
    out_symbols: int = 0
    noise: float = 0.05  # N0 (uplink) or beta (downlink)
    amp_target: int = 4 * 256
    e_ref: int = 0
    reg: tuple = None  # (mant, exp) overriding noise
    inv_reg: tuple = None
    raw_mode: int = None  # descriptor field overrides for malformed descriptors
    raw_antennas: int = None
    raw_layers: int = None
    raw_iterations: int = None
    raw_bundle_size: int = None
    raw_symbols: int = None
    # filled by the generators
    index: int = 0
    chan_exp: list = field(default_factory=list)  # e_h per bundle
    chan: list = field(default_factory=list)  # per bundle, U x 64 complex mantissas
    rx_exp: list = field(default_factory=list)  # per symbol, per subcarrier e_y
    rx: list = field(default_factory=list)  # per symbol, subcarriers x 64 complex mantissas
    sym: list = field(default_factory=list)  # per symbol, subcarriers x 16 complex mantissas
    sent: dict = field(default_factory=dict)  # transmitted level indices for BER

    @property
    def subcarriers(self):
        return self.bundle_size * self.bundle_count

    @property
    def re_count(self):
        return self.symbols * self.subcarriers

    @property
    def tag(self):
        return self.index & 0xFF

    @property
    def uplink(self):
        return self.mode != MODE_DOWNLINK

    def descriptor(self):
        """64 descriptor bytes"""
        data = bytearray(64)
        mode = self.mode if self.raw_mode is None else self.raw_mode
        data[0] = (mode & 3) | (self.out_symbols << 2)
        data[1] = self.layers if self.raw_layers is None else self.raw_layers
        data[2] = self.iterations if self.raw_iterations is None else self.raw_iterations
        data[3] = self.antennas if self.raw_antennas is None else self.raw_antennas
        data[4] = self.bundle_size if self.raw_bundle_size is None else self.raw_bundle_size
        data[5] = self.symbols if self.raw_symbols is None else self.raw_symbols
        data[6:8] = self.first_bundle.to_bytes(2, "little")
        data[8:10] = self.bundle_count.to_bytes(2, "little")
        data[10] = self.e_ref & 0xFF
        reg_mant, reg_exp = self.reg if self.reg is not None else mant_exp(self.noise)
        data[12:14] = reg_mant.to_bytes(2, "little")
        data[14] = reg_exp & 0xFF
        if self.inv_reg is not None:
            inv_mant, inv_exp = self.inv_reg
        elif self.noise > 0 and self.uplink:
            inv_mant, inv_exp = mant_exp(1.0 / self.noise)
        else:
            inv_mant, inv_exp = 0, 0
        data[16:18] = inv_mant.to_bytes(2, "little")
        data[18] = inv_exp & 0xFF
        count = max(self.re_count, 1)
        data[20:24] = min(round(2**32 / count), 2**32 - 1).to_bytes(4, "little")
        modulation = 0
        for u in range(MAX_LAYERS):
            modulation |= (self.modulation[u] & 3) << (2 * u)
        data[24:28] = modulation.to_bytes(4, "little")
        data[28:30] = self.amp_target.to_bytes(2, "little")
        for u in range(MAX_LAYERS):
            data[32 + u] = self.llr_scale[u]
        return bytes(data)


# Channel and data generators


def rayleigh(rng, antennas, layers):
    return (rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers))) / math.sqrt(2)


def channel_exponent(values):
    """Bundle exponent leaving the largest mantissa component in [2^14, 2^15)"""
    largest = max(np.max(np.abs(np.real(values))), np.max(np.abs(np.imag(values))), 1e-30)
    return int(math.floor(math.log2(largest))) - 3


def garbage_column(rng):
    """Random mantissas for inactive antennas, which the block must ignore"""
    return rng.integers(-32768, 32768, MAX_ANT) + 1j * rng.integers(-32768, 32768, MAX_ANT)


def set_channel(job, rng, bundle, h, exponent=None, mantissas=None):
    """Store bundle channel h (active antennas x layers) as mantissas"""
    if mantissas is None:
        if exponent is None:
            exponent = channel_exponent(h)
        mantissas = fixed_complex(h, exponent)
    columns = []
    for u in range(job.layers):
        column = garbage_column(rng)
        column[: job.antennas] = mantissas[:, u]
        columns.append(column)
    while len(job.chan) <= bundle:
        job.chan.append(None)
        job.chan_exp.append(0)
    job.chan[bundle] = columns
    job.chan_exp[bundle] = exponent


def channel_value(job, bundle):
    """Active channel of a bundle in received-vector units"""
    columns = np.array(job.chan[bundle]).T[: job.antennas]
    return columns * 2.0 ** (job.chan_exp[bundle] - 11)


def fill_rayleigh(job, rng, layer_gain=None, exponent_offset=0):
    for bundle in range(job.bundle_count):
        h = rayleigh(rng, job.antennas, job.layers)
        if layer_gain is not None:
            h = h * np.asarray(layer_gain)[: job.layers]
        set_channel(job, rng, bundle, h, channel_exponent(h) + exponent_offset)


def fill_uplink_data(job, rng, fixed_exponent=None, exponent_pattern=None, e_ref=None):
    """Received vectors y = Hs + w with per-symbol block exponents"""
    job.rx, job.rx_exp = [], []
    sent_i = np.zeros((job.symbols, job.subcarriers, job.layers), dtype=int)
    sent_q = np.zeros_like(sent_i)
    channels = [channel_value(job, bundle) for bundle in range(job.bundle_count)]
    values = []
    for symbol in range(job.symbols):
        s = np.zeros((job.subcarriers, job.layers), dtype=complex)
        for u in range(job.layers):
            s[:, u], sent_i[symbol, :, u], sent_q[symbol, :, u] = random_symbols(rng, job.modulation[u], job.subcarriers)
        noise = math.sqrt(job.noise / 2) * (rng.standard_normal((job.subcarriers, job.antennas))
                                            + 1j * rng.standard_normal((job.subcarriers, job.antennas)))
        rows = np.array([channels[c // job.bundle_size] @ s[c] for c in range(job.subcarriers)]) + noise
        values.append(rows)
    for symbol in range(job.symbols):
        if exponent_pattern is not None:
            exponent = exponent_pattern[symbol % len(exponent_pattern)]
        elif fixed_exponent is not None:
            exponent = fixed_exponent
        else:
            exponent = block_exponent(values[symbol])
        vectors = []
        mantissas = fixed_complex(values[symbol], exponent)
        for subcarrier in range(job.subcarriers):
            vector = garbage_column(rng)
            vector[: job.antennas] = mantissas[subcarrier]
            vectors.append(vector)
        job.rx.append(vectors)
        job.rx_exp.append([exponent] * job.subcarriers)
    if e_ref is None:
        e_ref = max(max(row) for row in job.rx_exp)
    job.e_ref = e_ref
    job.sent = {"i": sent_i, "q": sent_q}


def fill_downlink_data(job, rng):
    """Layer symbols, unit power, with garbage in the unused words"""
    job.sym = []
    for symbol in range(job.symbols):
        rows = []
        for subcarrier in range(job.subcarriers):
            words = rng.integers(-32768, 32768, MAX_LAYERS) + 1j * rng.integers(-32768, 32768, MAX_LAYERS)
            for u in range(job.layers):
                value, _, _ = random_symbols(rng, job.modulation[u], 1)
                words[u] = fixed_complex(value[0], 0)
            rows.append(words)
        job.sym.append(rows)


# Stream beats


def pack_words(values):
    """Complex mantissas into one integer, word w at bits [32w+31:32w], I low"""
    result = 0
    for w, value in enumerate(values):
        i = int(np.real(value)) & 0xFFFF
        q = int(np.imag(value)) & 0xFFFF
        result |= (i | (q << 16)) << (32 * w)
    return result


@dataclass
class Beat:
    stream: str
    job: int  # descriptor index the beat belongs to, -1 for a stray beat
    sof: int
    tag: int
    exp: int
    last: int
    data: int

    def line(self):
        digits = 256 if self.stream in ("rx", "chan") else 128
        return f"{self.stream} {self.job} {self.sof} {self.tag} {self.exp} {self.last} {self.data:0{digits}x}"


def junk_exponent(rng):
    return int(rng.integers(-128, 128))


def chan_beats(job, rng):
    beats = []
    for bundle in range(job.bundle_count):
        for u in range(job.layers):
            column = job.chan[bundle][u]
            for half in range(2):
                first = bundle == 0 and u == 0 and half == 0
                bundle_first = u == 0 and half == 0
                last = u == job.layers - 1 and half == 1
                exponent = job.chan_exp[bundle] if bundle_first else junk_exponent(rng)
                beats.append(Beat("chan", job.index, int(first), job.tag, exponent, int(last),
                                  pack_words(column[32 * half : 32 * half + 32])))
    return beats


def rx_beats(job, rng):
    beats = []
    for symbol in range(job.symbols):
        for subcarrier in range(job.subcarriers):
            vector = job.rx[symbol][subcarrier]
            for half in range(2):
                first = symbol == 0 and subcarrier == 0 and half == 0
                last = subcarrier == job.subcarriers - 1 and half == 1
                exponent = job.rx_exp[symbol][subcarrier] if half == 0 else junk_exponent(rng)
                beats.append(Beat("rx", job.index, int(first), job.tag, exponent, int(last),
                                  pack_words(vector[32 * half : 32 * half + 32])))
    return beats


def sym_beats(job, rng):
    beats = []
    for symbol in range(job.symbols):
        for subcarrier in range(job.subcarriers):
            first = symbol == 0 and subcarrier == 0
            last = subcarrier == job.subcarriers - 1
            beats.append(Beat("sym", job.index, int(first), job.tag, junk_exponent(rng), int(last),
                              pack_words(job.sym[symbol][subcarrier])))
    return beats


# Cases


@dataclass
class Epoch:
    kind: str = "start"  # start, reset, abort, or abort_reset (reset in the middle of the abort)
    trigger: int = 0  # output beats seen before the reset or abort
    at: tuple = None  # (event, a, b, c, delay) replacing trigger, see the testbench's case reader
    reset_after: int = None  # abort_reset: cycles from the ABORT write to the reset
    llr_hold: int = None  # cycles from the start of a later epoch for which the LLR sink is held
    jobs: list = field(default_factory=list)
    beats: dict = field(default_factory=lambda: {"rx": [], "chan": [], "sym": []})
    # Beats at the end of the previous epoch's streams that still wait at the ports after the abort
    carry: dict = field(default_factory=dict)
    # Input timeouts expected before beat positions of a stream, and idle gaps before beats as
    # (stream, position, cycles, reference): reference -1 counts from the beat before, n from the
    # end of the epoch's n-th descriptor read. A negative position counts back into the beats that
    # an aborted epoch left at the port.
    timeouts: dict = field(default_factory=dict)
    pauses: list = field(default_factory=list)
    # INPUT_TIMEOUT writes placed as the gaps are, as (stream, position, cycles, reference, value)
    timeout_writes: list = field(default_factory=list)
    # Beats of an aborted, rejected or timed-out job that reach the port while their tag is
    # cancelled, as (stream, position, count)
    ended: list = field(default_factory=list)

    def add(self, job, rng, send=True):
        self.jobs.append(job)
        if send:
            self.add_beats(job, rng)

    def add_beats(self, job, rng):
        self.beats["chan"] += chan_beats(job, rng)
        if job.uplink:
            self.beats["rx"] += rx_beats(job, rng)
        else:
            self.beats["sym"] += sym_beats(job, rng)


@dataclass
class Case:
    name: str
    group: str = "ci"  # ci, known or perf
    knobs: dict = field(default_factory=dict)
    bit_order: list = None
    epochs: list = field(default_factory=list)

    def write(self, path):
        with open(path, "w") as out:
            out.write(f"# {self.name}\n")
            for key, value in self.knobs.items():
                out.write(f"knob {key} {int(value)}\n")
            if self.bit_order is not None:
                out.write("bitorder " + " ".join(f"{w:08x}" for w in bit_order_words(self.bit_order)) + "\n")
            for epoch in self.epochs:
                out.write(f"epoch {epoch.kind} {epoch.trigger}\n")
                if epoch.at is not None:
                    event, a, b, c, delay = epoch.at
                    out.write(f"at {event} {a} {b} {c} {delay}\n")
                if epoch.reset_after is not None:
                    out.write(f"reset_after {epoch.reset_after}\n")
                if epoch.llr_hold is not None:
                    out.write(f"llr_hold {epoch.llr_hold}\n")
                for stream, count in epoch.carry.items():
                    out.write(f"carry {stream} {count}\n")
                for stream, positions in epoch.timeouts.items():
                    for position in positions:
                        out.write(f"timeout {stream} {position}\n")
                for stream, position, cycles, reference in sorted(epoch.pauses):
                    out.write(f"pause {stream} {position} {cycles} {reference}\n")
                for stream, position, cycles, reference, value in epoch.timeout_writes:
                    out.write(f"timeout_write {stream} {position} {cycles} {reference} {value}\n")
                for stream, position, count in epoch.ended:
                    out.write(f"ended {stream} {position} {count}\n")
                for job in epoch.jobs:
                    out.write(f"desc {job.index} {int.from_bytes(job.descriptor(), 'little'):0128x}\n")
                for stream in ("chan", "rx", "sym"):
                    for beat in epoch.beats[stream]:
                        out.write(beat.line() + "\n")
            out.write("end\n")


# AXI4 memory behaviour

AW_FREE, AW_AFTER_WVALID, AW_AFTER_WLAST, AW_RANDOM = 0, 1, 2, 3
DESC_READ_BEATS = 8


def axi_subordinate_knobs(rng):
    """Random behaviour of the testbench's AXI4 memory, as case knobs"""
    def gap():
        return int(rng.choice([0, 10, 30, 50, 80], p=[0.2, 0.3, 0.25, 0.15, 0.1]))

    return dict(
        axi_aw_rule=int(rng.integers(AW_FREE, AW_RANDOM + 1)),
        axi_w_ahead=int(rng.integers(0, 2)),
        axi_ar_gap=gap(),
        axi_r_gap=gap(),
        axi_aw_gap=gap(),
        axi_w_gap=gap(),
        axi_b_gap=gap(),
        axi_gap_length=int(rng.choice([1, 1, 2, 8, 32])),
        axi_decerr=int(rng.integers(0, 2)),
        # -1 puts the error on every beat of the read
        axi_read_error_beat=int(rng.integers(-1, DESC_READ_BEATS)),
    )


# Reciprocal arithmetic, for constructing corner inputs


def recip_table(address):
    divisor = 4097 + 2 * address
    return (2**31 + divisor) // (2 * divisor)


def recip(x):
    top = x.bit_length() - 1
    normalized = x << (35 - top)
    return recip_table((normalized >> 24) & 0x7FF), top


def mmse_gain(tree, regularizer):
    r_x, l_x = recip(tree + regularizer)
    t_n = tree >> (l_x - 17) if l_x >= 17 else tree << (17 - l_x)
    return min((t_n * r_x + 2**19) >> 20, 32767)


def squares_decomposition(total, limit=1023, count=64):
    """Integers m_a <= limit with sum of squares exactly total, or None"""
    parts = []
    rest = total
    while rest > 0 and len(parts) < count:
        m = min(limit, math.isqrt(rest))
        parts.append(m)
        rest -= m * m
    return parts if rest == 0 else None


# Float64 references


def cd_float(h, y, noise, iterations, mode, alpha=None):
    """Optimized coordinate descent in float64, the same passes as the block"""
    antennas, layers = h.shape
    norms = np.sum(np.abs(h) ** 2, axis=0)
    regularizer = noise if mode == MODE_MMSE else 0.0
    with np.errstate(divide="ignore", invalid="ignore"):
        d = np.where(norms > 0, 1.0 / (norms + regularizer), 0.0)
    p = d * norms
    z = np.zeros(layers, dtype=complex)
    r = y.astype(complex).copy()
    for _ in range(iterations):
        for u in range(layers):
            if norms[u] == 0:
                continue
            value = d[u] * (np.conj(h[:, u]) @ r) + p[u] * z[u]
            if mode == MODE_BOX:
                value = np.clip(value.real, -alpha[u], alpha[u]) + 1j * np.clip(value.imag, -alpha[u], alpha[u])
            r -= h[:, u] * (value - z[u])
            z[u] = value
    return z, p


def cd_float_batch(h, y, noise, iterations, mode, alpha=None):
    """cd_float for many received vectors of one channel, y is REs x antennas"""
    antennas, layers = h.shape
    norms = np.sum(np.abs(h) ** 2, axis=0)
    regularizer = noise if mode == MODE_MMSE else 0.0
    with np.errstate(divide="ignore", invalid="ignore"):
        d = np.where(norms > 0, 1.0 / (norms + regularizer), 0.0)
    p = d * norms
    z = np.zeros((y.shape[0], layers), dtype=complex)
    r = y.astype(complex).copy()
    for _ in range(iterations):
        for u in range(layers):
            if norms[u] == 0:
                continue
            value = d[u] * (r @ np.conj(h[:, u])) + p[u] * z[:, u]
            if mode == MODE_BOX:
                value = np.clip(value.real, -alpha[u], alpha[u]) + 1j * np.clip(value.imag, -alpha[u], alpha[u])
            r -= np.outer(value - z[:, u], h[:, u])
            z[:, u] = value
    return z, p


def mmse_exact(h, y, noise):
    import scipy.linalg

    gram = h.conj().T @ h + noise * np.eye(h.shape[1])
    return scipy.linalg.solve(gram, h.conj().T @ y, assume_a="pos")


def zf_exact(h, s, beta):
    """Regularized zero-forcing precoder t = H (G + beta I)^-1 s"""
    import scipy.linalg

    gram = h.conj().T @ h + beta * np.eye(h.shape[1])
    return h @ scipy.linalg.solve(gram, s, assume_a="pos")


def box_exact(h, y, alpha):
    import scipy.optimize

    antennas, layers = h.shape
    stacked = np.block([[h.real, -h.imag], [h.imag, h.real]])
    target = np.concatenate([y.real, y.imag])
    bounds = (np.concatenate([-alpha, -alpha]), np.concatenate([alpha, alpha]))
    result = scipy.optimize.lsq_linear(stacked, target, bounds=bounds)
    return result.x[:layers] + 1j * result.x[layers:]


def rzf_cd_float(h, s, beta, iterations):
    """Downlink coordinate descent on (G + beta I) v = s, t = Hv"""
    antennas, layers = h.shape
    norms = np.sum(np.abs(h) ** 2, axis=0)
    d = np.where(norms > 0, 1.0 / (norms + beta), 0.0)
    p = d * norms
    v = np.zeros(layers, dtype=complex)
    t = np.zeros(antennas, dtype=complex)
    for _ in range(iterations):
        for u in range(layers):
            if norms[u] == 0:
                continue
            value = d[u] * (s[u] - np.conj(h[:, u]) @ t) + p[u] * v[u]
            t += h[:, u] * (value - v[u])
            v[u] = value
    return t, v
