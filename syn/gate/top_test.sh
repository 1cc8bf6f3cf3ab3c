#!/usr/bin/env bash
# Usage: top_test.sh <out folder> <BUILD> <run of dv/unit/toe/runs.txt> <design files...>
set -u
out=$1
build=$2
run=$3
shift 3
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
mkdir -p "$out"

plusargs=$(awk -v run="$run" '$2 == run { $1 = ""; $2 = ""; print; found = 1 } END { exit !found }' \
  dv/unit/toe/runs.txt) || { echo "FAIL gate-top: no run $run in dv/unit/toe/runs.txt"; exit 1; }

# FILE LIST
# The packages of the RTL, then the design files given, then the testbench
# without its RTL file list.
expand() {
  local word path
  while read -r word path; do
    if [ "$word" = -f ]; then expand <"$path"; elif [ -n "$word" ]; then echo "$word"; fi
  done
}
{
  echo "+incdir+dv/unit/toe"
  expand <rtl/flt_toe.f | awk '!seen[$0]++' | xargs grep -l -E '^[[:space:]]*package[[:space:]]'
  printf '%s\n' "$@"
  grep -v -x -e '-f rtl/flt_toe.f' -e '+incdir+dv/unit/toe' dv/unit/toe/files.f
} >"$out/files.f"

# Every unit netlist is verilated on its own, to keep the peak memory of one
# Verilator process near that of the largest unit
: >"$out/hier.vlt"
echo '`verilator_config' >>"$out/hier.vlt"
for module in $(grep -h -o -E '^module flt_gate_[a-z0-9_]+' "$@" 2>/dev/null | awk '{ print $2 }' | grep -v probe); do
  echo "hier_block -module \"$module\"" >>"$out/hier.vlt"
done

# BUILD
# Everything compiles at -O0. A gate netlist is one long straight-line
# evaluation, and gcc takes far longer and far more memory on it at -O1.
rm -rf "$out/obj"
start=$SECONDS
if ! verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
    --x-assign unique --x-initial unique --hierarchical --build --build-jobs "${GATE_BUILD_JOBS:-2}" \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    -Irtl/common -Idv/common -f "$out/files.f" "$out/hier.vlt" --top-module tb_toe -GBUILD="$build" \
    --Mdir "$out/obj" -o sim >"$out/build.log" 2>&1; then
  echo "FAIL gate-top: the Verilator build stopped, see $out/build.log"
  exit 1
fi
echo "built in $((SECONDS - start)) s"

# RUN
# A gate-level run takes far longer than the same run on the RTL, so the limit
# is hours, not the twenty minutes of the test target
log=$out/$run.log
# shellcheck disable=SC2086
# The given plusargs come first, so they override the run's own
timeout "${GATE_TOP_LIMIT:-14400}" "$out/obj/sim" +verilator+rand+reset+2 +pcap_prefix="$out/$run." \
  ${GATE_TOP_PLUSARGS:-} $plusargs >"$log" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -qE "TEST FAILED|%Error|Assertion failed" "$log"; then
  echo "PASS gate-top: $run with BUILD=$build"
  exit 0
fi
[ $rc -eq 124 ] && echo "FAIL gate-top: $run with BUILD=$build stopped after ${GATE_TOP_LIMIT:-14400} s"
echo "FAIL gate-top: $run with BUILD=$build (exit $rc, see $log)"
exit 1
