#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# test_polar.py : checks the stimulus library against py3gpp
# ----------------------------------------------------------------------------

import glob
import os
import shlex
import subprocess
import sys
import tempfile

import numpy as np
from py3gpp import nrCRCEncode, nrPolarEncode, nrRateMatchPolar, nrRateRecoverPolar
from py3gpp.helper import generate_5g_ranking
from py3gpp.nrBCHDecode import nrBCHDecode
from py3gpp.nrPolarDecode import Polar_SC_decoder
from py3gpp.nrRateMatchPolar import subblock_interleaving

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_frames as gf  # noqa: E402
import ksc_polar as kp  # noqa: E402
from snr_scan import ListDecoder, UciListDecoder  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))

failures = []
checks = 0


def check(condition, message):
    global checks
    checks += 1
    if not condition:
        failures.append(message)
        print("FAIL " + message)


PAYLOADS = (12, 20, 23, 24, 40, 57, 70, 71, 99, 120, 140)


def all_codes():
    for al in kp.AGGREGATION_LEVELS:
        for a in PAYLOADS:
            if a + kp.CRC_LENGTH <= al * kp.CCE_BITS:
                yield al, kp.build_code(a, al * kp.CCE_BITS)


# ----------------------------------------------------------------------------
# Against py3gpp, where both apply
# ----------------------------------------------------------------------------

