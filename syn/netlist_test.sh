#!/usr/bin/env bash
# ============================================================================
# netlist_test.sh : one top-level test on the chf_top netlist
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
usage="usage: syn/netlist_test.sh <netlist> <work folder> <test> [seed]"
netlist=${1:?${usage}}
work=${2:?${usage}}
test=${3:?${usage}}
seed=${4:-1}
jobs=${JOBS:-2}
read -r -a units <<< "${CHF_UNITS:?CHF_UNITS must list the unit modules}"
libs=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM

# Wall-clock limits
step_limit=90m
bench_limit=30m
run_limit=60m

fail() {
  echo "netlist_test: $*"
  exit 1
}

test -f "${netlist}" || fail "${netlist} is missing"
test -x /usr/bin/time || fail "/usr/bin/time is missing"
rm -rf "${work}"
mkdir -p "${work}/gates" "${work}/obj"

# Wall time, CPU time and peak memory of every step
times=${work}/times.txt
printf "%-18s %9s %9s %9s\n" step wall_s cpu_s peak_mb > "${times}"
measure() {
  local step=$1 limit=$2 log=$3 status=0
  shift 3
  /usr/bin/time -o "${log}.time" -f "%e %U %S %M" timeout "${limit}" "$@" > "${log}" 2>&1 ||
    status=$?
  tail -n 1 "${log}.time" |
    awk -v step="${step}" '{ printf "%-18s %9.0f %9.0f %9.0f\n", step, $1, $2 + $3, $4 / 1024 }' \
    >> "${times}"
  if [ "${status}" -eq 124 ]; then
    fail "${step} stopped after ${limit}, see ${log}"
  fi
  return "${status}"
}

# ============================================================================
# Cell models and blocks
# ============================================================================

# Verilator does not read the cell models' UDP tables, so the cells are
# built from their Liberty functions. The macros take the project's models.
cell_libs=()
for group in AO INVBUF OA SIMPLE SEQ; do
  found=("${libs}"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*)
  test -f "${found[0]}" || fail "no ${group} Liberty file in ${libs}"
  cell_libs+=("${found[0]}")
done
mapfile -t macros < <("${root}/syn/files.sh" "${root}/rtl/macros.f")
for model in "${macros[@]}"; do
  test -f "${model}" || fail "${model} is missing"
done
cells=${work}/gates/cells.v
measure cells "${step_limit}" "${work}/cells.log" \
  yosys -q -p "read_liberty -ignore_miss_func ${cell_libs[*]}; write_verilog -noattr ${cells}" ||
  { tail -n 20 "${work}/cells.log"; fail "cell models failed"; }
test -s "${cells}" || fail "no cell models written"

# Every module placed by chf_top becomes a block, so a unit whose own
# logic fell under the keep size is covered by its kept sub-modules.
measure split "${step_limit}" "${work}/split.log" \
  python3 "${root}/syn/netlist/chf_netlist_split.py" "${netlist}" "${work}/gates" ||
  { tail -n 20 "${work}/split.log"; fail "netlist split failed"; }
mapfile -t blocks < <(cd "${work}/gates" && awk '{ print $1 ".v" }' blocks.txt | xargs ls -S |
  sed 's/\.v$//')
for unit in "${units[@]}"; do
  instance=u_${unit#chf_}
  awk -v unit="${unit}" -v instance="${instance}" \
    '$1 == unit || index($2, instance ".") == 1 { found = 1 } END { exit !found }' \
    "${work}/gates/blocks.txt" || fail "${unit} has no module in the netlist"
done

# ============================================================================
# Block libraries
# ============================================================================

# Each block is verilated and compiled on its own, largest first, one block
# at a time with its C++ split into many files and compiled JOBS at a time.
# Verilator's --hierarchical is not used because its block runs read the
# bench too, and Verilator refuses --lib-create on sources with delays under
# --timing. The cell models carry no delays, so the blocks need no --timing.
opt_flags=(-CFLAGS -O1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")
split_flags=(--output-split 4000 --output-split-cfuncs 4000)

for block in "${blocks[@]}"; do
  obj=${work}/obj/${block}
  measure "${block}" "${step_limit}" "${obj}.log" \
    verilator --cc --lib-create "${block}" --top-module "${block}" --build \
    --build-jobs "${jobs}" --verilate-jobs "${jobs}" "${split_flags[@]}" "${opt_flags[@]}" \
    -Wno-fatal --x-assign unique --x-initial unique --Mdir "${obj}" \
    "${cells}" "${work}/gates/${block}.v" "${macros[@]}" ||
    { tail -n 20 "${obj}.log"; fail "${block} build failed"; }
  test -f "${obj}/lib${block}.a" || fail "${block} build left no library"
done

block_models=()
block_archives=()
for block in "${blocks[@]}"; do
  block_models+=("${work}/obj/${block}/${block}.sv")
  block_archives+=("${work}/obj/${block}/lib${block}.a")
done

# ============================================================================
# Bench build
# ============================================================================

# The step probe binds to RTL signals, so the bench is built without it
benches=()
while read -r file; do
  case ${file} in
    */chf_probe.sv | */chf_perf_probe.sv) ;;
    *) benches+=("${file}") ;;
  esac
done < <("${root}/syn/files.sh" "${root}/dv/top/files.f")

cd "${root}"
measure bench "${bench_limit}" "${work}/compile.log" \
  verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
  "${opt_flags[@]}" --build-jobs "${jobs}" --Mdir "${work}/obj/tb" \
  --top-module tb_chf_top -o tb_chf_top \
  +define+CHF_BUILD_LAYOUT +incdir+dv/tb rtl/chf_pkg.sv "${macros[@]}" \
  "${cells}" "${work}/gates/chf_top.v" "${block_models[@]}" "${benches[@]}" \
  "${block_archives[@]}" ||
  { tail -n 20 "${work}/compile.log"; fail "bench build failed"; }

# ============================================================================
# Run
# ============================================================================

status=0
measure "${test}" "${run_limit}" "${work}/${test}.log" \
  "${work}/obj/tb/tb_chf_top" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
  "+seed=${seed}" "+test=${test}" || status=$?
tail -n 5 "${work}/${test}.log"
cat "${times}"
if [ "${status}" -ne 0 ] || grep -qE "TEST FAILED|%Error|%Fatal" "${work}/${test}.log" ||
  ! grep -qx "TEST PASSED" "${work}/${test}.log"; then
  fail "${test} seed ${seed} failed on the netlist, see ${work}/${test}.log"
fi
echo "PASS: netlist_test ${test} seed ${seed} on the chf_top netlist"
