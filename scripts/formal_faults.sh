#!/usr/bin/env bash
set -uo pipefail

# planted faults of dv/formal/faults.tsv, each on its own copy of rtl/ under build/, run
# against its proof; arguments pick fault ids, none runs every row
table=dv/formal/faults.tsv
out=build/formal_faults
root=$(pwd)
jobs=${JOBS:-2}
proof_timeout=${FORMAL_TIMEOUT:-600}
bmc_depth=${BMC_DEPTH:-24}

if ! command -v sby >/dev/null; then
  echo "formal_faults: sby is not on PATH"
  exit 1
fi
if [ ! -f "$table" ]; then
  echo "formal_faults: $table is missing"
  exit 1
fi

declare -A wanted=()
for id in "$@"; do wanted[$id]=1; done

# failed assertions of a run, with the step of a counterexample where sby gives one
failed_list() {
  grep -o 'failed assertion [^ ]* at [^ ]*\( step [0-9]*\)\?' "$1" |
    sed -E 's/failed assertion [^ ]*\.([A-Za-z0-9_]+) at [^ ]*( step ([0-9]+))?/\1\2/' |
    sort -u | paste -sd, -
}

done_of() {
  local line
  line=$(grep -o 'DONE ([A-Z]*' "$1" | tail -n 1)
  echo "${line#DONE (}"
}

run_fault() {
  local id=$1 proof=$2 file=$3 expr=$4 equivalent=$5
  local dir=$root/$out/$id
  local result detail=""
  rm -rf "$dir"
  mkdir -p "$dir/dv/formal" "$dir/dv/mutants"
  cp -r "$root/rtl" "$dir/rtl"
  cp -r "$root/dv/formal/$proof" "$dir/dv/formal/$proof"
  [ -d "$root/dv/mutants/eqy" ] && cp -r "$root/dv/mutants/eqy" "$dir/dv/mutants/eqy"

  sed -i -e "$expr" "$dir/$file"
  local changed
  changed=$(diff "$root/$file" "$dir/$file" | grep -c '^>')
  if [ "$changed" -ne 1 ]; then
    echo "$id $proof error the edit changed $changed lines" >"$dir/result"
    return
  fi
  diff "$root/$file" "$dir/$file" >"$dir/fault.diff"

  local start=$SECONDS code
  (cd "$dir/dv/formal/$proof" && timeout "$proof_timeout" sby -f "$proof.sby" -d "$dir/prove") \
    >"$dir/prove.log" 2>&1
  code=$?
  local seconds=$((SECONDS - start))

  case "$(done_of "$dir/prove.log")" in
    PASS) result=survived ;;
    FAIL)
      result=killed
      detail="counterexample: $(failed_list "$dir/prove.log")"
      ;;
    UNKNOWN)
      if grep -q 'induction: Status returned by engine for induction: FAIL' "$dir/prove.log"; then
        result=killed
        detail="induction failed: $(failed_list "$dir/prove.log")"
        # a bounded run from reset shows whether the failed induction has a trace
        sed -e 's/^mode prove/mode bmc/' -e '/^depth /d' -e "/^mode bmc/a depth $bmc_depth" \
          "$dir/dv/formal/$proof/$proof.sby" >"$dir/dv/formal/$proof/${proof}_bmc.sby"
        (cd "$dir/dv/formal/$proof" && timeout "$proof_timeout" sby -f "${proof}_bmc.sby" \
          -d "$dir/bmc") >"$dir/bmc.log" 2>&1
        case "$(done_of "$dir/bmc.log")" in
          FAIL) detail="$detail; bmc counterexample: $(failed_list "$dir/bmc.log")" ;;
          PASS) detail="$detail; no counterexample to depth $bmc_depth" ;;
          *) detail="$detail; bmc to depth $bmc_depth undecided" ;;
        esac
      else
        result=undecided
      fi
      ;;
    *) result="error (exit code $code)" ;;
  esac
  [ "$code" -eq 124 ] && result="undecided (timed out)"
  [ "$result" = survived ] && [ -n "$equivalent" ] && result=equivalent
  echo "$id $proof $result ${seconds}s $detail" >"$dir/result"
}

ids=()
while IFS=$'\t' read -r id proof file expr _ equivalent; do
  [[ -z "$id" || "$id" == \#* ]] && continue
  [ "${#wanted[@]}" -gt 0 ] && [ -z "${wanted[$id]+set}" ] && continue
  ids+=("$id")
  run_fault "$id" "$proof" "$file" "$expr" "$equivalent" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done <"$table"
wait

killed=0
equivalent=0
other=0
for id in "${ids[@]}"; do
  line=$(cat "$out/$id/result" 2>/dev/null || echo "$id - error no result")
  echo "$line"
  read -r _ _ result _ <<<"$line"
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done
echo "${#ids[@]} faults: $killed killed, $equivalent equivalent, $other not killed"
[ "$other" -eq 0 ]
