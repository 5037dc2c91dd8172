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
libs=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM

test -f "${netlist}" || { echo "netlist_test: ${netlist} is missing"; exit 1; }
mkdir -p "${work}"

# ============================================================================
# Gate view
# ============================================================================

# Verilator does not read the cell models' UDP tables, so Yosys builds the
# cells from their Liberty functions and flattens them into chf_top. The
# macros stay instances and take the project's models.
cell_libs=()
for group in AO INVBUF OA SIMPLE SEQ; do
  found=("${libs}"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*)
  test -f "${found[0]}" || { echo "netlist_test: no ${group} Liberty file in ${libs}"; exit 1; }
  cell_libs+=("${found[0]}")
done
mapfile -t macros < <("${root}/syn/files.sh" "${root}/rtl/macros.f")
macro_libs=()
for model in "${macros[@]}"; do
  macro_libs+=("${libs}/$(basename "${model}" .sv).lib")
done

yosys -q -l "${work}/gates.log" -p "
  read_liberty -ignore_miss_func ${cell_libs[*]}
  read_liberty -lib ${macro_libs[*]}
  read_verilog ${netlist}
  hierarchy -check -top chf_top
  flatten
  opt_clean
  write_verilog -noattr ${work}/chf_top_gates.v"

# ============================================================================
# Build and run
# ============================================================================

# The step probe binds to RTL signals, so the bench is built without it
benches=()
while read -r file; do
  case ${file} in
    */chf_probe.sv) ;;
    *) benches+=("${file}") ;;
  esac
done < <("${root}/syn/files.sh" "${root}/dv/top/files.f")

cd "${root}"
verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
  -CFLAGS -O1 -j "${jobs}" --Mdir "${work}/obj" --top-module tb_chf_top -o tb_chf_top \
  +define+CHF_BUILD_LAYOUT +incdir+dv/tb rtl/chf_pkg.sv "${macros[@]}" \
  "${work}/chf_top_gates.v" "${benches[@]}" > "${work}/compile.log" 2>&1 ||
  { tail -n 20 "${work}/compile.log"; echo "netlist_test: compile failed"; exit 1; }

status=0
"${work}/obj/tb_chf_top" +verilator+rand+reset+2 "+verilator+seed+${seed}" "+seed=${seed}" \
  "+test=${test}" > "${work}/${test}.log" 2>&1 || status=$?
tail -n 5 "${work}/${test}.log"
if [ "${status}" -ne 0 ] || grep -qE "TEST FAILED|%Error|%Fatal" "${work}/${test}.log" ||
  ! grep -qx "TEST PASSED" "${work}/${test}.log"; then
  echo "netlist_test: ${test} failed on the netlist, see ${work}/${test}.log"
  exit 1
fi
echo "netlist_test: ${test} passed on the netlist"
