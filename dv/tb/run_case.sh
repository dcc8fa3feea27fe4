#!/usr/bin/env bash
# =============================================================================
# run_case.sh : generate one case with the model and simulate it
# =============================================================================
# usage: run_case.sh <binary> <build folder> <case> <seed>, SIM_ARGS for the simulator
set -u
bin=$1; build=$2; name=$3; seed=$4
dir="$build/${name//:/_}"
mkdir -p "$dir"
# CPU seconds of the model and the simulator, which a loaded machine does not stretch
TIMEFORMAT=%1U
if ! { time PYTHONDONTWRITEBYTECODE=1 PYTHONPATH=dv/model ${PYTHON:-python3} -m vzmodel "$name" "$seed" "$dir" \
     --cases dv/tests/cases > "$dir/model.log" 2>&1; } 2> "$dir/model_cpu.txt"; then
  echo "FAIL $name (model: $dir/model.log)"
  exit 1
fi
# cases on the full scratchpad run on the build beside this one
if grep -q "^spad_rows 8000$" "$dir/script.txt"; then
  bin="$(dirname "$bin")_full/$(basename "$bin")"
fi
{ time "$bin" ${SIM_ARGS:-} +verilator+seed+"$seed" +case="$dir" > "$dir/sim.log" 2>&1; } 2> "$dir/cpu.txt"
if grep -q "^TB RESULT: PASS" "$dir/sim.log"; then
  echo "PASS $name (cpu $(cat "$dir/model_cpu.txt") + $(cat "$dir/cpu.txt") s)"
else
  echo "FAIL $name ($dir/sim.log, cpu $(cat "$dir/model_cpu.txt") + $(cat "$dir/cpu.txt") s)"
  exit 1
fi