def test_reliability():
    for n in (32, 64, 128, 256, 512):
        sequence = kp.reliability(n)
        check(sorted(sequence.tolist()) == list(range(n)), f"reliability({n}) is no permutation")
        for k in (12, n // 3, n - 5):
            _, info = generate_5g_ranking(k, n)
            check(np.array_equal(np.sort(sequence[-k:]), np.sort(info)),
                  f"info set K = {k}, N = {n} differs from generate_5g_ranking")


def test_subblock():
    for n in (32, 64, 128, 256, 512):
        check(np.array_equal(kp.subblock_pattern(n), subblock_interleaving(np.arange(n))),
              f"J(n) for N = {n} differs from nrRateMatchPolar")


def test_crc(rng):
    for a in (12, 40, 71, 140):
        for rnti in (0x0000, 0xFFFF, 0x8001, int(rng.integers(0, 1 << 16))):
            payload = rng.integers(0, 2, a)
            c = kp.dci_crc_attach(payload, rnti)
            check(len(c) == a + 24 and np.array_equal(c[:a], payload), f"CRC attach shape A = {a}")

            # 38.212 section 7.3.2 spelled out: plain CRC over ones and payload, RNTI MSB first
            plain = nrCRCEncode(np.concatenate([np.ones(24, dtype=int), payload]), "24C").ravel()[-24:]
            manual = plain.copy()
            manual[8:] ^= kp.rnti_bits(rnti)
            check(np.array_equal(c[a:], manual), f"RNTI mask A = {a}, RNTI {rnti:04x}")

            matrix, seed = kp.crc_matrix(a)
            check(np.array_equal((matrix.astype(int) @ payload + seed) % 2, plain),
                  f"crc_matrix A = {a}")


def test_encode_512(rng):
    compared = 0
    for al, code in all_codes():
        if not kp.py3gpp_applies(code):
            continue
        c = kp.dci_crc_attach(rng.integers(0, 2, code.a), int(rng.integers(0, 1 << 16)))
        x = kp.polar_transform(kp.place_bits(code, c))
        reference = nrPolarEncode(c, code.e, nmax=9, iil=True)
        check(np.array_equal(x, reference), f"encoder AL{al} A = {code.a} differs from nrPolarEncode")
        compared += 1
    check(compared >= 20, f"only {compared} codes compared with nrPolarEncode")


def test_repetition(rng):
    for e in (512, 600, 864, 1728):
        code = kp.build_code(40, e)
        check(code.n == 512 and code.mode == "repeat", f"E = {e} is not repetition at N = 512")
        x = rng.integers(0, 2, code.n)
        check(np.array_equal(kp.rate_match(code, x), nrRateMatchPolar(x, code.k, e)),
              f"repetition E = {e} differs from nrRateMatchPolar")
        llr = rng.integers(-32, 32, e)
        reference = nrRateRecoverPolar(llr, code.k, code.n, discardRepetition=False)
        check(np.allclose(kp.rate_recover(code, llr), reference),
              f"rate recovery E = {e} differs from nrRateRecoverPolar")

        # Fixed point: sums of at most 4 clamped values, halved from E = 2N up
        scale = 2 if e >= 2 * code.n else 1
        summed = nrRateRecoverPolar(np.clip(llr, -31, 31), code.k, code.n, discardRepetition=False)
        expected = np.sign(summed) * np.floor(np.abs(summed) / scale + 0.5)
        check(np.array_equal(kp.fixed_rate_recover(code, llr)[0], expected),
              f"fixed-point rate recovery E = {e} differs from the halved nrRateRecoverPolar sum")


# ----------------------------------------------------------------------------
# Rules of 38.212 not in py3gpp
# ----------------------------------------------------------------------------

def test_n_selection():
    # (K, E, N): PDCCH aggregation levels, then the 9/8 rule, R_min and n_min
    cases = [
        (36, 108, 128), (94, 108, 128), (36, 216, 256), (164, 216, 256),
        (36, 432, 512), (164, 432, 512), (36, 864, 512), (164, 1728, 512),
        (36, 144, 128), (81, 144, 256), (36, 145, 256), (12, 40, 64), (12, 36, 32),
        (30, 300, 256),
    ]
    for k, e, n in cases:
        check(kp.select_n(k, e) == n, f"N for K = {k}, E = {e} is {kp.select_n(k, e)}, not {n}")


def test_modes():
    expected = {(1, 23): "puncture", (1, 24): "shorten", (2, 70): "puncture", (2, 71): "shorten",
                (4, 140): "puncture", (8, 140): "repeat", (16, 12): "repeat"}
    for (al, a), mode in expected.items():
        check(kp.build_code(a, al * kp.CCE_BITS).mode == mode, f"AL{al} A = {a} is not {mode}")


def test_freeze():
    # AL4, K = 36: J(0..79) punctured, and E >= 3N/4 adds 0 .. ceil(384 - 216) - 1
    punctured = set(kp.subblock_pattern(512)[:80].tolist())
    check(kp.rate_match_frozen(36, 432, 512) == punctured | set(range(168)), "AL4 puncturing freeze")
    # AL1, K = 36: J(0..19) punctured, and E >= 3N/4 adds 0 .. ceil(96 - 54) - 1
    punctured = set(kp.subblock_pattern(128)[:20].tolist())
    check(kp.rate_match_frozen(36, 108, 128) == punctured | set(range(42)), "AL1 puncturing freeze")
    # K = 30, E = 80, N = 128: E < 3N/4 adds 0 .. ceil(72 - 20) - 1
    punctured = set(kp.subblock_pattern(128)[:48].tolist())
    check(kp.rate_match_frozen(30, 80, 128) == punctured | set(range(52)), "E < 3N/4 puncturing freeze")
    # AL2, K = 95: shortening freezes J(216 .. 255)
    frozen = kp.rate_match_frozen(95, 216, 256)
    check(frozen == set(kp.subblock_pattern(256)[216:].tolist()), "AL2 shortening freeze")
    for al, code in all_codes():
        frozen = kp.rate_match_frozen(code.k, code.e, code.n)
        check(not frozen & set(code.info.tolist()), f"AL{al} A = {code.a} info on a frozen position")
        check(len(code.info) == code.k, f"AL{al} A = {code.a} info set size")


def test_noiseless(rng):
    """Encode, recover with hard decisions or a noiseless SC decode, and compare u."""
    for al, code in all_codes():
        c = kp.dci_crc_attach(rng.integers(0, 2, code.a), int(rng.integers(0, 1 << 16)))
        u = kp.place_bits(code, c)
        e_bits = kp.encode(code, c)
        check(len(e_bits) == code.e, f"AL{al} A = {code.a} E length")
        if code.mode != "puncture":
            recovered = kp.hard_recover(code, e_bits)
            check(np.array_equal(recovered, u), f"AL{al} A = {code.a} hard recovery differs")
        frozen = np.setdiff1d(np.arange(code.n), code.info)
        soft = kp.rate_recover(code, 1.0 - 2.0 * e_bits)
        decoded = Polar_SC_decoder(code.n, frozen, soft)
        check(np.array_equal(decoded, u), f"AL{al} A = {code.a} noiseless SC decode differs")
        check(np.array_equal(decoded[code.info][np.argsort(code.interleaver)], c),
              f"AL{al} A = {code.a} deinterleaved bits differ from c")


# ----------------------------------------------------------------------------
# Channel and frame files
# ----------------------------------------------------------------------------

def test_channel(rng):
    check(np.array_equal(kp.quantize([1.0, -1.0, 0.06, -0.07, 5.0, -5.0]), [8, -8, 0, -1, 31, -32]),
          "quantizer")
    llr = kp.bpsk_awgn(np.array([0, 1] * 500), 40.0, rng)
    check(np.all(llr[0::2] == 8) and np.all(llr[1::2] == -8), "BPSK sign or scale at 40 dB")
    llr = kp.bpsk_awgn(np.zeros(20000, dtype=int), 0.0, rng)
    sigma = np.std(llr / kp.LLR_SCALE)
    check(abs(sigma - kp.noise_sigma(0.0)) < 0.02, f"noise deviation {sigma:.3f} at 0 dB")


def test_frames(rng):
    frames = [kp.dci_frame(13, 2, 0xBEEF, 0, 3.0, rng),
              kp.empty_frame(40, 8, 0x0001, 1, "noise", rng),
              kp.empty_frame(12, 1, 0xFFFF, 2, "zero", rng),
              kp.empty_frame(140, 16, 0x1234, 3, "sat", rng)]
    check(kp.payload_hex([1, 0, 1, 1, 0, 1]) == "b4", "payload hex order")
    text = "# header\n" + "".join(kp.format_frame(f) for f in frames)
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as handle:
        handle.write(text)
    try:
        parsed = kp.parse_frames(handle.name)
    finally:
        os.unlink(handle.name)
    check(len(parsed) == len(frames), "frame count after parsing")
    for ours, back in zip(frames, parsed):
        same = (ours.a, ours.al, ours.e, ours.n, ours.k, ours.rnti, ours.index, ours.kind) == \
               (back.a, back.al, back.e, back.n, back.k, back.rnti, back.index, back.kind)
        check(same and np.array_equal(ours.llr, back.llr), f"frame {ours.index} round trip")
        if ours.payload is not None:
            check(np.array_equal(ours.payload, back.payload), f"frame {ours.index} payload")
    check(np.all(np.abs(frames[3].llr) == 31), "saturated frame")
    check(not np.any(frames[2].llr), "zero frame")
    lines = text.splitlines()
    check(lines[1] == "F 13 2 216 256 37 beef 0 dci", f"F line {lines[1]!r}")
    check(lines[5] == "P -", "noise P line")


def test_reference(rng):
    frames = [kp.dci_frame(a, al, 0x4321, i, 30.0, rng)
              for i, (al, a) in enumerate([(8, 12), (16, 140), (4, 40), (4, 140), (2, 40)])]
    status = [kp.py3gpp_status(frame) for frame in frames]
    check(status == ["ok", "ok", "ok", "skip", "skip"], f"py3gpp reference {status}")
    frames[0].llr = -frames[0].llr
    check(kp.py3gpp_status(frames[0]) == "error", "py3gpp reference misses a bad frame")


def test_list_decoder(rng):
    """The SNR-scan decoder at L = 1 makes the decisions of py3gpp's SC decoder."""
    for al, a, snr in ((8, 40, -11.0), (4, 70, -5.0), (2, 71, -1.0), (1, 12, 0.0)):
        code = kp.build_code(a, al * kp.CCE_BITS)
        truth = [kp.dci_crc_attach(rng.integers(0, 2, a), 7) for _ in range(16)]
        llr = np.stack([kp.bpsk_awgn(kp.encode(code, c), snr, rng) for c in truth])
        decoder = ListDecoder(code, 1)
        decoder.decode(llr, np.full(len(truth), 7))
        frozen = np.setdiff1d(np.arange(code.n), code.info)
        reference = np.stack([Polar_SC_decoder(code.n, frozen, kp.rate_recover(code, row))[code.info]
                              for row in llr])
        check(np.array_equal(decoder.bits[:, 0, :], reference), f"L = 1 decoder AL{al} A = {a}")


def test_cases():
    """Committed frame files regenerate bit for bit and decode to their payloads."""
    paths = sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "frames_*.txt")))
    check(len(paths) >= 3, f"only {len(paths)} committed frame files")
    for path in paths:
        name = os.path.basename(path)
        lines = open(path).read().splitlines(keepends=True)
        command = shlex.split(lines[0][1:])
        check(command[:2] == ["python3", "dv/stim/gen_frames.py"] and
              command[-2:] == ["--out", os.path.relpath(path, ROOT)], f"{name} command line")
        with tempfile.TemporaryDirectory() as folder:
            fresh = os.path.join(folder, name)
            run = subprocess.run([sys.executable, os.path.join(HERE, "gen_frames.py")] + command[2:-2] +
                                 ["--out", fresh], capture_output=True, text=True)
            check(run.returncode == 0, f"{name} does not regenerate: {run.stderr.strip()}")
            if run.returncode == 0:
                check(open(fresh).read().splitlines(keepends=True)[1:] == lines[1:],
                      f"{name} differs from a fresh run of its command")
        frames = kp.parse_frames(path)
        check(len(frames) > 0, f"{name} holds no frames")
        for frame in frames:
            code = kp.build_code(frame.a, frame.e)
            check((frame.n, frame.k) == (code.n, code.k), f"{name} frame {frame.index} N or K")
            if frame.kind != "dci":
                continue
            truth = kp.dci_crc_attach(frame.payload, frame.rnti)
            decoded, found = ListDecoder(code).decode(frame.llr[None, :], np.array([frame.rnti]))
            check(found[0] and np.array_equal(decoded[0], truth),
                  f"{name} frame {frame.index} does not decode to its payload")


