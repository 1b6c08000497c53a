#!/usr/bin/env bash
# Proves mutant M23 equivalent to tn_setup_core with eqy
# Usage: m23_eqy.sh BUILD_DIR
set -euo pipefail
build=$1
root=$(cd "$(dirname "$0")/../.." && pwd)

rm -rf "$build/m23"
mkdir -p "$build/m23/mutant"
cp -r "$root/rtl" "$build/m23/"
# same row and line lookup as run.sh
line=$(awk -F'\t' '$1 == "M23" { print $4 }' "$root/dv/mutants/mutants.tsv")
sed "${line}s/phase < NPHASE/phase <= NPHASE/" \
  "$root/rtl/tn_setup_core.v" >"$build/m23/mutant/tn_setup_core.v"

# the mutant must differ in exactly one line
[ "$(diff "$root/rtl/tn_setup_core.v" "$build/m23/mutant/tn_setup_core.v" | grep -c '^>')" -eq 1 ]

cp "$root/dv/mutants/m23_setup_core.eqy" "$build/m23/"
cd "$build/m23"
# an undecided proof fails, so the run is cut off at half an hour
timeout 1800 eqy -j 2 -f m23_setup_core.eqy
