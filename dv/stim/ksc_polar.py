# ----------------------------------------------------------------------------
# ksc_polar.py : DCI and UCI polar codes, channel and frame files
# ----------------------------------------------------------------------------

from dataclasses import dataclass
from functools import lru_cache

import numpy as np
from py3gpp import nrCRCEncode, nrPolarDecode
from py3gpp.helper import frozen_pos_table, generate_5g_ranking, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

# ----------------------------------------------------------------------------
# Code parameters
# ----------------------------------------------------------------------------

N_LOG_MAX = 9
N_LOG_MIN = 5
R_MIN_INV = 8
CRC_LENGTH = 24
CRC_UNMASKED = 8
RNTI_WIDTH = 16
CCE_BITS = 108
AGGREGATION_LEVELS = (1, 2, 4, 8, 16)
A_MIN = 12
A_MAX = 140

LLR_SCALE = 8
LLR_MIN = -32
LLR_MAX = 31
SHORTENED_LLR = 1.0e6
INTERNAL_LLR_MAX = 127

# Accuracy studies set this to force one de-repetition shift on every repetition code
FORCED_SHIFT = None

UCI_N_LOG_MAX = 10
UCI_A_MIN = 12
UCI_A_MAX = 1706
UCI_PC_A_MAX = 19
UCI_PC_BITS = 3
UCI_PC_WM_LIMIT = 192
UCI_ER_MAX = 8192
UCI_CRC = {6: "6", 11: "11"}
PC_REGISTER = 5

KINDS = ("dci", "noise", "zero", "sat", "uci", "uci_noise")
PAYLOAD_KINDS = ("dci", "uci")


# ----------------------------------------------------------------------------
# Tables from py3gpp
# ----------------------------------------------------------------------------

def reliability(n):
    """Positions below n, least reliable first (TS 38.212 Table 5.3.1.2-1)."""
    table = np.asarray(frozen_pos_table, dtype=int)
    return table[table < n]


def interleaver_pattern(k):
    """Input interleaver for K bits (TS 38.212 section 5.3.1.1)."""
    return np.asarray(polar_precode_interleave(k), dtype=int)


def subblock_table():
    """The 32-entry P(i) of TS 38.212 Table 5.4.1.1-1, read from nrRateMatchPolar."""
    return np.asarray(subblock_interleaving(np.arange(32)), dtype=int)


