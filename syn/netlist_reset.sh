#!/usr/bin/env bash
# ============================================================================
# netlist_reset.sh : Icarus reset check of the chf_top netlist
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
netlist=${1:?usage: syn/netlist_reset.sh <netlist> <work folder>}
work=${2:?usage: syn/netlist_reset.sh <netlist> <work folder>}
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell

for file in "${netlist}" "${cells}/empty.v"; do
  test -f "${file}" || { echo "netlist_reset: ${file} is missing"; exit 1; }
done
mkdir -p "${work}"

# Port view
yosys -q -l "${work}/ports.log" -p "
  read_slang -D CHF_BUILD_LAYOUT ${root}/rtl/chf_pkg.sv ${root}/syn/netlist/chf_netlist_ports.sv \
    --top chf_netlist_ports
  proc
  opt_clean
  write_verilog -noattr ${work}/ports.v"

# Port widths of both views must agree
width() {
  local found
  found=$(sed -nE "s/^ *(input|output) \[([0-9]+):0\] $2;/\2/p" "$1" | head -n 1)
  test -n "${found}" || { echo "netlist_reset: no port $2 in $1" >&2; exit 1; }
  echo $((found + 1))
}
defines=()
for port in axil_req:axil_req_i:axil_req_o axil_resp:axil_resp_o:axil_resp_i \
  axi_req:axi_req_o:axi_req_i axi_resp:axi_resp_i:axi_resp_o; do
  IFS=: read -r name top_port view_port <<< "${port}"
  top_width=$(width "${netlist}" "${top_port}")
  view_width=$(width "${work}/ports.v" "${view_port}")
  if [ "${top_width}" != "${view_width}" ]; then
    echo "netlist_reset: ${top_port} is ${top_width} bits in the netlist, ${view_width} in chf_pkg"
    exit 1
  fi
  defines+=("-D${name^^}_W=${top_width}")
done

# Cell and macro models are read where they lie
mapfile -t macros < <("${root}/syn/files.sh" "${root}/rtl/macros.f")
rm -f "${work}/reset.vvp"
iverilog -g2012 -o "${work}/reset.vvp" "${defines[@]}" -s chf_netlist_tb \
  "${root}/syn/netlist/chf_netlist_tb.v" "${work}/ports.v" "${netlist}" \
  "${cells}"/*RVT*.v "${cells}/empty.v" "${macros[@]}" 2>&1 |
  { grep -v "sorry: ifnone with an edge-sensitive path" || true; } | tee "${work}/compile.log"
test -f "${work}/reset.vvp" || { echo "netlist_reset: compile failed"; exit 1; }

vvp -n "${work}/reset.vvp" | tee "${work}/reset.log"
grep -q '^PASS:' "${work}/reset.log"
