#!/usr/bin/env bash
# Builds each row of the mutant table on a mutated copy of the RTL and runs the row's test.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "$1")
jobs=$2
shift 2
flags=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  flags+=("$1")
  shift
done
# Row ids after -- limit the run to those rows
[ $# -gt 0 ] && shift
only=" $* "
table="$root/dv/mutants/mutants.tsv"
mkdir -p "$out"

# Rebuilds differ in a file or two of the Verilator output, so ccache takes the rest. Each build
# runs in its own folder with relative paths, so that the generated sources match between them.
# The cache of make is used where one is set, because it already holds the simulator runtime.
if command -v ccache >/dev/null; then
  export CCACHE_DIR="${CCACHE_DIR:-$out/ccache}" CCACHE_BASEDIR="$out" CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  flags+=(-MAKEFLAGS OBJCACHE=ccache)
else
  echo "note: ccache is not installed, so every mutant is built in full"
fi
flags+=(--output-groups 0)

# BUILD AND RUN ONE COPY
# prepare DIR: a fresh copy of the RTL, with the testbench linked in place
prepare() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$root/rtl" "$1/rtl"
  ln -s "$root/dv" "$1/dv"
}

# target TEST: the unit testbench of that name, or the top level
target() {
  if [ -d "$root/dv/unit/$1" ]; then echo "$1"; else echo top; fi
}

