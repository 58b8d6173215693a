#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# ref_decode.py : py3gpp nrPolarDecode block errors on a frame file
# ----------------------------------------------------------------------------

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ksc_polar as kp  # noqa: E402


def main():
    parser = argparse.ArgumentParser(
        description="Decode the DCI frames of a frame file with py3gpp nrPolarDecode.")
    parser.add_argument("frames")
    parser.add_argument("--out", help="per-frame results: index, then ok, error or skip")
    args = parser.parse_args()

    try:
        frames = kp.parse_frames(args.frames)
    except (OSError, ValueError) as error:
        print(f"ref_decode: cannot read {args.frames}: {error}")
        return 2

    results = [(frame.index, kp.py3gpp_status(frame)) for frame in frames if frame.kind == "dci"]

    if args.out:
        with open(args.out, "w") as handle:
            handle.write(f"# py3gpp nrPolarDecode (successive cancellation) on {args.frames}\n")
            handle.writelines(f"{index} {status}\n" for index, status in results)

    counts = {status: sum(1 for _, s in results if s == status) for status in ("ok", "error", "skip")}
    print(f"ref_decode: {args.frames}: {len(results)} DCI frames, "
          f"{counts['ok'] + counts['error']} decoded, {counts['error']} block errors, "
          f"{counts['skip']} skipped (N < 512 or rate-matching freeze)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
