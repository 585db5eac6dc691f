#!/usr/bin/env bash
# Runs every unit and top-level test and prints one closing count line.
set -u
build=${1:-build}
jobs=${2:-2}
logs="$build/logs"
mkdir -p "$logs"

# With COVERAGE_DIR set, only the simulations run, and each writes its coverage data there.
cov=${COVERAGE_DIR:-}

# Test names listed as known issues in the README fail without failing the suite.
known=$(sed -n 's/^- `test:\([A-Za-z0-9_]*\)`.*/\1/p' README.md)

run_one() {
  local name=$1 cmd=$2 log="$logs/$1.log" limit=900
  # The 40-slot full-load run needs 12 to 20 minutes of one core.
  [ "$name" = full_load ] && limit=3600
  # The limit counts processor time, so that a run that waits for a core beside other work is not
  # stopped. A run past it ends on SIGXCPU, with no core file.
  if bash -c "ulimit -c 0; ulimit -S -t $limit; $cmd" >"$log" 2>&1 && grep -q "^PASS $name\$" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name ($log)"
  fi
}
export -f run_one
export logs

{
  if [ -z "$cov" ]; then
    # Longest first, so that the rest run beside it
    printf '%s\0%s\0' full_load "$build/top/Vtb_top +test=full_load +seed=46 +verilator+rand+reset+2 +verilator+seed+46"
    printf '%s\0%s\0' regs "$build/regs/gfh_regs_tb"
    printf '%s\0%s\0' regs_reduced "$build/regs_reduced/gfh_regs_tb"
    printf '%s\0%s\0' model "python3 dv/model/model_check.py"
    printf '%s\0%s\0' numerics "python3 dv/model/numerics.py"
    # Top-level tests at the reduced layout sizes
    grep -v '^\s*#' dv/tb/tests_reduced.list | grep -v '^\s*$' | while read -r name seed; do
      printf '%s\0%s\0' "${name}_reduced" "$build/top_reduced/Vtb_top +test=$name +seed=$seed +verilator+rand+reset+2 +verilator+seed+$seed"
    done
  fi
  for dir in dv/unit/*/; do
    unit=$(basename "$dir")
    printf '%s\0%s\0' "$unit" "$build/unit/$unit/Vtb +seed=1 +verilator+rand+reset+2 +verilator+seed+1${cov:+ +verilator+coverage+file+$cov/$unit.dat}"
  done
  grep -v '^\s*#' dv/tb/tests.list | grep -v '^\s*$' | while read -r name seed; do
    printf '%s\0%s\0' "$name" "$build/top/Vtb_top +test=$name +seed=${seed:-1} +verilator+rand+reset+2 +verilator+seed+${seed:-1}${cov:+ +verilator+coverage+file+$cov/$name.dat}"
  done
} | xargs -0 -n 2 -P "$jobs" bash -c 'run_one "$0" "$1"' | sort -k2 >"$logs/summary.txt"

cat "$logs/summary.txt"

# Figures of the requirements' targets, one line each, as the tests of this run print them
while read -r _ name _; do
  grep -h '^target ' "$logs/$name.log" 2>/dev/null
done <"$logs/summary.txt"

passed=0
failed=0
known_failed=0
while read -r verdict name _; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif grep -qx "$name" <<<"$known"; then
    known_failed=$((known_failed + 1))
    echo "known issue: $name"
  else
    failed=$((failed + 1))
  fi
done <"$logs/summary.txt"
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