# build DIR TARGET BUILD_JOBS
build() {
  local sources top
  if [ "$2" != top ]; then
    sources=(dv/unit/"$2"/*.sv)
    top=tb_$2
  else
    sources=(dv/tb/*_pkg.sv $(ls dv/tb/*.sv | grep -v '_pkg\.sv$'))
    top=tb_top
  fi
  (cd "$1" && verilator "${flags[@]}" --build-jobs "$3" -Mdir "obj_$top" -o Vtb -F rtl/gfh.f \
    dv/model/gfh_model_pkg.sv "${sources[@]}" dv/model/*.c --top-module "$top") >"$1/build_$2.log" 2>&1
}

# run DIR TEST TIME_LIMIT: prints the exit status, 124 for a time-out
# The limit counts processor time, so that a run that waits for a core is not stopped. A run past it
# ends on SIGXCPU (status 152).
run() {
  local seed binary
  seed=$(awk -v t="$2" '$1 == t { print $2 }' "$root/dv/tb/tests.list")
  seed=${seed:-1}
  if [ -d "$root/dv/unit/$2" ]; then
    binary=$1/obj_tb_$2/Vtb
  else
    binary="$1/obj_tb_top/Vtb +test=$2"
  fi
  (ulimit -c 0; ulimit -S -t "$3"; exec $binary +seed=$seed +verilator+rand+reset+2 +verilator+seed+$seed) \
    >"$1/run_$2.log" 2>&1
  local status=$?
  [ $status -eq 152 ] && status=124
  if [ $status -eq 0 ] && ! grep -q "^PASS $2\$" "$1/run_$2.log"; then
    status=1
  fi
  echo $status
}

# apply FILE LINE OLD NEW: the old text at its line, or else its only match in the file
apply() {
  python3 - "$@" <<'EOF'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
hits = [i for i, text in enumerate(lines) if text.strip() == old]
at = line - 1 if line <= len(lines) and lines[line - 1].strip() == old else None
if at is None and len(hits) != 1:
    sys.exit("old text gone" if not hits else f"old text found {len(hits)} times")
at = hits[0] if at is None else at
lines[at] = lines[at][:len(lines[at]) - len(lines[at].lstrip())] + new
open(path, "w").write("\n".join(lines))
EOF
}

# mutant ID FILE LINE OLD NEW TEST LIMIT: one line of results
# A row builds with two jobs. A fault that adds, drops or reorders a variable of the design changes
# the header that every generated file includes, so ccache misses and the testbench builds in full.
mutant() {
  local dir=$out/$1 status
  prepare "$dir"
  if ! apply "$dir/$2" "$3" "$4" "$5" 2>"$dir/apply.log"; then
    echo "$1 cannot-run $(cat "$dir/apply.log")"
    return
  fi
  if ! build "$dir" "$(target "$6")" 2; then
    echo "$1 cannot-run does not build, see $dir/build_$(target "$6").log"
    return
  fi
  status=$(run "$dir" "$6" "$7")
  rm -rf "$dir"/obj_*
  case $status in
    0) echo "$1 survived" ;;
    124) echo "$1 survived time-out after $7 s of processor time" ;;
    *) echo "$1 killed" ;;
  esac
}
export -f prepare target build run apply mutant
export root out
export flags_text
flags_text=$(printf '%q ' "${flags[@]}")

# ROWS
mapfile -t rows < <(grep -v '^#' "$table" | tail -n +2 | grep -v '^\s*$')
# Only the tests of the chosen rows run on the unchanged RTL
tests=$(printf '%s\n' "${rows[@]}" | awk -F'\t' -v only="$only" 'only == "  " || index(only, " " $1 " ")' |
  cut -f7 | sort -u)
if [ "$(printf '%s\n' "${rows[@]}" | awk -F'\t' '$8 == "waived"' | wc -l)" -gt 2 ]; then
  echo "FAIL more than 2 rows of the table are waived"
  exit 1
fi

# BASELINE
# Each test runs first on the unchanged RTL, which also fills the compiler cache. A row whose
# test fails there cannot be judged.
base=$out/base
prepare "$base"
# The testbenches build side by side, because a unit build keeps few cores busy.
declare -A builds
for name in $(for test in $tests; do target "$test"; done | sort -u); do
  build "$base" "$name" "$jobs" &
  builds[$name]=$!
done
for name in "${!builds[@]}"; do
  if ! wait "${builds[$name]}"; then
    echo "FAIL baseline build of $name, see $base/build_$name.log"
    exit 1
  fi
done
timed() {
  local start=$SECONDS status
  status=$(run "$out/base" "$1" 3600)
  echo "$1 $((SECONDS - start)) $status"
}
export -f timed
printf '%s\n' $tests | xargs -P "$jobs" -I{} bash -c 'timed {}' >"$out/baseline.txt"
# The wall time of a baseline run is at least its processor time, which the limit counts.
declare -A limit
while read -r test seconds status; do
  limit[$test]=$((4 * seconds + 120))
  [ "$status" = 0 ] || echo "baseline: $test fails on the unchanged RTL, see $base/run_$test.log"
done <"$out/baseline.txt"

# MUTANTS
: >"$out/results.txt"
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line class old new test outcome reason <<<"$row"
  if [ "$only" != "  " ] && [[ $only != *" $id "* ]]; then
    continue
  elif grep -q "^$test .* 0\$" "$out/baseline.txt"; then
    printf '%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "${limit[$test]}"
  else
    echo "$id cannot-run its test fails on the unchanged RTL" >>"$out/results.txt"
  fi
done | xargs -0 -r -n 7 -P "$jobs" bash -c 'eval "flags=($flags_text)"; mutant "$@"' _ >>"$out/results.txt"

# VERDICT
# A survivor passes only as a waiver with its reason or with an equivalence proof that holds. A
# time-out is never judged, because the test did not finish.
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line class old new test outcome reason <<<"$row"
  result=$(grep "^$id " "$out/results.txt" | cut -d' ' -f2-)
  if [ -z "$result" ]; then
    [ "$only" != "  " ] && [[ $only != *" $id "* ]] && continue
    result="no result"
  fi
  verdict=FAIL
  case "$result:$outcome" in
    killed*) verdict=killed ;;
    *time-out*) ;;
    survived*:waived) [ -n "$reason" ] && verdict=waived ;;
    survived*:equivalent)
      # The proof reads the unchanged RTL as gold_rtl and the mutated copy as rtl.
      (cd "$out/$id" && ln -sfn "$root/rtl" gold_rtl && eqy -f -d eqy "$root/dv/mutants/$id.eqy") \
        >"$out/$id/eqy.log" 2>&1 && verdict=equivalent ;;
  esac
  printf '%-4s %-8s %-10s %-22s %s\n' "$id" "$class" "$verdict" "$test" "$result"
done | tee "$out/summary.txt"
for id in $only; do
  grep -q "^$id " "$out/summary.txt" || { echo "FAIL no row $id in the table"; exit 1; }
done
read -r killed equivalent waived failed < <(awk '
  $3 == "killed" { k++ } $3 == "equivalent" { e++ } $3 == "waived" { w++ } $3 == "FAIL" { f++ }
  END { print k + 0, e + 0, w + 0, f + 0 }' "$out/summary.txt")
echo "mutants: $killed killed, $equivalent equivalent, $waived waived, $failed failed"
[ "$waived" -le 2 ] || { echo "FAIL more than 2 rows are waived"; exit 1; }
[ "$failed" -eq 0 ]