# ----------------------------------------------------------------------------
# UCI segments
# ----------------------------------------------------------------------------

# Generators of TS 38.212 section 5.1 written out, without the top term
G_CRC6 = (1 << 5) | 1
G_CRC11 = (1 << 10) | (1 << 9) | (1 << 5) | 1

# (A, E_UCI) of every UCI frame set, and a few more
UCI_CASES = sorted({(a, e) for sets in gf.UCI_SETS.values() for _, a, e, _, _ in sets[2]} |
                   {(12, 21), (19, 28), (12, 207), (12, 208), (700, 1024), (875, 1024),
                    (500, 600), (64, 75), (30, 41)})


def uci_codes():
    for a_total, e_uci in UCI_CASES:
        segments = kp.uci_segment_count(a_total, e_uci)
        a = a_total if segments == 1 else (a_total + a_total % 2) // 2
        yield a_total, kp.uci_construction(a, e_uci // segments)


def sc_decode_uci(code, llr):
    """Plain SC decode of u, with the parity-check bits taken from the cyclic register."""
    u = np.zeros(code.n, dtype=np.uint8)
    register = [0] * kp.PC_REGISTER
    info = np.zeros(code.n, dtype=bool)
    info[code.info] = True

    def node(alpha, low):
        if len(alpha) == 1:
            nonlocal register
            register = register[1:] + register[:1]
            if code.pc[low]:
                bit = register[0]
            elif info[low]:
                bit = int(alpha[0] < 0)
            else:
                bit = 0
            register[0] ^= bit
            u[low] = bit
            return np.array([bit], dtype=np.uint8)
        half = len(alpha) // 2
        a, b = alpha[:half], alpha[half:]
        left = node(np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b)), low)
        right = node(b + (1.0 - 2.0 * left) * a, low + half)
        return np.concatenate([left ^ right, right])

    node(np.asarray(llr, dtype=float), 0)
    return u


