#!/usr/bin/env bash
set -uo pipefail

build_root=build/test
known_list=dv/known_failures.txt
times_list=scripts/test_times.txt
test_timeout=${TEST_TIMEOUT:-3600}

# one build serves the plain run and the coverage merge, toggle coverage stays off
# because it multiplies the C++ build time of the lane array
verilator_flags=(
  --cc --exe --main --timing --assert -Wno-fatal
  --x-assign unique --x-initial unique -O2 -Werror-IMPLICIT
  --output-split 4000 --output-split-cfuncs 4000
  --output-groups "${BUILD_GROUPS:-8}"
)
if [ "${TEST_COVERAGE:-1}" != 0 ]; then
  verilator_flags+=(--coverage-line --coverage-user +define+RKB_COVERAGE)
fi

# constructors and initial blocks run once, so the slow files are not optimized
# gcc spends a third of an -O1 compile of the large evaluation files walking aliases for
# redundant loads and dead stores, so those walks are cut short
fast_flags="-O1 --param=sccvn-max-alias-queries-per-access=20 --param=dse-max-alias-queries-per-store=8"
make_flags=("OPT_FAST=$fast_flags" OPT_GLOBAL=-O1 OPT_SLOW=-O0)

# tb_event_seq runs every case in one initial process, which Verilator emits as a single
# function of about 160,000 lines. gcc needs over half an hour for it at -O1 and two
# minutes at -O0, and the bench runs for a second, so it is compiled without optimization.
unoptimized_benches="event_seq"

# the runtime objects of a build depend only on its compile flags, so every build with
# the same flags links one compiled copy, kept under a key of those flags
runtime_root=${RUNTIME_DIR:-$PWD/build/runtime}

