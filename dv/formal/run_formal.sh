#!/usr/bin/env bash
# Formal proof runner

set -u

here="$(cd "$(dirname "$0")" && pwd)"
out="${1:-$here/../../build/formal}"
jobs="${FORMAL_JOBS:-$(nproc)}"
mkdir -p "$out"

# Proof tasks, each as file and task, the longest first
tasks=(
  "odr_reach.sby cpl_apart"
  "odr_cpl.sby prove"
  "odr_cpl.sby cover"
  "odr_reach.sby cpl_turn"
  "odr_reach.sby cpl_rest"
  "odr_wcb.sby prove"
  "odr_wcb.sby cover"
  "odr_wcb.sby lag"
  "odr_wcb_store.sby prove"
  "odr_wcb_store.sby cover"
  "odr_tx_out.sby prove"
  "odr_reach.sby cpl_return"
  "odr_reach.sby cpl_rest_rule"
  "odr_reach.sby wcb_reuse"
  "odr_tx_out.sby cover"
)

# Known issues, each as task name, the assertion expected to fail and the reason
known=()

# Read one option of a task from its file
option() {
  sed -n "s/^$2: $3 \(.*\)/\1/p" "$here/$1"
}

# Run one task in its own folder and write its result line
run_task() {
  local file="$1" task="$2"
  local name="${file%.sby}_$task"
  local mode depth engine start seconds status result

  mode="$(option "$file" "$task" mode)"
  depth="$(option "$file" "$task" depth)"
  engine="$(sed -n '/^\[engines\]/,/^\[/p' "$here/$file" | sed -n "s/^$task: //p")"
  if [ -z "$mode" ] || [ -z "$depth" ] || [ -z "$engine" ]; then
    echo "$name: FAILED, mode, depth or engine missing in $file" >"$out/$name.result"
    return
  fi

  start=$(date +%s)
  (cd "$here" && sby -f "$file" -d "$out/$name" "$task" >"$out/$name.log" 2>&1)
  seconds=$(($(date +%s) - start))
  status="$(awk '{print $1}' "$out/$name/status" 2>/dev/null || echo ERROR)"

  # Name what was shown, and treat anything short of it as a failure
  for issue in "${known[@]}"; do
    read -r issue_task issue_assert issue_reason <<<"$issue"
    if [ "$issue_task" = "$name" ]; then
      if [ "$status" = FAIL ] && grep -q "failed assertion .*$issue_assert" "$out/$name.log"; then
        result="fails on $issue_assert as listed (known issue: $issue_reason)"
      else
        result="FAILED ($status) but listed as failing on $issue_assert, see $out/$name.log"
      fi
      echo "$name: $result, $engine, ${seconds} s" >"$out/$name.result"
      echo "formal: finished $name"
      return
    fi
  done

  case "$mode:$status" in
    prove:PASS) result="proved by k-induction of length $depth" ;;
    bmc:PASS) result="passes, bounded to depth $depth" ;;
    cover:PASS) result="every cover reached within depth $depth" ;;
    *) result="FAILED ($status), see $out/$name.log" ;;
  esac
  echo "$name: $result, $engine, ${seconds} s" >"$out/$name.result"
  echo "formal: finished $name"
}

# Start the tasks, at most $jobs at a time
echo "formal: ${#tasks[@]} tasks, $jobs at a time, results in $out"
run_start=$(date +%s)
for entry in "${tasks[@]}"; do
  read -r file task <<<"$entry"
  rm -f "$out/${file%.sby}_$task.result"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  echo "formal: starting ${file%.sby}_$task"
  run_task "$file" "$task" &
done
wait
run_seconds=$(($(date +%s) - run_start))

# Report every task, failing on any that did not give its result
failed=0
echo "formal: summary"
for entry in "${tasks[@]}"; do
  read -r file task <<<"$entry"
  name="${file%.sby}_$task"
  if [ -f "$out/$name.result" ]; then
    line="$(cat "$out/$name.result")"
  else
    line="$name: FAILED, no result"
  fi
  echo "  $line"
  case "$line" in
    *FAILED*) failed=1 ;;
  esac
done
echo "formal: all tasks in ${run_seconds} s"
exit $failed
