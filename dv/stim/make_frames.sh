#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# make_frames.sh : bulk stimulus generated at test time
# ----------------------------------------------------------------------------
set -euo pipefail
out=$1
py=${PYTHON:-python3}
mkdir -p "$out"
"$py" dv/unit/front/gen_rr_vectors.py "$out/rr_vectors.txt"
"$py" dv/unit/codebuild/code_build_expect.py --out "$out/code_build_expect.txt"
"$py" dv/unit/core/core_frames.py clean 1 6 >"$out/core_clean.txt"
"$py" dv/unit/core/core_frames.py awgn 2 16 >"$out/core_awgn.txt"
"$py" dv/unit/core/core_frames.py noise 3 12 >"$out/core_noise.txt"
"$py" dv/unit/core/core_frames.py pbch 4 4 >"$out/core_pbch.txt"
"$py" dv/unit/core/core_frames.py small 5 8 >"$out/core_small.txt"
"$py" dv/unit/core/core_frames.py shorten 8 14 >"$out/core_shorten.txt"
"$py" dv/unit/pbch/gen_pbch_vectors.py "$out/pbch_vectors.txt"
"$py" dv/unit/core/core_frames.py gate 7 40 >"$out/core_gate.txt"
for set in uci_n uci_pc uci_sizes uci_modes uci_awgn uci_noise; do
  "$py" dv/stim/gen_frames.py --set "$set" --out "$out/$set.txt"
done
