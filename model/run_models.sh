#!/usr/bin/env bash
# Murphi ordering models
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(dirname "$here")"
build="$root/build/model"
findings=0
for arg in "$@"; do
  case "$arg" in
    --findings) findings=1 ;;
    *) build="$arg" ;;
  esac
done
threads="${MODEL_THREADS:-0}"
limit="${MODEL_TIMEOUT:-600}"
mkdir -p "$build"
command -v rumur >/dev/null || { echo "model: rumur not found (apt-get install rumur)"; exit 1; }

# Generate, compile and check one model file, then print its outcome
check() {
  local src="$1" name="$2" expect="$3"
  local log="$build/$name.log" rc=0 start=$SECONDS
  echo "model: $name: generating and compiling"
  rumur --threads "$threads" --colour off "$src" --output "$build/$name.c"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  echo "model: $name: checking"
  timeout "$limit" "$build/$name" >"$log" 2>&1 || rc=$?
  local states
  states="$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1 | cut -d' ' -f1)"
  local result message
  if [ "$rc" -eq 124 ]; then
    result="did not finish in $limit s"
  elif grep -q 'No error found' "$log"; then
    result="no error"
  else
    message="$(grep -Eh 'failed:|deadlock' "$log" | head -1 | sed 's/.*: //; s/^[[:space:]]*//')"
    result="error: ${message:-see $log}"
  fi
  printf 'model: %s: %s, %s states, %d s\n' "$name" "$result" "${states:-no}" $((SECONDS - start))
  if [ -z "$expect" ]; then
    [ "$result" = "no error" ]
  else
    [[ "$result" =~ $expect ]]
  fi
}

# Check both models
failed=0
for name in odr_order odr_wcb_pipe; do
  check "$here/$name.m" "$name" "" || failed=1
done

# Rerun each finding on its variant
# Each row: model, settings, expected message as a regular expression. A
# variant with two failing checks can stop on either, because the threads
# do not search in a fixed order.
variants=(
  "odr_wcb_pipe|FORWARD_TABLE=false|supersede missed the write ahead of it"
  "odr_wcb_pipe|CLEAR_WINS=false|supersede hit cancels nothing"
  "odr_wcb_pipe|FORWARD_FLOOR=false|supersede clears a byte of a write it may not cancel"
  "odr_wcb_pipe|FLOOR_PAST_LINE=false|supersede clears a byte of a write it may not cancel"
  "odr_wcb_pipe|FLOOR_FOLLOWS_COMMIT=false|supersede missed the write ahead of it"
  "odr_wcb_pipe|FORWARD_COMMIT=false|write merged into a committed line|clears a byte of a committed line"
  "odr_wcb_pipe|INVALIDATE=false|supersede hit cancels nothing"
  "odr_wcb_pipe|INVALIDATE=false CHECK_ADDR=false CHECK_EMPTY_HIT=false|supersede clears a byte of a write it may not cancel"
  "odr_order|STAMP=1|a satisfied stamp reads as unsent again"
  "odr_order|STAMP=2 CHECK_STICKY=false|deadlock"
)
if [ "$findings" -eq 1 ]; then
  mkdir -p "$build/findings"
  index=0
  for row in "${variants[@]}"; do
    model="${row%%|*}"
    settings="${row#*|}"
    settings="${settings%%|*}"
    expect="${row#*|*|}"
    index=$((index + 1))
    src="$build/findings/${model}_$index.m"
    cp "$here/$model.m" "$src"
    for setting in $settings; do
      sed -i "s/^  ${setting%%=*}: .*;/  ${setting%%=*}: ${setting#*=};/" "$src"
    done
    echo "model: finding $index: $model with $settings"
    check "$src" "findings/${model}_$index" "$expect" || failed=1
  done
fi

if [ "$failed" -ne 0 ]; then
  echo "model: FAILED"
  exit 1
fi
echo "model: all checks passed"
