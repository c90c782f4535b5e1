#!/usr/bin/env bash
# Runs every task of the given SymbiYosys files, a few at a time, and passes only if every task
# ends in PASS. Usage: run_sby.sh <build dir> <jobs> <seconds per task> <file.sby>...
set -uo pipefail

build=$1
jobs=$2
limit=$3
shift 3

if [[ $# -eq 0 ]]; then
  echo "formal: no .sby file given"
  echo "0 passed, 1 failed"
  exit 1
fi

mkdir -p "$build"
list=$build/tasks.txt
: > "$list"

# tasks in file order
for file in "$@"; do
  name=$(basename "$file" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*#/d;/^[[:space:]]*$/d;p}' "$file" \
    | awk '{print $1}')
  if [[ -z $tasks ]]; then
    echo "$file $name -" >> "$list"
  fi
  for task in $tasks; do
    echo "$file $name $task" >> "$list"
  done
done

# A task that runs past the limit is stopped, and sby then leaves no status, so it fails.
run_task() {
  local file=$1 name=$2 task=$3 dir
  if [[ $task == - ]]; then
    dir=$build/$name
    rm -f "$dir/status"
    timeout "$limit" sby -f -d "$dir" "$file" > "$build/$name.log" 2>&1
    echo $? > "$build/$name.rc"
  else
    # Each task gets a prefix of its own: sby keeps one status database per prefix, and tasks
    # started together on a shared prefix race to create it.
    dir=$build/${name}_$task
    rm -rf "$dir"
    mkdir -p "$dir"
    timeout "$limit" sby -f --prefix "$dir/$name" "$file" "$task" > "$build/${name}_$task.log" 2>&1
    echo $? > "$build/${name}_$task.rc"
  fi
  return 0
}
export -f run_task
export build limit

start=$(date +%s)
xargs -P "$jobs" -L 1 bash -c 'run_task "$@"' _ < "$list"
wall=$(($(date +%s) - start))

# an option given for one task wins over the same option given for all
option() {
  local file=$1 task=$2 key=$3 value
  value=$(sed -n '/^\[options\]/,/^\[/p' "$file" | awk -v task="$task:" -v key="$key" \
    '$1 == task && $2 == key {print $3}' | tail -n 1)
  if [[ -z $value ]]; then
    value=$(sed -n '/^\[options\]/,/^\[/p' "$file" | awk -v key="$key" '$1 == key {print $2}' \
      | tail -n 1)
  fi
  echo "${value:--}"
}

passed=0
failed=0
while read -r file name task; do
  if [[ $task == - ]]; then
    label=$name
    dir=$build/$name
    rc=$(cat "$build/$name.rc" 2> /dev/null)
  else
    label="$name $task"
    dir=$build/${name}_$task/${name}_$task
    rc=$(cat "$build/${name}_$task.rc" 2> /dev/null)
  fi
  mode=$(option "$file" "$task" mode)
  depth=$(option "$file" "$task" depth)
  result=$(awk '{print $1; exit}' "$dir/status" 2> /dev/null)
  if [[ -z $result ]]; then
    [[ $rc == 124 ]] && result=TIMEOUT || result=ERROR
  fi
  seconds=$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" \
    2> /dev/null | tail -n 1)
  printf '%-24s mode %-6s depth %-4s %-8s %s s\n' "$label" "$mode" "$depth" "$result" \
    "${seconds:-$limit}"
  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    grep -E 'Assert failed|Unreached cover|ERROR|error:' "$dir/logfile.txt" 2> /dev/null \
      | head -n 5 | sed 's/^/  /'
  fi
done < "$list"

echo "formal: wall time ${wall} s with $jobs jobs"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
