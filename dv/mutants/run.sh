#!/usr/bin/env bash
# Runs one mutant from mutants.tsv on a copy of the tree: killed, survived or no-build
# Usage: run.sh ID BUILD_DIR [SCENE...]
# Scenes given after the build folder replace the row's test and run in turn
# until one fails, which names the scene that kills the row.
set -uo pipefail
id=$1
build=$2
shift 2
search=("$@")
root=$(cd "$(dirname "$0")/../.." && pwd)
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { echo "$id: not in table"; exit 2; }
IFS=$'\t' read -r _ unit file line _ _ old new test <<<"$row"
[ ${#search[@]} -gt 0 ] && test=search

work="$build/$id"
rm -rf "$work"
mkdir -p "$work"
(cd "$root" && git ls-files -z rtl dv syn Makefile | xargs -0 cp --parents -t "$work")

# a line that moved is found again by its text; one that is gone ends the row
trim() { sed 's/^[[:space:]]*//;s/[[:space:]]*$//'; }
current=$(sed -n "${line}p" "$work/$file")
if [ "$(echo "$current" | trim)" != "$old" ]; then
  matches=$(awk -v want="$old" '{ t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t); if (t == want) print NR }' "$work/$file")
  if [ "$(echo "$matches" | grep -c .)" -ne 1 ]; then
    echo "$id: gone"
    exit 3
  fi
  line=$matches
  current=$(sed -n "${line}p" "$work/$file")
fi
indent=$(echo "$current" | sed 's/[^[:space:]].*//')
python3 - "$work/$file" "$line" "$indent$new" <<'PY'
import sys
path, number, text = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
lines[number - 1] = text
open(path, "w").write("\n".join(lines))
PY

# The top-level copy is compiled without C++ optimization, which takes about a
# quarter of the time, and one scene runs in seconds either way.
top_flags="VM_USER_CFLAGS=-DVL_TIME_CONTEXT OPT_FAST=-O0 OPT_GLOBAL=-O0"

case $test in
  unit_*)
    target=${test#unit_}
    make -s -C "$work/dv/unit/$target" BUILD="$work/build" build >"$work/build.log" 2>&1 \
      || { echo "$id: no-build"; exit 4; }
    make -s -C "$work/dv/unit/$target" BUILD="$work/build" run >"$work/test.log" 2>&1
    ;;
  search)
    (cd "$work" && MAKEFLAGS=$top_flags python3 dv/run_tests.py "$work/build" --jobs 2 --build-only) \
      >"$work/build.log" 2>&1 || { echo "$id: no-build"; exit 4; }
    for scene in "${search[@]}"; do
      if ! (cd "$work" && python3 dv/run_tests.py "$work/build" --jobs 1 --no-build \
        --scenes "$scene") >>"$work/test.log" 2>&1; then
        grep -qs "timed out after" "$work/build/runs/$scene/sim.log" && continue
        echo "$id: killed by $scene"
        exit 0
      fi
    done
    echo "$id: survived ${search[*]}"
    exit 1
    ;;
  *)
    # the killing scene, run on the top-level simulation built from the copy
    [ -f "$work/dv/tests/cases/$test.py" ] || { echo "$id: no scene $test"; exit 6; }
    (cd "$work" && MAKEFLAGS=$top_flags python3 dv/run_tests.py "$work/build" --jobs 2 --build-only) \
      >"$work/build.log" 2>&1 || { echo "$id: no-build"; exit 4; }
    (cd "$work" && python3 dv/run_tests.py "$work/build" --jobs 1 --no-build --scenes "$test") \
      >"$work/test.log" 2>&1
    ;;
esac
status=$?
# a wall-clock time-out is no kill; the testbench's cycle watchdog is
if grep -qs "timed out after" "$work"/build/runs/*/sim.log; then
  echo "$id: timeout"
  exit 5
fi
if [ $status -ne 0 ]; then
  echo "$id: killed"
  exit 0
fi
echo "$id: survived"
exit 1
