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
from snr_scan import ListDecoder  # noqa: E402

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
    test_cases()
    test_pbch_pattern()
    test_pbch_set()
    print(f"test_polar: {'FAIL' if failures else 'PASS'} ({checks} checks, {len(failures)} failures)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
