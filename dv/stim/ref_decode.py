#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# ref_decode.py : py3gpp nrPolarDecode block errors on a frame file
# ----------------------------------------------------------------------------

import argparse
import os
import sys
from functools import lru_cache

import numpy as np
from py3gpp import nrPolarDecode
from py3gpp.helper import generate_5g_ranking

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ksc_polar as kp  # noqa: E402
from snr_scan import UciListDecoder  # noqa: E402


# ============================================================================
# UCI segments
# ============================================================================

# nrPolarDecode takes nmax 9 or 10 and freezes all but the K most reliable positions, so it
# decodes a segment only at N = 512 or 1,024, without parity-check bits and where rate matching
# freezes no position of that set
@lru_cache(maxsize=None)
def uci_code(a, e):
    code = kp.uci_construction(a, e)
    applies = (not code.n_pc and code.n_log in (9, 10) and
               np.array_equal(np.sort(generate_5g_ranking(code.k, code.n)[1]), code.info))
    return code, applies


def uci_reference(code, llr):
    rec = kp.uci_rate_recover(code, llr)
    decoded = nrPolarDecode(rec, code.k, code.e, 8, nmax=code.n_log, iil=False, CRClen=code.l_crc)
    return np.asarray(decoded, dtype=int)


def uci_status(frame):
    code, applies = uci_code(frame.a, frame.e)
    if not applies:
        return "skip"
    decoded = uci_reference(code, frame.llr)
    return "ok" if np.array_equal(decoded, kp.uci_c_bits(code, frame.payload)) else "error"


# ============================================================================
# UCI accuracy classes
# ============================================================================

# A and E_UCI of frame i as the top-level testbench's uci_class_frame gives them
def uci_class_frame(name, index):
    if name == "pc":
        return 12 + index % 8, 200 if (index // 8) % 2 == 0 else 224
    if name == "mid":
        a = 20 + (index * 149) % 340
        rate = (2, 3, 9)[index % 3]
        return a, (9 * a + 1) // 2 if rate == 9 else rate * a
    a = 360 + (index * 431) % 1347
    return a, 2 * a if index % 2 == 0 else 3 * a


# One UCI of a class at Es/N0 = Eb/N0 + 10 log10(A / E_UCI), where nrPolarDecode applies: block
# errors of nrPolarDecode and of the floating-point L = 8 decoder on the same soft bits. Both
# segments of a UCI share one code.
def uci_class_outcome(name, index, eb_n0, seed):
    rng = np.random.default_rng([seed, index])
    a, e_uci = uci_class_frame(name, index)
    segments, e_r = kp.uci_segments(rng.integers(0, 2, a), e_uci)
    code, applies = uci_code(len(segments[0]), e_r)
    if not applies:
        return a, e_uci, code.n, None
    snr = eb_n0 + 10.0 * np.log10(a / e_uci)
    frames = [kp.uci_frame(len(bits), e_r, index, snr, rng, payload=bits) for bits in segments]
    truth = np.stack([kp.uci_c_bits(code, frame.payload) for frame in frames])
    decoded, found = UciListDecoder(code).decode(np.stack([frame.llr for frame in frames]))
    list_error = bool(np.any(~found) or np.any(decoded != truth))
    reference = np.stack([uci_reference(code, frame.llr) for frame in frames])
    return a, e_uci, code.n, (bool(np.any(reference != truth)), list_error)


def run_class(args):
    decoded = at_1024 = sc_errors = list_errors = 0
    lines = []
    for index in range(args.count):
        a, e_uci, n, errors = uci_class_outcome(args.uci_class, index, args.ebn0, args.seed)
        status = "skip" if errors is None else ("error" if errors[0] else "ok")
        lines.append(f"{index} {status} {a} {e_uci} {n}\n")
        if errors is None:
            continue
        decoded += 1
        at_1024 += n == 1024
        sc_errors += errors[0]
        list_errors += errors[1]
    if args.out:
        with open(args.out, "w") as handle:
            handle.write(f"# py3gpp nrPolarDecode on UCI class {args.uci_class} at Eb/N0 "
                         f"{args.ebn0} dB, seed {args.seed}: index, status, A, E_UCI, N\n")
            handle.writelines(lines)
    print(f"ref_decode: UCI class {args.uci_class}, Eb/N0 {args.ebn0:.2f} dB, seed {args.seed}, "
          f"{args.count} UCIs: nrPolarDecode decoded {decoded} ({at_1024} at N = 1024) with "
          f"{sc_errors} block errors, the floating-point L = 8 decoder {list_errors} on the same "
          f"UCIs. {args.count - decoded} skipped (N < 512, parity-check bits or rate-matching freeze)")
    return 0


# ============================================================================
# Frame files
# ============================================================================

def run_file(args):
    try:
        frames = kp.parse_frames(args.frames)
    except (OSError, ValueError) as error:
        print(f"ref_decode: cannot read {args.frames}: {error}")
        return 2

    results = [(frame.index, kp.py3gpp_status(frame)) for frame in frames if frame.kind == "dci"]
    uci = [(frame.index, uci_status(frame)) for frame in frames if frame.kind == "uci"]

    if args.out:
        with open(args.out, "w") as handle:
            handle.write(f"# py3gpp nrPolarDecode (successive cancellation) on {args.frames}\n")
            handle.writelines(f"{index} {status}\n" for index, status in results + uci)

    parts = [("DCI frames", results, "N < 512 or rate-matching freeze"),
             ("UCI segments", uci, "N < 512, parity-check bits or rate-matching freeze")]
    for name, items, reason in parts:
        if not items and (name == "UCI segments" or uci):
            continue
        counts = {status: sum(1 for _, s in items if s == status) for status in ("ok", "error", "skip")}
        print(f"ref_decode: {args.frames}: {len(items)} {name}, "
              f"{counts['ok'] + counts['error']} decoded, {counts['error']} block errors, "
              f"{counts['skip']} skipped ({reason})")
    return 0


def main():
    parser = argparse.ArgumentParser(
        description="Decode DCI and UCI frames with py3gpp nrPolarDecode.")
    parser.add_argument("frames", nargs="?")
    parser.add_argument("--out", help="per-frame results: index, then ok, error or skip")
    parser.add_argument("--uci-class", choices=("pc", "mid", "seg"),
                        help="draw the UCIs of this accuracy class instead of reading a file")
    parser.add_argument("--ebn0", type=float, default=2.5)
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if (args.frames is None) == (args.uci_class is None):
        parser.error("give a frame file or --uci-class")
    return run_class(args) if args.uci_class else run_file(args)


if __name__ == "__main__":
    sys.exit(main())
