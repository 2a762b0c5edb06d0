#!/usr/bin/env bash
# Build the C reference model alone and run its self-check: golay code, pilot block,
# matched-filter sets, floating-point receiver timing error and BER against theory.
# usage: model_check.sh BUILD_DIR [SYMBOLS]
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/model}
mkdir -p "$out"
gcc -O2 -Wall -Wextra -o "$out/model_check" "$root"/dv/model/rdm_model_check.c \
  "$root"/dv/model/rdm_frame.c "$root"/dv/model/rdm_chan.c "$root"/dv/model/rdm_rx_float.c "$root"/dv/model/rdm_demap.c \
  "$root"/dv/model/rdm_eq.c "$root"/dv/model/rdm_track.c -lm
"$out/model_check" "${2:-200000}" "$root"