def test_uci_ranking():
    sequence = kp.reliability(1024)
    check(sorted(sequence.tolist()) == list(range(1024)), "reliability(1024) is no permutation")
    for k in (18, 100, 300, 500, 700, 875, 1023):
        frozen, info = generate_5g_ranking(k, 1024)
        check(np.array_equal(np.sort(sequence[-k:]), np.sort(info)),
              f"info set K = {k}, N = 1024 differs from generate_5g_ranking")
    for a in (89, 289, 489, 689, 864, 1012):
        code = kp.uci_construction(a, 1024)
        _, info = generate_5g_ranking(code.k, 1024)
        check(code.n == 1024 and np.array_equal(code.info, np.sort(info)),
              f"UCI a = {a}, E = 1024 info set differs from generate_5g_ranking")


def test_uci_crc(rng):
    check(kp.crc_poly("6") == G_CRC6, "CRC6 generator from nrCRCEncode")
    check(kp.crc_poly("11") == G_CRC11, "CRC11 generator from nrCRCEncode")
    for l_crc, generator in ((6, G_CRC6), (11, G_CRC11)):
        for size in (12, 19, 20, 180, 507, 853, 1012):
            payload = rng.integers(0, 2, size)
            parity = kp.uci_crc(payload, l_crc)
            reference = nrCRCEncode(payload, str(l_crc)).ravel()
            check(np.array_equal(np.concatenate([payload, parity]), reference),
                  f"CRC{l_crc} of {size} bits differs from nrCRCEncode")

            # long division by the written-out generator
            state = 0
            for bit in np.concatenate([payload, np.zeros(l_crc, dtype=int)]):
                state = (state << 1) | int(bit)
                if state >> l_crc:
                    state ^= (1 << l_crc) | generator
            check(parity.tolist() == [(state >> (l_crc - 1 - j)) & 1 for j in range(l_crc)],
                  f"CRC{l_crc} of {size} bits differs from long division")
            c = np.concatenate([payload, parity])
            check(kp.crc_remainder(c, l_crc) == 0, f"CRC{l_crc} remainder of a coded word")
            c[int(rng.integers(0, len(c)))] ^= 1
            check(kp.crc_remainder(c, l_crc) != 0, f"CRC{l_crc} misses a single bit error")


def test_uci_encode(rng):
    """nrPolarEncode applies where N = 1024, E >= N and there are no parity-check bits."""
    for a in (54, 89, 289, 489, 864, 1012):
        code = kp.uci_construction(a, 1024 + 37 * (a % 3))
        check(code.n == 1024 and code.n_pc == 0 and code.mode == "repeat", f"UCI a = {a} N = 1024")
        c = kp.uci_c_bits(code, rng.integers(0, 2, a))
        ours = kp.polar_transform(kp.uci_place_bits(code, c))
        theirs = nrPolarEncode(c, code.e, nmax=10, iil=False)
        check(np.array_equal(ours, theirs), f"UCI a = {a} codeword differs from nrPolarEncode")


