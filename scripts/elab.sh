#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys elaboration checks of one build
# ============================================================================

set -euo pipefail
cd "$(dirname "$0")/.."

build=${1:?usage: scripts/elab.sh <build>}
flist=rtl/chf_${build}.f
out=build/elab/${build}

if [[ ! -f ${flist} ]]; then
  echo "elab: ${flist} is missing" >&2
  exit 1
fi
mkdir -p "${out}"

# Macro models are simulation only, so their instances become black boxes
blackboxes=()
while read -r model; do
  [[ -n ${model} ]] && blackboxes+=(--blackboxed-module "$(basename "${model}" .sv)")
done < <(grep -v '^\s*#' rtl/macros.f)

# abc inside Yosys can hang with a long TMPDIR
export TMPDIR=/tmp

if ! yosys -l "${out}/yosys.log" -p "
  read_slang -D SYNTHESIS ${blackboxes[*]} -f ${flist} --top chf_top
  hierarchy -check -top chf_top
  proc
  flatten
  tee -q -o ${out}/latches.txt dump t:\$*latch* t:\$sr t:\$_DLATCH* t:\$_SR*
  select -assert-none t:\$*latch* t:\$sr t:\$_DLATCH* t:\$_SR*
  check -assert
  write_json ${out}/chf_top.json
" > /dev/null; then
  grep -E -A6 '^ERROR|error:|^Warning' "${out}/yosys.log" | head -60 >&2
  grep -h 'attribute .src' "${out}/latches.txt" 2> /dev/null | sed 's/^ */latch at /' >&2
  echo "elab ${build}: failed, see ${out}/yosys.log" >&2
  exit 1
fi

python3 scripts/undriven.py "${out}/chf_top.json"
echo "elab ${build}: no latch, loop, undriven or multiply driven net"
