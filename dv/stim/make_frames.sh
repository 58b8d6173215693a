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
