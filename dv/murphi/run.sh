#!/usr/bin/env bash
# builds every Murphi model run with rumur and checks it, one verdict per run
set -u
cd "$(dirname "$0")"
out=../../build/murphi
limit=300
threads=${JOBS:-2}
mkdir -p "$out"

# run name, model, constants set for the run, rumur deadlock mode
runs=(
  "msg_one jv_lsu_msg.m OPS=3,OTHER_OPS=0 stuck"
  "msg_two jv_lsu_msg.m OPS=2,OTHER_OPS=1 stuck"
  "pipe jv_lsu_pipe.m OPS=3 off"
)

for tool in rumur gcc; do
  if ! command -v $tool > /dev/null; then
    echo "FAIL  $tool not found (rumur is the apt package rumur)"
    exit 1
  fi
done

failed=0
for run in "${runs[@]}"; do
  read -r name model constants deadlock <<< "$run"
  source="$out/$name.m"
  cp "$model" "$source"
  for setting in ${constants//,/ }; do
    sed -i -E "s/^  ${setting%=*}: [0-9]+;/  ${setting%=*}: ${setting#*=};/" "$source"
  done

  if ! rumur --quiet --threads "$threads" --deadlock-detection "$deadlock" \
       --output "$out/$name.c" "$source" > "$out/$name.rumur.log" 2>&1 ||
     ! gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.gcc.log" 2>&1; then
    echo "FAIL  $name: does not build, see $out/$name.rumur.log and $out/$name.gcc.log"
    failed=$((failed + 1))
    continue
  fi

  start=$(date +%s)
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  states=$(awk '/ states, .* rules fired/ { n = $1 } END { print n }' "$out/$name.log")

  # a pass needs a clean exit and rumur's own verdict; a time-out is a failure
  if [ $status -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
    echo "PASS  $name ($constants): $states states in ${seconds}s"
  elif [ $status -eq 124 ]; then
    echo "FAIL  $name ($constants): ran past ${limit}s"
    failed=$((failed + 1))
  else
    message=$(grep -m1 -A2 "error trace for the error" "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//')
    echo "FAIL  $name ($constants): ${message:-exit status $status}, see $out/$name.log"
    failed=$((failed + 1))
  fi
done

[ $failed -eq 0 ]