def test_uci_rate_match(rng):
    """nrRateMatchPolar applies for E >= N = 512 without coded-bit interleaving."""
    for a, e in ((40, 600), (100, 512), (150, 540), (61, 520)):
        code = kp.uci_construction(a, e)
        # nrRateMatchPolar exits the interpreter on E < N, so it is never called there
        if code.n != 512 or code.mode != "repeat":
            check(False, f"UCI a = {a}, E = {e} is not N = 512 repetition")
            continue
        x = kp.polar_transform(kp.uci_place_bits(code, kp.uci_c_bits(code, rng.integers(0, 2, a))))
        check(np.array_equal(kp.rate_match(code, x), nrRateMatchPolar(x, code.k, e, ibil=False)),
              f"UCI a = {a}, E = {e} rate matching differs from nrRateMatchPolar")


def test_uci_n_selection():
    # (a, E_r, N, mode)
    cases = [(12, 21, 32, "shorten"), (12, 24, 32, "shorten"), (12, 60, 64, "puncture"),
             (19, 128, 128, "repeat"), (40, 200, 256, "puncture"), (100, 500, 512, "puncture"),
             (200, 1024, 1024, "repeat"), (300, 600, 1024, "shorten"), (12, 8192, 256, "repeat"),
             (853, 8192, 1024, "repeat"), (1012, 1024, 1024, "repeat"), (100, 700, 1024, "puncture")]
    for a, e, n, mode in cases:
        code = kp.uci_construction(a, e)
        check((code.n, code.mode) == (n, mode),
              f"UCI a = {a}, E = {e}: N = {code.n} {code.mode}, expected {n} {mode}")


def test_uci_limits():
    for a, e in ((12, 20), (19, 27), (12, 8193), (1013, 2048)):
        try:
            kp.uci_construction(a, e)
            check(False, f"UCI a = {a}, E = {e} was accepted")
        except ValueError:
            pass
    check(kp.uci_construction(12, 21).k == 18, "UCI A = 12, E = 21 is the smallest code")


def test_uci_structure():
    for a_total, code in uci_codes():
        where = f"UCI A = {a_total} (a = {code.a}, E_r = {code.e})"
        frozen, pc = np.array(code.frozen), np.array(code.pc)
        info = np.zeros(code.n, dtype=int)
        info[code.info] = 1
        check(len(code.info) == code.k and pc.sum() == code.n_pc, f"{where}: K or n_PC")
        check(np.all(frozen + pc + info == 1), f"{where}: frozen, PC and info overlap or leave gaps")
        check(code.k + code.n_pc <= code.e, f"{where}: K + n_PC > E")
        check(code.l_crc == (6 if code.a <= 19 else 11), f"{where}: CRC length")
        wm = code.n_pc == 3 and code.e - code.k + 3 > 192
        check(code.n_pc_wm == int(wm), f"{where}: n_PC^wm")
        forced = kp.rate_match_frozen(code.k, code.e, code.n)
        check(all(frozen[q] for q in forced), f"{where}: a rate-matched position is not frozen")
        if not code.n_pc:
            continue

        # Q_I in reliability order, least reliable first
        q_i = [int(q) for q in kp.reliability(code.n) if not frozen[q]]
        check(len(q_i) == code.k + code.n_pc, f"{where}: |Q_I|")
        low = q_i[:code.n_pc - code.n_pc_wm]
        check(all(pc[q] for q in low), f"{where}: least reliable positions of Q_I carry no PC bit")
        if code.n_pc_wm:
            top = q_i[-code.k:]
            chosen = [q for q in top if pc[q]]
            weights = [bin(q).count("1") for q in top]
            check(len(chosen) == 1 and bin(chosen[0]).count("1") == min(weights),
                  f"{where}: minimum row weight PC position")
            check(chosen and all(bin(q).count("1") > min(weights)
                                 for q in top[top.index(chosen[0]) + 1:]),
                  f"{where}: a more reliable position has the minimum row weight")


def test_uci_interleaver():
    check(kp.bit_interleaver_pattern(5).tolist() == [0, 3, 1, 4, 2], "coded-bit interleaver E = 5")
    check(kp.bit_interleaver_pattern(6).tolist() == [0, 3, 5, 1, 4, 2], "coded-bit interleaver E = 6")
    for e in (21, 28, 8128, 8192):
        pattern = kp.bit_interleaver_pattern(e)
        check(sorted(pattern.tolist()) == list(range(e)), f"coded-bit interleaver E = {e} is no permutation")
    side = 128
    pattern = kp.bit_interleaver_pattern(8192)
    check(pattern[1] == side, "E = 8192 second sent bit is the first bit of row 1")


