#!/usr/bin/env bash
job=$1
task=$2
limit=$3
name=$(basename "$job" .sby)
if [ "$task" = default ]; then
  run=$name
  task=
else
  run=${name}_$task
fi
dir=build/formal/$run
start=$(date +%s)
timeout "$limit" sby -f -d "$dir" "$job" $task > "$dir.log" 2>&1
code=$?
seconds=$(($(date +%s) - start))
result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$dir.log" | tail -n 1)
checks=$(grep -cE 'cell \$(assert|cover) ' "$dir/model/design_prep.il" 2> /dev/null)
if [ $code -eq 0 ] && [ "$result" = PASS ] && [ -f "$dir/PASS" ]; then
  echo "PASS formal $run (${checks:-0} checks, $seconds s)"
  exit 0
fi
[ $code -eq 124 ] && result=TIMEOUT
echo "FAIL formal $run (${result:-no result}, $seconds s, see $dir.log)"
grep -E 'failed assertion|ERROR' "$dir.log" | head -n 5
sed -n 's/.*Output \([0-9]*\) of miter .* was asserted in frame \([0-9]*\).*/\1 \2/p' "$dir.log" |
  while read -r output frame; do
    python3 -c 'import json, sys
names = json.load(open(sys.argv[1]))["asserts"]
print(f"  counterexample: {names[int(sys.argv[2])][0]} in frame {sys.argv[3]}")' \
      "$dir/model/design_aiger.ywa" "$output" "$frame"
  done
exit 1
