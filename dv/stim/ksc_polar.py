# ----------------------------------------------------------------------------
# ksc_polar.py : DCI polar encoding, channel and frame files
# ----------------------------------------------------------------------------

from dataclasses import dataclass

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

KINDS = ("dci", "noise", "zero", "sat")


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


def select_n(k, e):
    """Mother code length N for K and E (section 5.3.1, n_max = 9)."""
    n1 = ceil_log2(e)
    if 8 * e <= 9 * (1 << (n1 - 1)) and 16 * k < 9 * e:
        n1 -= 1
    n2 = ceil_log2(R_MIN_INV * k)
    return 1 << max(min(n1, n2, N_LOG_MAX), N_LOG_MIN)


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
        y = np.clip(y, -INTERNAL_LLR_MAX, INTERNAL_LLR_MAX)
        y = round_shift(y, derepetition_shift(code))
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
        if (payload is None) != (kind != "dci"):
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