def test_uci_segments(rng):
    for a, e, count in ((359, 5000, 1), (360, 1087, 1), (360, 1088, 2), (1012, 1024, 1),
                        (1013, 1024, 2), (1706, 16384, 2), (19, 16384, 1)):
        check(kp.uci_segment_count(a, e) == count, f"A = {a}, E_UCI = {e} segment count")
    payload = rng.integers(0, 2, 1013)
    segments, e_r = kp.uci_segments(payload, 2049)
    check(e_r == 1024 and [len(s) for s in segments] == [507, 507], "A = 1013 segment sizes")
    check(segments[0][0] == 0 and np.array_equal(np.concatenate(segments)[1:], payload),
          "A = 1013 filler bit and order")
    segments, e_r = kp.uci_segments(payload[:1012], 1087)
    check(len(segments) == 1 and e_r == 1087, "A = 1012 with E_UCI = 1087 is one segment")


def test_uci_pc_rule(rng):
    """Each PC bit of the encoded word is the XOR of every earlier u bit of its index mod 5."""
    for a_total, code in uci_codes():
        if not code.n_pc:
            continue
        c = kp.uci_c_bits(code, rng.integers(0, 2, code.a))
        u = kp.polar_transform(kp.polar_transform(kp.uci_place_bits(code, c)))
        good = all(u[n] == np.bitwise_xor.reduce(u[n % 5:n:5], initial=0)
                   for n in range(code.n) if code.pc[n])
        check(good, f"UCI A = {a_total}, E_r = {code.e}: PC bits break the register rule")
        check(np.array_equal(u[code.info], c) and not np.any(u[np.array(code.frozen) == 1]),
              f"UCI A = {a_total}, E_r = {code.e}: info or frozen bits misplaced")


def test_uci_noiseless(rng):
    """Encode, undo rate matching and decode by SC with the register, back to c."""
    for a_total, code in uci_codes():
        where = f"UCI A = {a_total}, a = {code.a}, E_r = {code.e}"
        c = kp.uci_c_bits(code, rng.integers(0, 2, code.a))
        f_bits = kp.uci_encode(code, c[:code.a])
        check(len(f_bits) == code.e, f"{where}: E length")
        soft = kp.uci_rate_recover(code, 1.0 - 2.0 * f_bits)
        u = sc_decode_uci(code, soft)
        check(np.array_equal(u, kp.uci_place_bits(code, c)), f"{where}: noiseless SC decode differs")
        fixed = kp.uci_fixed_rate_recover(code, 8 * (1 - 2 * f_bits.astype(int)))[0]
        check(np.array_equal(fixed < 0, soft < 0) and np.all(fixed[soft == 0] == 0),
              f"{where}: fixed-point recovery signs differ")
        if code.mode == "repeat":
            # all soft bits at +31: position k sums ceil((E - k) / N) of them, scaled, not saturated
            shift = max(s for s in range(8) if code.n << s <= code.e)
            counts = (code.e - np.arange(code.n) + code.n - 1) // code.n
            expected = (31 * counts + ((1 << shift) >> 1)) >> shift
            full = kp.uci_fixed_rate_recover(code, np.full(code.e, 31))[0]
            check(np.array_equal(full[kp.subblock_pattern(code.n)], expected) and full.max() <= 62,
                  f"{where}: de-repetition of +31 soft bits")


def test_uci_list_decoder(rng):
    """The float UCI list decoder at L = 1 makes the SC decisions, and at L = 8 finds clean words."""
    for a, e, snr in ((12, 60, -6.0), (19, 215, -9.0), (100, 500, -5.0), (300, 600, 0.0)):
        code = kp.uci_construction(a, e)
        truth = [kp.uci_c_bits(code, rng.integers(0, 2, a)) for _ in range(8)]
        llr = np.stack([kp.bpsk_awgn(kp.uci_encode(code, c[:a]), snr, rng) for c in truth])
        decoder = UciListDecoder(code, 1)
        decoder.decode(llr)
        reference = np.stack([sc_decode_uci(code, kp.uci_rate_recover(code, row))[code.info] for row in llr])
        check(np.array_equal(decoder.bits[:, 0, :], reference), f"UCI L = 1 decoder a = {a}, E = {e}")
        clean = np.stack([kp.bpsk_awgn(kp.uci_encode(code, c[:a]), 20.0, rng) for c in truth])
        decoded, found = UciListDecoder(code).decode(clean)
        check(np.all(found) and np.array_equal(decoded, np.stack(truth)),
              f"UCI L = 8 decoder misses clean words a = {a}, E = {e}")


