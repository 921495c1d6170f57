#!/usr/bin/env bash
# Runs the proofs of this folder (all, or those named) with one line per task.
set -u

here=$(cd "$(dirname "$0")" && pwd)
out=${FORMAL_OUT:-$here/../build/formal}
limit=${FORMAL_LIMIT:-900}
jobs=${FORMAL_JOBS:-3}

mkdir -p "$out"
out=$(cd "$out" && pwd)
cd "$here"

# Tasks left out of the full run, each with the reason printed in its
# place. Naming the proof on the command line runs them.
declare -A left_out=()

# all proofs, or those named on the command line
if [ $# -gt 0 ]; then
  files=$(printf '%s.sby ' "$@")
  left_out=()
else
  # the longest proofs start first
  files=$( (for sby_file in jl_rob.sby jl_upd_reloc.sby jl_prb.sby jl_upd.sby jl_idx.sby; do
    [ -f "$sby_file" ] && echo "$sby_file"
  done; ls *.sby) | awk '!seen[$0]++')
fi
skipped=0

# one task: runs sby and writes its result line to $out/<name>.result
run_task() {
  local sby_file=$1 task=$2
  local proof=${sby_file%.sby}
  local name=$proof${task:+_$task}
  local dir=$out/$name
  local start code seconds status mode depth verdict
  start=$(date +%s)
  timeout "$limit" sby -f -d "$dir" "$sby_file" $task >"$out/$name.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))

  # sby reports PASS only when every property was decided
  status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$out/$name.log" | tail -n 1)
  if [ "$code" -eq 124 ]; then
    status=TIMEOUT
  fi
  mode=$(sed -n "s/^\(${task:+$task: }\)\{0,1\}mode \([a-z]*\)$/\2/p" "$sby_file" | head -n 1)
  depth=$(sed -n "s/^\(${task:+$task: }\)\{0,1\}depth \([0-9]*\)$/\2/p" "$sby_file" | head -n 1)
  if [ "$code" -eq 0 ] && [ "$status" = PASS ]; then
    verdict=pass
  else
    verdict=FAIL
  fi
  printf '%-24s %-6s %-6s depth %-4s %5ss  %s (%s)\n' "$name" "$verdict" "${mode:-?}" "${depth:--}" \
    "$seconds" "${status:-ERROR}" "$name.log" >"$out/$name.result"
  cat "$out/$name.result"
}

# tasks run $jobs at a time
names=()
for sby_file in $files; do
  proof=${sby_file%.sby}
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*$/d;s/[[:space:]].*//;p}' "$sby_file")
  for task in ${tasks:-""}; do
    name=$proof${task:+_$task}
    if [ -n "${left_out[$name]:-}" ]; then
      printf '%-24s SKIP   %s\n' "$name" "${left_out[$name]}"
      skipped=$((skipped + 1))
      continue
    fi
    names+=("$name")
    rm -f "$out/$name.result"
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    run_task "$sby_file" "$task" &
  done
done
wait

# a task without a result line failed to run
passed=0
failed=0
for name in "${names[@]}"; do
  if grep -q '^[^ ]* *pass ' "$out/$name.result" 2>/dev/null; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    [ -f "$out/$name.result" ] || echo "$name: no result"
  fi
done

echo "$passed passed, $failed failed, $skipped left out"
[ "$failed" -eq 0 ]
