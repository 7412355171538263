#!/usr/bin/env bash
set -uo pipefail

out=build/coverage
parallel=${COVERAGE_PARALLEL:-4}
build_jobs=${BUILD_JOBS:-2}
test_timeout=${TEST_TIMEOUT:-1200}
top_selected=${COVERAGE_TOP:-top_focused top_focused.random top_regs top_reset}

build_and_run() {
  local base=$1
  shift
  local dir=$out/$base
  local files tb tb_dir
  mkdir -p "$dir"
  mapfile -t files < <(find dv -name "tb_$base.sv" | sort)
  if [ "${#files[@]}" -ne 1 ]; then
    echo "FAIL ${#files[@]} files named tb_$base.sv" >"$dir/status"
    return 0
  fi
  tb=${files[0]}
  tb_dir=$(dirname "$tb")

  if command -v ccache >/dev/null; then
    export OBJCACHE=ccache
  fi

  # toggle coverage stays off, it multiplies the build time of the lanes
  if ! verilator --binary --timing --assert -Wno-fatal \
    --coverage-line --coverage-user \
    --x-assign unique --x-initial unique -O2 \
    --output-split 4000 --output-split-cfuncs 4000 -CFLAGS -O1 -j "$build_jobs" \
    -f rtl/rkb.f -f dv/dv.f "$tb" --top-module "tb_$base" \
    "+incdir+$tb_dir" +incdir+dv/common -Mdir "$dir/obj" >"$dir/build.log" 2>&1; then
    echo "FAIL build failed, see $dir/build.log" >"$dir/status"
    return 0
  fi

  : >"$dir/status"
  local name args
  for name in "$@"; do
    args=()
    if [ -f "$tb_dir/tb_$name.args" ]; then
      read -r -a args < <(grep -v '^\s*#' "$tb_dir/tb_$name.args" | tr '\n' ' ')
    fi
    timeout "$test_timeout" "$dir/obj/Vtb_$base" +verilator+rand+reset+2 +verilator+seed+1 \
      "+verilator+coverage+file+$out/data/$name.dat" "${args[@]}" >"$out/logs/$name.log" 2>&1
    local code=$?
    if [ "$code" -ne 0 ] || ! grep -q "TEST PASSED" "$out/logs/$name.log"; then
      echo "FAILED $name exit code $code, see $out/logs/$name.log" >>"$dir/status"
    else
      echo "PASS $name" >>"$dir/status"
    fi
  done
}

if [ "${1:-}" = run-one ]; then
  shift
  build_and_run "$@"
  exit 0
fi

rm -rf "$out"
mkdir -p "$out/data" "$out/logs"

# unit tests and their variants, and the chosen top-level tests
declare -A groups=()
for name in "$@"; do
  base=${name%%.*}
  mapfile -t files < <(find dv/unit dv/top -name "tb_$base.sv")
  [ "${#files[@]}" -eq 1 ] || continue
  case ${files[0]} in
    dv/top/*) [[ " $top_selected " == *" $name "* ]] || continue ;;
  esac
  groups[$base]="${groups[$base]:-} $name"
done
if [ "${#groups[@]}" -eq 0 ]; then
  echo "coverage: no test to run"
  exit 1
fi

# top-level builds first, they take longest
for base in "${!groups[@]}"; do
  echo "$base${groups[$base]}"
done | sort -r | awk '{ print ($1 ~ /^top_/ ? 0 : 1), $0 }' | sort -k1,1 -s | cut -d' ' -f2- |
  xargs -P "$parallel" -L 1 "$0" run-one

status=0
for base in $(printf '%s\n' "${!groups[@]}" | sort); do
  cat "$out/$base/status"
done >"$out/runs.txt"
while read -r line; do
  echo "coverage: $line"
  [[ $line == "FAIL "* ]] && status=1
done <"$out/runs.txt"

shopt -s nullglob
data=("$out"/data/*.dat)
if [ "${#data[@]}" -eq 0 ]; then
  echo "coverage: no coverage data written"
  exit 1
fi
if ! verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/logs/merge.log" 2>&1; then
  echo "coverage: verilator_coverage failed, see $out/logs/merge.log"
  exit 1
fi

python3 scripts/coverage_report.py "$out/merged.dat" dv/coverage/exclusions.txt "$out/runs.txt" \
  "$out/report.txt" || status=1
sed "/^not hit/q" "$out/report.txt" 2>/dev/null
exit "$status"