def test_uci_sets():
    """Every UCI set is written quickly, parses back and its clean frames decode to the payload."""
    with tempfile.TemporaryDirectory() as folder:
        for name, (_, count, combinations) in gf.UCI_SETS.items():
            path = os.path.join(folder, name + ".txt")
            run = subprocess.run([sys.executable, os.path.join(HERE, "gen_frames.py"), "--set", name,
                                  "--out", path], capture_output=True, text=True)
            check(run.returncode == 0, f"{name} not written: {run.stderr.strip()}")
            if run.returncode:
                continue
            frames = kp.parse_frames(path)
            check(len(frames) == count, f"{name}: {len(frames)} frames")
            for frame in frames:
                kind, a_total, e_uci, segment, snr = combinations[frame.index % len(combinations)]
                segments = kp.uci_segment_count(a_total, e_uci)
                code = kp.uci_construction(frame.a, frame.e)
                check(frame.kind == kind and frame.al == 0 and frame.rnti == 0 and
                      frame.e == e_uci // segments and (frame.n, frame.k) == (code.n, code.k),
                      f"{name} frame {frame.index} F line")
                if kind != "uci" or snr != gf.HIGH_SNR:
                    continue
                u = sc_decode_uci(code, kp.uci_rate_recover(code, frame.llr))
                c = u[code.info]
                check(np.array_equal(c[:code.a], frame.payload) and kp.crc_remainder(c, code.l_crc) == 0,
                      f"{name} frame {frame.index} does not decode to its payload")
                if segments == 2 and segment == 0 and a_total % 2:
                    check(frame.payload[0] == 0, f"{name} frame {frame.index} filler bit")


# ----------------------------------------------------------------------------
# PBCH frame set
# ----------------------------------------------------------------------------

def parse_pbch(path):
    """PBCH frames of a frame file: F, P and L lines as for DCI, then the M line."""
    lines = [line.rstrip("\n") for line in open(path) if line.strip() and not line.startswith("#")]
    if len(lines) % 4:
        raise ValueError(f"{path}: {len(lines)} data lines, not a multiple of four")
    frames = []
    for start in range(0, len(lines), 4):
        head, body, llr, mib = (line.split(" ") for line in lines[start:start + 4])
        if head[0] != "F" or head[8:] != ["pbch"] or body[0] != "P" or llr[0] != "L" or mib[0] != "M":
            raise ValueError(f"{path}: bad frame {start // 4}")
        values = np.array([int(v, 16) for v in llr[1:]])
        frames.append({
            "fields": [int(v) for v in head[1:6]] + [head[6], int(head[7])],
            "scrambled": hex_bits(body[1], gf.PBCH_A),
            "llr": np.where(values >= 128, values - 256, values),
            "cell_id": int(mib[1]), "code": int(mib[2]), "record": hex_bits(mib[3], gf.PBCH_A),
            "snr": float(mib[4]), "reference": mib[5], "words": len(mib)})
    return frames


def hex_bits(text, count):
    bits = [(int(ch, 16) >> (3 - i)) & 1 for ch in text for i in range(4)]
    return np.array(bits[:count]) if len(text) == (count + 3) // 4 else None


def test_pbch_pattern():
    """Table 7.1.1-1 of the generator against the positions nrBCH writes each input to."""
    pattern = gf.PBCH_PATTERN
    zero = [0] * gf.MIB_BITS
    _, base = gf.bch_encode(zero, 0, 0, 64, [0, 0, 0], 0)
    check(not np.any(base[list(pattern[7:14])]), "nrBCH scrambles G(7) .. G(13) at L_max = 64")
    j_other = 14
    for i in range(gf.MIB_BITS):
        block = list(zero)
        block[i] = 1
        moved = gf.bch_encode(block, 0, 0, 64, [0, 0, 0], 0)[1] ^ base
        j = i - 1 if 1 <= i <= gf.SFN_MSB_BITS else j_other
        j_other += 0 if 1 <= i <= gf.SFN_MSB_BITS else 1
        check(np.flatnonzero(moved).tolist() == [pattern[j]], f"MIB bit {i} does not land on G({j})")
    for bit, j in ((3, 6), (2, 7), (1, 8), (0, 9)):
        moved = gf.bch_encode(zero, 1 << bit, 0, 64, [0, 0, 0], 0)[1] ^ base
        check(moved[pattern[j]] == 1 and (j in (7, 8) or np.flatnonzero(moved).tolist() == [pattern[j]]),
              f"SFN bit {bit} does not land on G({j})")
    moved = gf.bch_encode(zero, 0, 1, 64, [0, 0, 0], 0)[1] ^ base
    check(np.flatnonzero(moved).tolist() == [pattern[10]], "half-frame bit does not land on G(10)")


