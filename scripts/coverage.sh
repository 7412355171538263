#!/usr/bin/env bash
set -uo pipefail

build_root=build/test
out=build/coverage

if [ "$#" -eq 0 ]; then
  echo "coverage: no test given"
  exit 1
fi
rm -rf "$out"
mkdir -p "$out"

# rerun only the tests that never ran or ran before their binary was rebuilt
missing=()
targets=()
for name in "$@"; do
  status_file=$build_root/$name/status
  if [ ! -f "$status_file" ] || [ "$status_file" -ot "$build_root/${name%%.*}/Vtb_${name%%.*}" ]; then
    missing+=("$name")
    targets+=("$status_file")
  fi
done
if [ "${#missing[@]}" -gt 0 ]; then
  echo "coverage: running ${#missing[@]} tests without data: ${missing[*]}"
  REUSE_BUILD=1 "${MAKE:-make}" --no-print-directory -k -j"${JOBS:-$(nproc)}" \
    "${targets[@]}" >"$out/runs.log" 2>&1 || true
fi

# a known failure ending at $fatal still writes its data and is merged, other failed runs
# are left to make test
declare -A known=()
while read -r name _; do
  [[ -z "$name" || "$name" == \#* ]] || known[$name]=1
done < <(cat dv/known_failures.txt 2>/dev/null)
status=0
data=()
: >"$out/runs.txt"
for name in "$@"; do
  line=$(cat "$build_root/$name/status" 2>/dev/null || echo "FAIL no status written")
  file=$build_root/$name/coverage.dat
  if [ "$line" = PASS ] && [ -f "$file" ]; then
    data+=("$file")
    echo "$name merged" >>"$out/runs.txt"
  elif [ -n "${known[$name]+set}" ] && [ "$line" != PASS ] && [ -f "$file" ]; then
    data+=("$file")
    echo "$name merged, known failure, $line" >>"$out/runs.txt"
  elif [ "$line" = PASS ]; then
    echo "$name passed without writing $file" >>"$out/runs.txt"
    echo "coverage: $name passed without writing $file"
    status=1
  else
    echo "$name not merged, $line" >>"$out/runs.txt"
  fi
done
if [ "${#data[@]}" -eq 0 ]; then
  echo "coverage: no coverage data written"
  exit 1
fi

if ! verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1; then
  echo "coverage: verilator_coverage failed, see $out/merge.log"
  exit 1
fi

python3 scripts/coverage_report.py "$out/merged.dat" "$out/runs.txt" "$out/report.txt" || status=1
exit "$status"
