#!/usr/bin/env bash
# ============================================================================
# formal.sh : SymbiYosys proofs of the formal build
# ============================================================================

set -uo pipefail
cd "$(dirname "$0")/.."

jobs=${JOBS:-4}
out=build/formal
mkdir -p "${out}"

if ! command -v sby > /dev/null; then
  echo "formal: sby is not on PATH" >&2
  exit 1
fi

# Jobs named on the command line run alone, every job otherwise
if (($# > 0)); then
  proofs=("$@")
  for name in "${proofs[@]}"; do
    if [[ ! -f formal/${name}.sby ]]; then
      echo "formal: formal/${name}.sby is missing" >&2
      exit 1
    fi
  done
else
  mapfile -t proofs < <(cd formal && ls ./*.sby | sed 's|^\./||; s|\.sby$||')
fi
if ((${#proofs[@]} == 0)); then
  echo "formal: no sby file in formal/" >&2
  exit 1
fi

# abc inside Yosys can hang with a long TMPDIR
export TMPDIR=/tmp

run_one() {
  local name=$1 start
  start=$(date +%s)
  (cd formal && sby -f "${name}.sby" -d "../${out}/${name}" > "../${out}/${name}.log" 2>&1)
  echo "$(($(date +%s) - start))" > "${out}/${name}.seconds"
}
export -f run_one
export out

printf '%s\n' "${proofs[@]}" | xargs -P "${jobs}" -I{} bash -c 'run_one {}'

# A proof passes only on the PASS status that sby writes at its end
failed=0
for name in "${proofs[@]}"; do
  status=$(cut -d' ' -f1 "${out}/${name}/status" 2> /dev/null || echo MISSING)
  seconds=$(cat "${out}/${name}.seconds" 2> /dev/null || echo "?")
  printf '%-16s %-8s %5s s\n' "${name}" "${status}" "${seconds}"
  if [[ ${status} != PASS ]]; then
    failed=$((failed + 1))
    grep -E 'failed assertion|ERROR|Unreached|unknown' "${out}/${name}.log" | head -8 >&2
  fi
done

echo "formal: $((${#proofs[@]} - failed)) passed, ${failed} failed"
((failed == 0))
