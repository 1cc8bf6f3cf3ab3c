#!/usr/bin/env bash
# Builds and runs the tests of one testbench folder; prints one PASS or FAIL line a run.
set -u
dir=$(cd "$1" && pwd)
name=$(basename "$dir")
root=$(cd "$(dirname "$0")/.." && pwd)
# File lists name paths from the tree's root
cd "$root"
out=$root/build/test/$name
mkdir -p "$out"
status=0

[ -f "$dir/builds.txt" ] && [ -f "$dir/runs.txt" ] || { echo "FAIL $name: builds.txt or runs.txt missing"; exit 1; }

while read -r variant args; do
  case "$variant" in ""|\#*) continue ;; esac
  obj=$out/$variant
  rm -f "$obj/sim"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -O2 --build-jobs 2 \
      -CFLAGS -O1 -I"$root/rtl/common" -I"$root/dv/common" \
      -f "$root/rtl/common.f" -f "$dir/files.f" --top-module "tb_$name" \
      --Mdir "$obj" -o sim $args >"$obj.build.log" 2>&1; then
    echo "FAIL $name/$variant: build (see build/test/$name/$variant.build.log)"
    status=1
    continue
  fi
done < "$dir/builds.txt"

while read -r variant run plusargs; do
  case "$variant" in ""|\#*) continue ;; esac
  log=$out/$variant.$run.log
  if [ ! -x "$out/$variant/sim" ]; then
    echo "FAIL $name/$run: no build"
    status=1
    continue
  fi
  # shellcheck disable=SC2086
  (cd "$root" && timeout 600 "$out/$variant/sim" +verilator+rand+reset+2 $plusargs) >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -qE "TEST FAILED|%Error|Assertion failed" "$log"; then
    echo "PASS $name/$run"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $name/$run (wall-clock timeout, see build/test/$name/$variant.$run.log)"
    status=1
  else
    echo "FAIL $name/$run (exit $rc, see build/test/$name/$variant.$run.log)"
    status=1
  fi
done < "$dir/runs.txt"
exit $status
