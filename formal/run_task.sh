#!/usr/bin/env bash
# Usage: run_task.sh LOGS CPU_LIMIT WALL_LIMIT JOB TASK
logs=$1
cpu_limit=$2
wall_limit=$3
job=$4
task=$5
name=$(basename "$job" .sby)
if [ "$task" = default ]; then
  run=$name
  task=
else
  run=${name}_$task
fi
dir=$logs/$run

# ENGINE AND SCOPE
config=$(sby --dumpcfg "$job" $task 2> /dev/null)
option() { sed -n '/^\[options\]/,/^\[/p' <<< "$config" | awk -v key="$1" '$1 == key { print $2 }'; }
mode=$(option mode)
depth=$(option depth)
engine=$(sed -n '/^\[engines\]/,/^\[/p' <<< "$config" | sed -n '2p' | sed 's/ *$//')

# RUN
# Every process of the task stops at CPU_LIMIT seconds of its own CPU time, which holds on a loaded
# machine too, and the whole task at WALL_LIMIT seconds. A task stopped by either fails.
TIMEFORMAT='%R %U %S'
# The subshell must not exec its last command, or the shell loses the times of the task.
times=$({ time (
  ulimit -t "$cpu_limit"
  timeout -k 10 "$wall_limit" sby -f -d "$dir" "$job" $task > "$dir.log" 2>&1
); } 2>&1)
code=$?
read -r wall user system <<< "$(tail -n 1 <<< "$times")"
cpu=$(awk -v u="$user" -v s="$system" 'BEGIN { printf "%.0f", u + s }')
wall=$(awk -v w="$wall" 'BEGIN { printf "%.0f", w }')

result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$dir.log" | tail -n 1)
[ $code -eq 124 ] || [ $code -eq 137 ] && result=TIMEOUT
grep -qE 'returncode=-24|returncode=152' "$dir.log" && result=CPU-LIMIT
checks=$(grep -cE 'cell \$(assert|cover) ' "$dir/model/design_prep.il" 2> /dev/null)

# Depth reached: the highest frame of the inductive invariants for pdr, the induction length for
# k-induction, the configured depth for a bounded proof or cover.
case "$mode:$engine" in
  prove:abc\ pdr* | prove:abc\ *\;\ pdr*)
    frame=$(grep -ohE 'in frame [0-9]+' "$dir"/engine_*/logfile.txt 2> /dev/null |
      tr -dc '0-9\n' | sort -n | tail -n 1)
    scope="unbounded, pdr frame ${frame:-?}"
    ;;
  prove:*)
    # Induction tries steps from the depth down, and the length is the number of tries less one.
    steps=$(grep -c 'Trying induction in step' "$dir.log")
    scope="unbounded, induction length $((steps > 0 ? steps - 1 : 0)) of ${depth:-20}"
    ;;
  bmc:*) scope="bounded, depth ${depth:-20}" ;;
  cover:*) scope="cover, depth ${depth:-20}" ;;
  *) scope="mode ${mode:-unknown}" ;;
esac

status=FAIL
if [ $code -eq 0 ] && [ "$result" = PASS ] && [ -f "$dir/PASS" ]; then
  status=PASS
fi
line="$status formal $run (${result:-no result}; $engine; $scope; ${checks:-0} checks; $cpu s CPU; $wall s)"
echo "$line"
printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$status" "$run" "${result:-none}" "$engine" "$scope" "$cpu" "$wall" >> "$logs/results.tsv"
[ $status = PASS ] && exit 0

grep -E 'failed assertion|ERROR' "$dir.log" | head -n 5
sed -n 's/.*Output \([0-9]*\) of miter .* was asserted in frame \([0-9]*\).*/\1 \2/p' "$dir.log" |
  while read -r output frame; do
    python3 -c 'import json, sys
names = json.load(open(sys.argv[1]))["asserts"]
print(f"  counterexample: {names[int(sys.argv[2])][0]} in frame {sys.argv[3]}")' \
      "$dir/model/design_aiger.ywa" "$output" "$frame"
  done
exit 1
