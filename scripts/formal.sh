#!/usr/bin/env bash
set -uo pipefail

out=build/formal
root=$(pwd)
proof_timeout=${FORMAL_TIMEOUT:-3600}

mapfile -t proofs < <(find dv/formal -name '*.sby' | sort)
if [ "${#proofs[@]}" -eq 0 ]; then
  echo "formal: no .sby file under dv/formal"
  exit 1
fi
if ! command -v sby >/dev/null; then
  echo "formal: sby is not on PATH"
  echo "0 passed, ${#proofs[@]} failed"
  exit 1
fi
mkdir -p "$out"

# proofs run side by side, each in its own directory
for sby_file in "${proofs[@]}"; do
  name=$(basename "$sby_file" .sby)
  (
    start=$SECONDS
    # the [files] paths of a .sby file are relative to its own folder
    cd "$(dirname "$sby_file")" || exit 1
    timeout "$proof_timeout" sby -f "$(basename "$sby_file")" -d "$root/$out/$name" >"$root/$out/$name.log" 2>&1
    code=$?
    echo "$code $((SECONDS - start))" >"$root/$out/$name.result"
  ) &
done
wait

# proofs listed as known failures still run and are reported, without failing the run
declare -A known=()
if [ -f dv/formal/known_failures.txt ]; then
  while read -r name reason; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    known[$name]=$reason
  done <dv/formal/known_failures.txt
fi

passed=0
failed=0
known_count=0
for sby_file in "${proofs[@]}"; do
  name=$(basename "$sby_file" .sby)
  read -r code seconds <"$out/$name.result"
  done_line=$(grep -o 'DONE ([A-Z]*' "$out/$name.log" | tail -n 1)
  case "${done_line#DONE (}" in
    PASS) result=passed ;;
    FAIL) result=failed ;;
    UNKNOWN) result=undecided ;;
    *) result="failed (no result, exit code $code)" ;;
  esac
  [ "$code" -eq 124 ] && result="undecided (timed out)"
  printf '%-24s %-30s %5d s  %s\n' "$name" "$result" "$seconds" "$out/$name.log"
  if [ "$result" = passed ]; then
    passed=$((passed + 1))
    if [ -n "${known[$name]+set}" ]; then
      echo "  $name passed but is listed in dv/formal/known_failures.txt, remove it"
      failed=$((failed + 1))
    fi
  elif [ -n "${known[$name]+set}" ]; then
    known_count=$((known_count + 1))
    echo "  known failure: ${known[$name]}"
  else
    failed=$((failed + 1))
  fi
done

echo "$known_count known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