share_runtime() {
  local dir=$1 base=$2
  local objects=() commands key store object
  mapfile -t objects < <(awk '/^VM_GLOBAL_(FAST|SLOW) \+=/ { list = 1; next }
    list && NF == 0 { list = 0 } list { print $1 ".o" }' "$dir/Vtb_${base}_classes.mk")
  [ "${#objects[@]}" -gt 0 ] || return 0
  commands=$("${MAKE:-make}" --no-print-directory -s -n -B -C "$dir" -f "Vtb_$base.mk" \
    "${make_flags[@]}" "${objects[@]}") || return 1
  key=$(md5sum <<<"$commands" | cut -c1-16)
  store=$runtime_root/$key
  mkdir -p "$store" || return 1

  # the first build with these flags compiles them while the others wait
  (
    flock 9 || exit 1
    if [ ! -f "$store/complete" ]; then
      "${MAKE:-make}" --no-print-directory -C "$dir" -f "Vtb_$base.mk" "${make_flags[@]}" \
        "${objects[@]}" || exit 1
      for object in "${objects[@]}"; do
        cp "$dir/$object" "$dir/${object%.o}.d" "$store/" || exit 1
      done
      touch "$store/complete"
    fi
  ) 9>"$store.lock" || return 1

  # copies are newer than the generated makefile, so make takes them as built
  for object in "${objects[@]}"; do
    cp "$store/$object" "$store/${object%.o}.d" "$dir/" || return 1
  done
}

find_one() {
  local pattern=$1 files
  mapfile -t files < <(find dv -name "$pattern" | sort)
  [ "${#files[@]}" -eq 1 ] || return 1
  echo "${files[0]}"
}

is_test() {
  local name=$1
  find_one "test_$name.py" >/dev/null && return 0
  find_one "tb_${name%%.*}.sv" >/dev/null || return 1
  [ "$name" = "${name%%.*}" ] || find_one "tb_$name.args" >/dev/null
}

build_one() {
  local base=$1
  local dir=$build_root/$base
  local log=$dir/build.log
  local result=$dir/build.status
  mkdir -p "$dir"

  if [ "${REUSE_BUILD:-0}" = 1 ] && [ "$(cat "$result" 2>/dev/null)" = PASS ] &&
    [ -x "$dir/Vtb_$base" ]; then
    return 0
  fi
  rm -f "$result" "$dir/Vtb_$base"
  : >"$log"

  local tb tb_dir
  if ! tb=$(find_one "tb_$base.sv"); then
    echo "FAIL not exactly one file named tb_$base.sv" >"$result"
    return 0
  fi
  tb_dir=$(dirname "$tb")

  if ! timed "$dir/verilate.seconds" "$log" verilator "${verilator_flags[@]}" \
    -f rtl/rkb.f -f dv/dv.f "$tb" --top-module "tb_$base" \
    "+incdir+$tb_dir" +incdir+dv/common -Mdir "$dir"; then
    echo "FAIL build failed" >"$result"
    return 0
  fi

  if ! timed "$dir/runtime.seconds" "$log" share_runtime "$dir" "$base"; then
    echo "FAIL build failed" >"$result"
    return 0
  fi

  # under make -j the compile joins the caller's job server, alone it takes BUILD_JOBS
  local jobs=()
  if [[ " ${MAKEFLAGS:-} " != *jobserver* ]]; then
    jobs=(-j "${BUILD_JOBS:-2}")
  fi
  local flags=("${make_flags[@]}")
  if [[ " $unoptimized_benches " == *" $base "* ]]; then
    flags=(OPT_FAST=-O0 "${make_flags[@]:1}")
  fi
  if ! timed "$dir/compile.seconds" "$log" "${MAKE:-make}" --no-print-directory "${jobs[@]}" \
    -C "$dir" -f "Vtb_$base.mk" "${flags[@]}"; then
    echo "FAIL build failed" >"$result"
    return 0
  fi
  local verilate_wall runtime_wall compile_wall
  read -r verilate_wall _ <"$dir/verilate.seconds"
  read -r runtime_wall _ <"$dir/runtime.seconds"
  read -r compile_wall _ <"$dir/compile.seconds"
  echo "$((verilate_wall + runtime_wall + compile_wall))" >"$dir/build.seconds"
  echo PASS >"$result"
}

exec_one() {
  local name=$1
  local dir=$build_root/$name
  local log=$dir/run.log
  local status=$dir/status
  mkdir -p "$dir"
  rm -f "$status" "$dir/coverage.dat" "$dir/run.seconds"
  : >"$log"

  local script
  if script=$(find_one "test_$name.py"); then
    run_timed "$dir" timeout "$test_timeout" python3 "$script"
    finish "$?" "$log" "$status"
    return 0
  fi

  local base=${name%%.*}
  local binary=$build_root/$base/Vtb_$base
  local built
  built=$(cat "$build_root/$base/build.status" 2>/dev/null || echo "FAIL tb_$base was not built")
  if [ "$built" != PASS ]; then
    echo "$built" >"$status"
    return 0
  fi

  # plusargs from tb_NAME.args, comment lines skipped
  local args=() args_file
  if [ "$base" != "$name" ]; then
    if ! args_file=$(find_one "tb_$name.args"); then
      echo "FAIL not exactly one file named tb_$name.args" >"$status"
      return 0
    fi
  else
    args_file=$(find_one "tb_$name.args") || args_file=""
  fi
  if [ -n "$args_file" ]; then
    read -r -a args < <(grep -v '^\s*#' "$args_file" | tr '\n' ' ')
  fi

  run_timed "$dir" timeout "$test_timeout" "$binary" +verilator+rand+reset+2 +verilator+seed+1 \
    "+verilator+coverage+file+$dir/coverage.dat" "${args[@]}"
  finish "$?" "$log" "$status"
}

# wall-clock seconds, then user and system processor seconds
timed() {
  local times=$1 log=$2
  shift 2
  local TIMEFORMAT='%0R %1U %1S'
  { time "$@" >>"$log" 2>&1; } 2>"$times"
}

# user and system seconds summed over timing files, missing files count as zero
cpu_seconds() {
  cat "$@" 2>/dev/null | awk '{ total += $2 + $3 } END { printf "%.0f\n", total }'
}

run_timed() {
  local dir=$1
  shift
  timed "$dir/run.seconds" "$dir/run.log" "$@"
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

  local passed=0 failed=0 known_names=() build_total=0 run_total=0
  printf '%-32s %-22s %7s %9s %7s %7s  %s\n' "test" "result" "build s" "build cpu" "run s" \
    "run cpu" "detail"
  for name in "$@"; do
    local line result detail build_time build_cpu run_time run_cpu
    line=$(cat "$build_root/$name/status" 2>/dev/null || echo "FAIL no status written")
    result=${line%% *}
    detail=${line#"$result"}
    detail=${detail# }
    build_time="-"
    build_cpu="-"
    if [ "$name" = "${name%%.*}" ] && [ -f "$build_root/$name/build.seconds" ]; then
      build_time=$(cat "$build_root/$name/build.seconds")
      build_cpu=$(cpu_seconds "$build_root/$name"/{verilate,runtime,compile}.seconds)
      build_total=$(awk -v a="$build_total" -v b="$build_cpu" 'BEGIN { print a + b }')
    fi
    run_time="-"
    run_cpu="-"
    if [ -f "$build_root/$name/run.seconds" ]; then
      read -r run_time _ <"$build_root/$name/run.seconds"
      run_cpu=$(cpu_seconds "$build_root/$name/run.seconds")
      run_total=$(awk -v a="$run_total" -v b="$run_cpu" 'BEGIN { print a + b }')
    fi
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
    printf '%-32s %-22s %7s %9s %7s %7s  %s\n' "$name" "$result" "$build_time" "$build_cpu" \
      "$run_time" "$run_cpu" "$detail"
  done
  printf '%-32s %-22s %7s %9.0f %7s %7.0f\n' "processor seconds" "" "" "$build_total" "" "$run_total"

  # a listed test outside the named subset is left out silently
  for name in "${!known[@]}"; do
    if ! is_test "$name"; then
      echo "note: $known_list lists $name, which is not a test"
    fi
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

# names from the longest expected run to the shortest, ties in the order given
order() {
  if [ ! -f "$times_list" ]; then
    echo "test: $times_list is missing" >&2
    return 1
  fi
  awk -v table="$times_list" '
    FILENAME == table {
      if ($0 ~ /^[[:space:]]*(#|$)/) next
      if (NF != 2 || $2 !~ /^[0-9]+$/) {
        printf "test: %s line %d is not a test name and whole seconds: %s\n", table, FNR, $0 >"/dev/stderr"
        bad = 1
        next
      }
      if ($1 in seconds) {
        printf "test: %s lists %s twice\n", table, $1 >"/dev/stderr"
        bad = 1
        next
      }
      seconds[$1] = $2
      base = $1
      sub(/\..*/, "", base)
      if (!(base in longest) || $2 > longest[base]) longest[base] = $2
      if ($2 > top) top = $2
      next
    }
    NF > 0 { names[++count] = $1 }
    END {
      if (bad) exit 1
      for (i = 1; i <= count; i++) {
        name = names[i]
        if (name in seconds) {
          expected = seconds[name]
        } else {
          # an unmeasured case is taken as long as the longest of its testbench, so it
          # starts early rather than end the step alone
          base = name
          sub(/\..*/, "", base)
          expected = (base in longest) ? longest[base] : top
          printf "note: %s has no time for %s, taken as %d s\n", table, name, expected >"/dev/stderr"
        }
        print expected, i, name
      }
    }
  ' "$times_list" <(printf '%s\n' "$@") | sort -k1,1nr -k2,2n | cut -d' ' -f3
}

# the table of run times from the runs in build/test
times() {
  local revision dir name
  revision=$(git rev-parse --short HEAD 2>/dev/null) || revision="an unknown revision"
  echo "# processor seconds of each test run, measured by make test at $revision"
  echo "# written by scripts/run_tests.sh times, make test starts the longest first"
  for dir in "$build_root"/*/; do
    name=$(basename "$dir")
    [ -f "$dir/run.seconds" ] || continue
    echo "$name $(cpu_seconds "$dir/run.seconds")"
  done | LC_ALL=C sort
}

case ${1:-} in
  build) build_one "$2" ;;
  exec) exec_one "$2" ;;
  run)
    # build and run one test outside make, as the mutant runner does
    base=${2%%.*}
    if ! find_one "test_$2.py" >/dev/null; then
      build_one "$base"
    fi
    exec_one "$2"
    ;;
  report)
    shift
    report "$@"
    ;;
  order)
    shift
    order "$@"
    ;;
  times) times ;;
  *)
    echo "usage: $0 build BASE | exec NAME | run NAME | report NAME... | order NAME... | times" >&2
    exit 2
    ;;
esac
