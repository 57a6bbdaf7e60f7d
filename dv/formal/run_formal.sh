#!/usr/bin/env bash
# Formal proof runner

set -u

here="$(cd "$(dirname "$0")" && pwd)"
out="${1:-$here/../../build/formal}"
mkdir -p "$out"

# Proof tasks, each as file, task and the kind of result it gives
tasks=(
  "odr_wcb.sby bmc bounded"
  "odr_wcb.sby cover cover"
  "odr_cpl.sby bmc bounded"
  "odr_cpl.sby cover cover"
)

failed=0
summary=()

for entry in "${tasks[@]}"; do
  read -r file task kind <<<"$entry"
  name="${file%.sby}_$task"
  depth="$(sed -n "s/^$task: depth \([0-9]*\)/\1/p" "$here/$file")"

  # Run one task in its own folder
  echo "formal: $name ($kind${depth:+, depth $depth})"
  start=$(date +%s)
  (cd "$here" && sby -f "$file" -d "$out/$name" "$task" >"$out/$name.log" 2>&1)
  seconds=$(($(date +%s) - start))
  status="$(awk '{print $1}' "$out/$name/status" 2>/dev/null || echo ERROR)"

  # Report the result in terms of what was shown
  case "$kind:$status" in
    bounded:PASS) result="passes, bounded to depth $depth" ;;
    proved:PASS) result="proved" ;;
    cover:PASS) result="every cover reached within depth $depth" ;;
    *)
      result="$status, see $out/$name.log"
      failed=1
      ;;
  esac
  echo "formal: $name $result in ${seconds} s"
  summary+=("$name: $result in ${seconds} s")
done

echo "formal: summary"
for line in "${summary[@]}"; do
  echo "  $line"
done
exit $failed
