#!/usr/bin/env bash
set -uo pipefail

build_root=build/test
known_list=dv/known_failures.txt
test_timeout=${TEST_TIMEOUT:-3600}

run_one() {
  local name=$1
  local dir=$build_root/$name
  local log=$dir/run.log
  local status=$dir/status
  mkdir -p "$dir"
  rm -f "$status"
  : >"$log"

  local base=${name%%.*}
  if [ "$base" != "$name" ]; then
    run_variant "$name" "$base"
    return 0
  fi

  local scripts
  mapfile -t scripts < <(find dv -name "test_$name.py" | sort)
  if [ "${#scripts[@]}" -eq 1 ]; then
    timeout "$test_timeout" python3 "${scripts[0]}" >>"$log" 2>&1
    finish "$?" "$log" "$status"
    return 0
  fi

  local files
  mapfile -t files < <(find dv -name "tb_$name.sv" | sort)
  if [ "${#files[@]}" -ne 1 ]; then
    echo "FAIL ${#files[@]} files named tb_$name.sv" >"$status"
    return 0
  fi
  local tb=${files[0]}
  local tb_dir
  tb_dir=$(dirname "$tb")

  # plusargs from tb_NAME.args, comment lines skipped
  local args=()
  if [ -f "$tb_dir/tb_$name.args" ]; then
    read -r -a args < <(grep -v '^\s*#' "$tb_dir/tb_$name.args" | tr '\n' ' ')
  fi

  if command -v ccache >/dev/null; then
    export OBJCACHE=ccache
  fi

  # split output and -O1 keep the C++ build of the large units to about a minute
  if ! verilator --binary --timing --assert -Wno-fatal \
    --x-assign unique --x-initial unique -O2 \
    --output-split 4000 --output-split-cfuncs 4000 -CFLAGS -O1 -j "${BUILD_JOBS:-2}" \
    -f rtl/rkb.f -f dv/dv.f "$tb" --top-module "tb_$name" \
    "+incdir+$tb_dir" +incdir+dv/common -Mdir "$dir" >>"$log" 2>&1; then
    echo "FAIL build failed" >"$status"
    return 0
  fi

  timeout "$test_timeout" "$dir/Vtb_$name" +verilator+rand+reset+2 +verilator+seed+1 \
    "${args[@]}" >>"$log" 2>&1
  finish "$?" "$log" "$status"
}

run_variant() {
  local name=$1 base=$2
  local dir=$build_root/$name
  local log=$dir/run.log
  local status=$dir/status
  local binary=$build_root/$base/Vtb_$base
  mkdir -p "$dir"
  : >"$log"
  local files
  mapfile -t files < <(find dv -name "tb_$name.args" | sort)
  if [ "${#files[@]}" -ne 1 ] || [ ! -x "$binary" ]; then
    echo "FAIL no binary of tb_$base or no single tb_$name.args" >"$status"
    return 0
  fi
  local args=()
  read -r -a args < <(grep -v '^\s*#' "${files[0]}" | tr '\n' ' ')
  timeout "$test_timeout" "$binary" +verilator+rand+reset+2 +verilator+seed+1 \
    "${args[@]}" >>"$log" 2>&1
  finish "$?" "$log" "$status"
}

finish() {
  local code=$1 log=$2 status=$3
  if [ "$code" -eq 124 ]; then
    echo "FAIL timed out after ${test_timeout} s" >"$status"
  elif [ "$code" -ne 0 ]; then
    echo "FAIL exit code $code" >"$status"
  elif ! grep -q "TEST PASSED" "$log"; then
    echo "FAIL no TEST PASSED line" >"$status"
  else
    echo "PASS" >"$status"
  fi
}

report() {
  declare -A known=()
  if [ -f "$known_list" ]; then
    while read -r name reason; do
      [[ -z "$name" || "$name" == \#* ]] && continue
      known[$name]=${reason:-no reason given}
    done <"$known_list"
  fi

  local passed=0 failed=0 known_names=()
  printf '%-32s %-22s %s\n' "test" "result" "detail"
  for name in "$@"; do
    local line result detail
    line=$(cat "$build_root/$name/status" 2>/dev/null || echo "FAIL no status written")
    result=${line%% *}
    detail=${line#"$result"}
    detail=${detail# }
    if [ -n "${known[$name]+set}" ]; then
      if [ "$result" = PASS ]; then
        result="known failure passed"
        detail="passes now, remove it from $known_list"
        passed=$((passed + 1))
      else
        result="known failure"
        detail=${known[$name]}
        known_names+=("$name")
      fi
      unset "known[$name]"
    elif [ "$result" = PASS ]; then
      result=passed
      detail=""
      passed=$((passed + 1))
    else
      result=failed
      detail="$detail, see $build_root/$name/run.log"
      failed=$((failed + 1))
    fi
    printf '%-32s %-22s %s\n' "$name" "$result" "$detail"
  done

  for name in "${!known[@]}"; do
    echo "note: $known_list lists $name, which is not a test"
  done
  local found=$#
  if [ "$found" -eq 0 ]; then
    echo "no test found under dv/"
  fi

  echo
  if [ "${#known_names[@]}" -gt 0 ]; then
    echo "${#known_names[@]} known failures: ${known_names[*]}"
  else
    echo "0 known failures"
  fi
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ] && [ "$found" -gt 0 ]
}

case ${1:-} in
  run) run_one "$2" ;;
  report)
    shift
    report "$@"
    ;;
  *)
    echo "usage: $0 run NAME | report NAME..." >&2
    exit 2
    ;;
esac