def test_pbch_set():
    """The PBCH set regenerates, its codewords are nrBCH's and nrBCHDecode returns its MIB."""
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "pbch.txt")
        run = subprocess.run([sys.executable, os.path.join(HERE, "gen_frames.py"), "--set", "pbch",
                              "--out", path], capture_output=True, text=True)
        check(run.returncode == 0, f"pbch set does not generate: {run.stderr.strip()}")
        if run.returncode != 0:
            return
        frames = parse_pbch(path)
    _, count, combinations = gf.PBCH_SETS["pbch"]
    check(len(frames) == count, f"pbch set holds {len(frames)} frames")
    decoded = 0
    pattern = gf.PBCH_PATTERN
    for index, frame in enumerate(frames):
        name = f"pbch frame {index}"
        _, code, snr = combinations[index % len(combinations)]
        record = frame["record"]
        check(frame["fields"] == [32, 8, 864, 512, 56, "0000", index] and frame["words"] == 6 and
              frame["code"] == code and frame["snr"] == snr and len(frame["llr"]) == gf.PBCH_E and
              record is not None and frame["scrambled"] is not None, f"{name} fields")
        if record is None or frame["scrambled"] is None:
            continue

        # inputs back from the record bits, and the codeword from nrBCH
        block = record[:gf.MIB_BITS].tolist()
        sfn_bits = record[1:1 + gf.SFN_MSB_BITS].tolist() + record[24:28].tolist()
        sfn = sum(b << (9 - i) for i, b in enumerate(sfn_bits))
        hrf, ssb = int(record[28]), record[29:32].tolist()
        lmax = gf.PBCH_LMAX[code]
        codeword, scrambled = gf.bch_encode(block, sfn, hrf, lmax, ssb, frame["cell_id"])
        check(np.array_equal(scrambled, frame["scrambled"]), f"{name} P line is not nrBCH's CRC input")
        if snr >= 20.0:
            check(np.array_equal(frame["llr"] < 0, codeword == 1), f"{name} LLR signs differ from nrBCH")

        # positions that section 7.1.2 leaves unscrambled
        unscrambled = [(10, hrf), (7, (sfn >> 2) & 1), (8, (sfn >> 1) & 1)]
        if lmax == 64:
            unscrambled += [(gf.J_SSB + k, ssb[k]) for k in range(gf.SSB_BITS)]
        check(all(frame["scrambled"][pattern[j]] == bit for j, bit in unscrambled),
              f"{name} unscrambled bits of a'")

        # nrBCHDecode on the noiseless codeword and on the frame's LLRs
        noisy = nrBCHDecode(frame["llr"].astype(float), 8, lmax, frame["cell_id"])
        status = "ok" if noisy[1] == 0 and np.array_equal(noisy[0], scrambled) else "error"
        check(status == frame["reference"], f"{name} reference {frame['reference']}, nrBCHDecode {status}")
        outputs = [nrBCHDecode(1.0 - 2.0 * codeword, 8, lmax, frame["cell_id"])]
        if status == "ok":
            outputs.append(noisy)
        for scrblk, crc, payload, sfn_low, hrf_out, _ in outputs:
            check(crc == 0 and np.array_equal(scrblk, scrambled), f"{name} nrBCHDecode CRC input")
            if lmax == 64:
                continue
            check(np.array_equal(payload, record[:gf.MIB_BITS]) and np.array_equal(sfn_low, record[24:28])
                  and int(hrf_out) == hrf, f"{name} nrBCHDecode MIB differs from the record bits")
            decoded += 1
    check(decoded >= count // 2, f"nrBCHDecode checked the MIB of only {decoded} decodes")
    lows = sum(1 for f in frames if f["snr"] < gf.PBCH_LOW_SNR)
    fails = sum(1 for f in frames if f["reference"] != "ok")
    check(0 < lows < count // 2 and fails < count // 2, f"pbch set has {lows} low-SNR frames, {fails} py3gpp fails")


def main():
    rng = np.random.default_rng(2024)
    for test in (test_reliability, test_subblock, test_n_selection, test_modes, test_freeze):
        test()
    for test in (test_crc, test_encode_512, test_repetition, test_noiseless, test_channel,
                 test_frames, test_reference, test_list_decoder):
        test(rng)
    for test in (test_uci_ranking, test_uci_n_selection, test_uci_limits, test_uci_structure,
                 test_uci_interleaver, test_uci_sets):
        test()
    for test in (test_uci_crc, test_uci_encode, test_uci_rate_match, test_uci_segments,
                 test_uci_pc_rule, test_uci_noiseless, test_uci_list_decoder):
        test(rng)
    test_cases()
    test_pbch_pattern()
    test_pbch_set()
    print(f"test_polar: {'FAIL' if failures else 'PASS'} ({checks} checks, {len(failures)} failures)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