def subblock_pattern(n):
    """J(n) of the sub-block interleaver, y_n = d_J(n) (TS 38.212 section 5.4.1.1)."""
    index = np.arange(n)
    block = n // 32
    return subblock_table()[index // block] * block + index % block


def crc24c_poly():
    """CRC24C generator without x^24, bit i = coefficient of x^i."""
    probe = nrCRCEncode(np.array([1]), "24C").ravel()[1:]
    value = 0
    for bit in probe:
        value = (value << 1) | int(bit)
    return value


# ----------------------------------------------------------------------------
# DCI CRC attachment and RNTI mask
# ----------------------------------------------------------------------------

def dci_crc_attach(payload, rnti):
    """Return c = payload + 24 CRC bits with the RNTI on the last 16 (TS 38.212 section 7.3.2).

    nrCRCEncode XORs its mask onto the remainder before appending it MSB first, so
    mask bit 15 lands on CRC bit 8, which is x_rnti,0 in section 7.3.2.
    """
    payload = np.asarray(payload, dtype=int)
    prefixed = np.concatenate([np.ones(CRC_LENGTH, dtype=int), payload])
    coded = nrCRCEncode(prefixed, "24C", rnti).ravel().astype(int)
    return coded[CRC_LENGTH:]


def crc_matrix(a):
    """GF(2) map from payload to CRC bits, and the CRC of the 24 leading ones.

    crc = (H @ payload + seed) mod 2 before the RNTI mask. Used for fast batch checks.
    """
    poly = crc24c_poly()
    length = a + CRC_LENGTH
    remainders = np.zeros((length + CRC_LENGTH, CRC_LENGTH), dtype=np.uint8)
    state = 1
    for k in range(length + CRC_LENGTH):
        for i in range(CRC_LENGTH):
            remainders[k, i] = (state >> (CRC_LENGTH - 1 - i)) & 1
        carry = (state >> (CRC_LENGTH - 1)) & 1
        state = ((state << 1) & ((1 << CRC_LENGTH) - 1)) ^ (poly if carry else 0)
    # Message bit j of an L-bit message carries x^(L-1-j+24)
    message = a + CRC_LENGTH
    powers = np.array([message - 1 - j + CRC_LENGTH for j in range(message)])
    columns = remainders[powers]
    seed = np.bitwise_xor.reduce(columns[:CRC_LENGTH], axis=0)
    return columns[CRC_LENGTH:].T.copy(), seed


def rnti_bits(rnti):
    return np.array([(rnti >> (RNTI_WIDTH - 1 - i)) & 1 for i in range(RNTI_WIDTH)], dtype=np.uint8)


# ----------------------------------------------------------------------------
# Code construction (TS 38.212 sections 5.3.1 and 5.4.1)
# ----------------------------------------------------------------------------

def ceil_log2(value):
    return (value - 1).bit_length()


def select_n(k, e, n_log_max=N_LOG_MAX):
    """Mother code length N for K and E (section 5.3.1)."""
    n1 = ceil_log2(e)
    if 8 * e <= 9 * (1 << (n1 - 1)) and 16 * k < 9 * e:
        n1 -= 1
    n2 = ceil_log2(R_MIN_INV * k)
    return 1 << max(min(n1, n2, n_log_max), N_LOG_MIN)


def rate_match_mode(k, e, n):
    if e >= n:
        return "repeat"
    if 16 * k <= 7 * e:
        return "puncture"
    return "shorten"


def rate_match_frozen(k, e, n):
    """Positions frozen by rate matching, Q_F,tmp of section 5.3.1.2."""
    mode = rate_match_mode(k, e, n)
    pattern = subblock_pattern(n)
    frozen = set()
    if mode == "puncture":
        frozen.update(pattern[: n - e].tolist())
        if 4 * e >= 3 * n:
            extra = -((2 * e - 3 * n) // 4)
        else:
            extra = -((4 * e - 9 * n) // 16)
        frozen.update(range(extra))
    elif mode == "shorten":
        frozen.update(pattern[e:].tolist())
    return frozen


@dataclass(frozen=True)
class Code:
    a: int
    k: int
    e: int
    n: int
    mode: str
    info: np.ndarray
    interleaver: np.ndarray


def build_code(a, e):
    """Information set and interleaver for a DCI of A payload bits in E coded bits."""
    if not A_MIN <= a <= A_MAX:
        raise ValueError(f"A = {a} outside {A_MIN} .. {A_MAX}")
    k = a + CRC_LENGTH
    if k > e:
        raise ValueError(f"K = {k} exceeds E = {e}")
    n = select_n(k, e)
    frozen = rate_match_frozen(k, e, n)
    candidates = [q for q in reliability(n) if q not in frozen]
    if len(candidates) < k:
        raise ValueError(f"K = {k} does not fit N = {n}, E = {e}")
    info = np.sort(np.array(candidates[-k:], dtype=int))
    return Code(a, k, e, n, rate_match_mode(k, e, n), info, interleaver_pattern(k))


# ----------------------------------------------------------------------------
# Encoding
# ----------------------------------------------------------------------------

def polar_transform(u):
    """x = u G_N over GF(2). G_N is an involution, so this also inverts."""
    x = np.array(u, dtype=np.uint8) & 1
    n = x.shape[-1]
    half = 1
    while half < n:
        view = x.reshape(x.shape[:-1] + (n // (2 * half), 2, half))
        view[..., 0, :] ^= view[..., 1, :]
        half *= 2
    return x


def place_bits(code, c):
    u = np.zeros(code.n, dtype=np.uint8)
    u[code.info] = np.asarray(c, dtype=np.uint8)[code.interleaver]
    return u


def rate_match(code, x):
    """Sub-block interleaving and bit selection, e_0 first, I_BIL = 0."""
    y = np.asarray(x)[subblock_pattern(code.n)]
    if code.mode == "repeat":
        return y[np.arange(code.e) % code.n]
    if code.mode == "puncture":
        return y[code.n - code.e :]
    return y[: code.e]


def encode(code, c):
    return rate_match(code, polar_transform(place_bits(code, c)))


def rate_recover(code, llr):
    """Floating-point inverse of rate_match: sum repeats, 0 for punctured, large for shortened."""
    llr = np.asarray(llr, dtype=float)
    y = np.zeros(code.n)
    if code.mode == "repeat":
        np.add.at(y, np.arange(code.e) % code.n, llr)
    elif code.mode == "puncture":
        y[code.n - code.e :] = llr
    else:
        y[: code.e] = llr
        y[code.e :] = SHORTENED_LLR
    d = np.zeros(code.n)
    d[subblock_pattern(code.n)] = y
    return d


def derepetition_shift(code):
    """Largest s with N 2^s <= E, and 0 without repetition (Decoder Algorithm, section 10.1)."""
    if code.mode != "repeat":
        return 0
    if FORCED_SHIFT is not None:
        return FORCED_SHIFT
    shift = 0
    while code.n << (shift + 1) <= code.e:
        shift += 1
    return shift


def round_shift(value, shift):
    """value / 2^shift, rounded half away from zero."""
    if shift == 0:
        return value
    magnitude = (np.abs(value) + (1 << (shift - 1))) >> shift
    return np.where(value < 0, -magnitude, magnitude)


def fixed_rate_recover(code, llr):
    """Fixed-point rate recovery of a batch of frames (rows of E soft bits): 8-bit channel LLRs
    in codeword order, as the decoder's channel buffer holds them."""
    llr = np.clip(np.atleast_2d(np.asarray(llr, dtype=np.int64)), -LLR_MAX, LLR_MAX)
    y = np.zeros((llr.shape[0], code.n), dtype=np.int64)
    if code.mode == "repeat":
        for m in range(code.e):
            y[:, m % code.n] += llr[:, m]
        y = round_shift(y, derepetition_shift(code))
        y = np.clip(y, -INTERNAL_LLR_MAX, INTERNAL_LLR_MAX)
    elif code.mode == "puncture":
        y[:, code.n - code.e :] = llr
    else:
        y[:, : code.e] = llr
        y[:, code.e :] = INTERNAL_LLR_MAX
    channel = np.empty_like(y)
    channel[:, subblock_pattern(code.n)] = y
    return channel


def hard_recover(code, e_bits):
    """u from noiseless coded bits by hard decision, for repetition and shortening.

    Shortened bits are taken as 0, which holds only if the freeze covers them. Punctured
    bits are unknown, so puncturing needs a decoder instead.
    """
    if code.mode == "puncture":
        raise ValueError("hard recovery needs every coded bit")
    soft = 1.0 - 2.0 * np.asarray(e_bits, dtype=float)
    return polar_transform((rate_recover(code, soft) < 0).astype(np.uint8))


# ----------------------------------------------------------------------------
# UCI segments (TS 38.212 sections 5.3.1, 5.4.1 and 6.3.1, n_max = 10, I_IL = 0)
# ----------------------------------------------------------------------------

def crc_poly(name):
    """Generator of a CRC of nrCRCEncode without its top term, bit i = coefficient of x^i."""
    probe = nrCRCEncode(np.array([1]), name).ravel()[1:]
    value = 0
    for bit in probe:
        value = (value << 1) | int(bit)
    return value


def uci_crc_length(a):
    return 6 if a <= UCI_PC_A_MAX else 11


def uci_crc(payload, l_crc):
    """p_0 .. p_(L-1) of TS 38.212 section 5.1, zero initial state and no leading ones."""
    payload = np.asarray(payload, dtype=int)
    return nrCRCEncode(payload, UCI_CRC[l_crc]).ravel()[len(payload):].astype(int)


def crc_remainder(bits, l_crc):
    """Remainder of c_0 .. c_(K-1) by the CRC generator, zero when the CRC bits match."""
    poly = crc_poly(UCI_CRC[l_crc])
    state = 0
    for bit in bits:
        feedback = int(bit) ^ ((state >> (l_crc - 1)) & 1)
        state = (state << 1) & ((1 << l_crc) - 1)
        if feedback:
            state ^= poly
    return state


def row_weight(position):
    return 1 << bin(position).count("1")


def uci_segment_count(a, e_uci):
    return 2 if a >= 1013 or (a >= 360 and e_uci >= 1088) else 1


def uci_segments(payload, e_uci):
    """Segment payloads and E_r (section 6.3.1.2.1). An odd A gets a filler 0 ahead of a_0."""
    payload = np.asarray(payload, dtype=int)
    count = uci_segment_count(len(payload), e_uci)
    if count == 1:
        return [payload], e_uci
    padded = np.concatenate([np.zeros(len(payload) % 2, dtype=int), payload])
    half = len(padded) // 2
    return [padded[:half], padded[half:]], e_uci // count


@dataclass(frozen=True)
class UciCode:
    a: int
    e: int
    n: int
    n_log: int
    k: int
    l_crc: int
    n_pc: int
    n_pc_wm: int
    mode: str
    frozen: list
    pc: list
    info: np.ndarray


def uci_construction(a, e):
    """Code of one UCI segment of a payload bits (filler included) in E = E_r coded bits."""
    l_crc = uci_crc_length(a)
    k = a + l_crc
    n_pc = UCI_PC_BITS if a <= UCI_PC_A_MAX else 0
    n_pc_wm = 1 if n_pc and e - k + UCI_PC_BITS > UCI_PC_WM_LIMIT else 0
    if a < UCI_A_MIN or k > 1023:
        raise ValueError(f"segment payload {a} outside {UCI_A_MIN} .. 1012")
    if e > UCI_ER_MAX:
        raise ValueError(f"E_r = {e} above {UCI_ER_MAX}")
    if k + n_pc > e:
        raise ValueError(f"K + n_PC = {k + n_pc} exceeds E_r = {e}")
    n = select_n(k, e, UCI_N_LOG_MAX)
    forced = rate_match_frozen(k, e, n)

    # Q_I, least reliable first
    candidates = [int(q) for q in reliability(n) if q not in forced]
    if len(candidates) < k + n_pc:
        raise ValueError(f"K + n_PC = {k + n_pc} does not fit N = {n}, E = {e}")
    q_i = candidates[len(candidates) - k - n_pc:]

    # parity-check positions
    parity = q_i[:n_pc - n_pc_wm]
    if n_pc_wm:
        best = q_i[-k:]
        lightest = min(row_weight(q) for q in best)
        parity.append(next(q for q in reversed(best) if row_weight(q) == lightest))

    pc = [0] * n
    for q in parity:
        pc[q] = 1
    info = np.array(sorted(q for q in q_i if not pc[q]), dtype=int)
    frozen = [1] * n
    for q in q_i:
        frozen[q] = 0
    return UciCode(a, e, n, n.bit_length() - 1, k, l_crc, n_pc, n_pc_wm,
                   rate_match_mode(k, e, n), frozen, pc, info)


def uci_place_bits(code, c):
    """u of section 5.3.1.2 with the 5-bit cyclic register for the parity-check bits."""
    u = np.zeros(code.n, dtype=np.uint8)
    is_info = np.zeros(code.n, dtype=bool)
    is_info[code.info] = True
    register = [0] * PC_REGISTER
    bits = iter(int(b) for b in c)
    for position in range(code.n):
        register = register[1:] + register[:1]
        if code.pc[position]:
            bit = register[0]
        elif is_info[position]:
            bit = next(bits)
        else:
            bit = 0
        u[position] = bit
        register[0] ^= bit
    return u


@lru_cache(maxsize=None)
def bit_interleaver_pattern(e):
    """f_k = e_pattern[k] for the coded-bit interleaver of section 5.4.1.3."""
    side = 0
    while side * (side + 1) // 2 < e:
        side += 1
    cell = []
    k = 0
    for row in range(side):
        cell.append([k + column if k + column < e else None for column in range(side - row)])
        k += side - row
    pattern = [cell[row][column] for column in range(side) for row in range(side - column)
               if cell[row][column] is not None]
    return np.array(pattern, dtype=int)


def uci_c_bits(code, payload):
    payload = np.asarray(payload, dtype=int)
    if len(payload) != code.a:
        raise ValueError(f"{len(payload)} payload bits for a = {code.a}")
    return np.concatenate([payload, uci_crc(payload, code.l_crc)])


def uci_encode(code, payload):
    """Coded bits f_0 .. f_(E-1) of a segment, after the coded-bit interleaver."""
    x = polar_transform(uci_place_bits(code, uci_c_bits(code, payload)))
    return rate_match(code, x)[bit_interleaver_pattern(code.e)]


def bit_deinterleave(code, llr):
    llr = np.asarray(llr)
    restored = np.empty_like(llr)
    restored[..., bit_interleaver_pattern(code.e)] = llr
    return restored


def uci_rate_recover(code, llr):
    return rate_recover(code, bit_deinterleave(code, llr))


def uci_fixed_rate_recover(code, llr):
    return fixed_rate_recover(code, bit_deinterleave(code, np.atleast_2d(llr)))


# ----------------------------------------------------------------------------
# Channel
# ----------------------------------------------------------------------------

def noise_sigma(snr_db):
    """Noise deviation per real BPSK symbol of unit energy at Es/N0 = snr_db."""
    return float(np.sqrt(0.5 / 10.0 ** (snr_db / 10.0)))


def quantize(received):
    return np.clip(np.rint(LLR_SCALE * np.asarray(received)), LLR_MIN, LLR_MAX).astype(int)


def bpsk_awgn(bits, snr_db, rng):
    symbols = 1.0 - 2.0 * np.asarray(bits, dtype=float)
    return quantize(symbols + noise_sigma(snr_db) * rng.standard_normal(symbols.shape))


# ----------------------------------------------------------------------------
# Frames
# ----------------------------------------------------------------------------

@dataclass
class Frame:
    a: int
    al: int
    e: int
    n: int
    k: int
    rnti: int
    index: int
    kind: str
    payload: object
    llr: np.ndarray


def dci_frame(a, al, rnti, index, snr_db, rng):
    code = build_code(a, al * CCE_BITS)
    payload = rng.integers(0, 2, a)
    bits = encode(code, dci_crc_attach(payload, rnti))
    return Frame(a, al, code.e, code.n, code.k, rnti, index, "dci", payload, bpsk_awgn(bits, snr_db, rng))


def empty_frame(a, al, rnti, index, kind, rng, sigma=1.0):
    """Candidate without a codeword: Gaussian noise, all zeros or +-31 of random sign."""
    code = build_code(a, al * CCE_BITS)
    if kind == "noise":
        llr = quantize(sigma * rng.standard_normal(code.e))
    elif kind == "zero":
        llr = np.zeros(code.e, dtype=int)
    elif kind == "sat":
        llr = np.where(rng.integers(0, 2, code.e) == 1, LLR_MAX, -LLR_MAX)
    else:
        raise ValueError(kind)
    return Frame(a, al, code.e, code.n, code.k, rnti, index, kind, None, llr)


def uci_frame(a, e, index, snr_db, rng, payload=None):
    """UCI segment frame. A segment that starts with a filler bit passes its payload."""
    code = uci_construction(a, e)
    if payload is None:
        payload = rng.integers(0, 2, a)
    bits = uci_encode(code, payload)
    return Frame(a, 0, e, code.n, code.k, 0, index, "uci", np.asarray(payload, dtype=int),
                 bpsk_awgn(bits, snr_db, rng))


def uci_noise_frame(a, e, index, rng, sigma=1.0):
    code = uci_construction(a, e)
    return Frame(a, 0, e, code.n, code.k, 0, index, "uci_noise", None,
                 quantize(sigma * rng.standard_normal(e)))


def payload_hex(bits):
    bits = [int(b) for b in bits]
    bits += [0] * (-len(bits) % 4)
    return "".join(f"{int(''.join(map(str, bits[i:i + 4])), 2):x}" for i in range(0, len(bits), 4))


def format_frame(frame):
    head = (f"F {frame.a} {frame.al} {frame.e} {frame.n} {frame.k} {frame.rnti:04x} "
            f"{frame.index} {frame.kind}")
    body = "P -" if frame.payload is None else "P " + payload_hex(frame.payload)
    llr = "L " + " ".join(f"{v & 0xFF:02x}" for v in frame.llr)
    return f"{head}\n{body}\n{llr}\n"


def parse_frames(path):
    """Read a frame file back. Raises ValueError on any malformed line."""
    frames = []
    lines = [(number, line.rstrip("\n")) for number, line in enumerate(open(path), 1)]
    lines = [(number, line) for number, line in lines if line and not line.startswith("#")]
    if len(lines) % 3:
        raise ValueError(f"{path}: {len(lines)} data lines, not a multiple of three")
    for start in range(0, len(lines), 3):
        (n_f, head), (n_p, body), (n_l, llr) = lines[start : start + 3]
        fields = head.split(" ")
        if fields[0] != "F" or len(fields) != 9 or fields[8] not in KINDS:
            raise ValueError(f"{path}:{n_f}: bad F line")
        a, al, e, n, k = (int(v) for v in fields[1:6])
        rnti, index, kind = int(fields[6], 16), int(fields[7]), fields[8]
        if not body.startswith("P "):
            raise ValueError(f"{path}:{n_p}: bad P line")
        text = body[2:]
        if text == "-":
            payload = None
        else:
            if len(text) != (a + 3) // 4:
                raise ValueError(f"{path}:{n_p}: payload length")
            value = [int(ch, 16) for ch in text]
            payload = np.array([(d >> (3 - i)) & 1 for d in value for i in range(4)][:a])
        if (payload is None) != (kind not in PAYLOAD_KINDS):
            raise ValueError(f"{path}:{n_p}: payload does not match kind")
        values = llr.split(" ")
        if values[0] != "L" or len(values) != e + 1:
            raise ValueError(f"{path}:{n_l}: bad L line")
        raw = np.array([int(v, 16) for v in values[1:]])
        if np.any(raw > 0xFF) or any(len(v) != 2 for v in values[1:]):
            raise ValueError(f"{path}:{n_l}: LLR field")
        signed = np.where(raw >= 128, raw - 256, raw)
        if np.any(signed < LLR_MIN) or np.any(signed > LLR_MAX):
            raise ValueError(f"{path}:{n_l}: LLR outside 6 bits")
        frames.append(Frame(a, al, e, n, k, rnti, index, kind, payload, signed))
    return frames


# ----------------------------------------------------------------------------
# Floating-point reference (py3gpp nrPolarDecode)
# ----------------------------------------------------------------------------

def py3gpp_applies(code):
    """nrPolarDecode fixes N = 2^9 and knows no rate-matching freeze."""
    if code.n != 1 << N_LOG_MAX:
        return False
    _, info = reference_info_set(code.k)
    return np.array_equal(info, code.info)


def reference_info_set(k):
    frozen, info = generate_5g_ranking(k, 1 << N_LOG_MAX)
    return frozen, np.sort(info)


def py3gpp_decode(frame):
    """Decoded c from nrPolarDecode, or None where it does not apply.

    The decoder is plain successive cancellation and ignores its list size argument.
    """
    code = build_code(frame.a, frame.e)
    if not py3gpp_applies(code):
        return None
    rec = rate_recover(code, frame.llr)
    return np.asarray(nrPolarDecode(rec, code.k, code.e, 8, nmax=N_LOG_MAX, iil=True), dtype=int)


def py3gpp_status(frame):
    """'ok' or 'error' for a DCI frame that nrPolarDecode can decode, else 'skip'."""
    decoded = py3gpp_decode(frame)
    if decoded is None:
        return "skip"
    return "ok" if np.array_equal(decoded, dci_crc_attach(frame.payload, frame.rnti)) else "error"
