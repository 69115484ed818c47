#!/bin/bash
# runs every proof task of formal/*.sby and closes with a count
# an undecided, timed-out or broken proof counts as failed
set -u
out="${1:-build/formal}"
mkdir -p "$out"
root=$(pwd)
export root out

command -v sby >/dev/null || { echo "formal: sby not installed"; echo "0 passed, 1 failed"; exit 1; }

# one row per task: file and task name, or the file alone when it has no tasks
for file in formal/*.sby; do
  tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "$file")
  if [ -z "$tasks" ]; then
    echo "$file -"
  else
    for task in $tasks; do echo "$file $task"; done
  fi
done > "$out/tasks.txt"

run_task() {
  local file="$1" task="$2" name dir
  name=$(basename "$file" .sby)
  [ "$task" != "-" ] && name="${name}_$task"
  dir="$root/$out/$name"
  rm -rf "$dir"
  local start=$SECONDS
  (cd "$root/formal" && timeout "${FORMAL_TIMEOUT:-900}" sby -f "$(basename "$file")" -d "$dir" \
      $([ "$task" != "-" ] && echo "$task") > "$root/$out/$name.log" 2>&1)
  local status
  status=$(awk '{print $1; exit}' "$dir/status" 2>/dev/null)
  if [ "$status" = PASS ]; then
    echo "PASS $name ($((SECONDS - start)) s)"
  else
    echo "FAIL $name (${status:-no status}, log $out/$name.log)"
  fi
}
export -f run_task

xargs -P "${JOBS:-2}" -L 1 bash -c 'run_task "$@"' _ < "$out/tasks.txt" | tee "$out/summary.txt"

rows=$(grep -c . "$out/tasks.txt")
passed=$(grep -c "^PASS" "$out/summary.txt")
echo "$passed passed, $((rows - passed)) failed"
[ "$passed" -eq "$rows" ]
