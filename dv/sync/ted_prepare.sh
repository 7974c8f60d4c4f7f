#!/bin/sh
# Generator runs and head correlations for the timing detector test: ted_prepare.sh MODEL_DIR RUN_DIR
set -e
model=$1
run=$2
common="--rate sym --phases const --phase-count 1 --lead 1234 --bits 16 --rms 4096 --seed 61"

# case, reference lag, kind (0 S-curve, 1 bias, 2 noise), SNR in dB, generator options
cases='0 0 0 40 --frames 16 --timing 0.5
1 0 0 40 --frames 16 --timing 0.4
2 0 0 40 --frames 16 --timing 0.3
3 0 0 40 --frames 16 --timing 0.2
4 0 0 40 --frames 16 --timing 0.1
5 0 0 40 --frames 16 --timing 0.05
6 0 0 40 --frames 16 --timing 0
7 -1 0 40 --frames 16 --timing 0.95
8 -1 0 40 --frames 16 --timing 0.9
9 -1 0 40 --frames 16 --timing 0.8
10 -1 0 40 --frames 16 --timing 0.7
11 -1 0 40 --frames 16 --timing 0.6
12 -1 0 40 --frames 16 --timing 0.5
13 0 1 40 --frames 16 --timing 0
14 0 1 40 --frames 16 --timing 0 --paths 0:0:0,1.5:-6:0
15 0 2 20 --frames 64 --timing 0
16 0 2 10 --frames 64 --timing 0'

mkdir -p "$run"
echo "# case lag kind snr_db" >"$run/ted_cases.txt"
echo "$cases" | while read -r id lag kind snr options; do
  echo "$id $lag $kind $snr" >>"$run/ted_cases.txt"
  mkdir -p "$run/c$id/gen"
  # shellcheck disable=SC2086
  "$model/hfs_gen" --out "$run/c$id/gen" $common --snr "$snr" $options >"$run/c$id/gen.log" 2>&1
done
"$model/hfs_check" ted_vectors "$run"
