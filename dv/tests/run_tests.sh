#!/bin/bash
# Build the top-level testbench once a build and run the tests of tests.txt.
#
# Usage: dv/tests/run_tests.sh [FILTER]
#   FILTER    run only tests whose name contains it
#   BUILD_DIR build folder (default build/tb)
#   RTL_LARGE, RTL_SMALL  RTL file lists (default rtl/rl_large.f, rtl/rl_small.f)
#   COVERAGE=1  build with line, branch and user coverage
set -u
cd "$(dirname "$0")/../.."

build_dir=${BUILD_DIR:-build/tb}
filter=${1:-}
list=dv/tests/tests.txt
mkdir -p "$build_dir"

# Build each build named in the list
builds=$(awk '!/^#/ && NF == 3 {print $2}' "$list" | sort -u)
for build in $builds; do
  if [ "$build" = small ]; then rtl_list=${RTL_SMALL:-rtl/rl_small.f}; define=+define+RL_SMALL
  else rtl_list=${RTL_LARGE:-rtl/rl_large.f}; define=; fi
  if [ ! -f "$rtl_list" ]; then
    echo "FAIL build $build: RTL file list $rtl_list not found"
    exit 1
  fi
  coverage=
  [ "${COVERAGE:-0}" = 1 ] && coverage="--coverage-line --coverage-toggle --coverage-user"
  echo "building $build"
  if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique $coverage $define --top-module tb_top \
      -Mdir "$build_dir/$build" -o sim -f "$rtl_list" -f dv/tb/files.f \
      > "$build_dir/$build.log" 2>&1; then
    echo "FAIL build $build: see $build_dir/$build.log"
    exit 1
  fi
done

# Run the tests, each from a random start state of the RAMs
pass=0
fail=0
while read -r name build seed; do
  case "$name" in ''|\#*) continue ;; esac
  [ -n "$filter" ] && [[ "$name" != *"$filter"* ]] && continue
  log="$build_dir/$name.$build.log"
  timeout 900 "$build_dir/$build/sim" +TEST="$name" +SEED="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
  status=$?
  grep '^MEASURE' "$log"
  if [ $status -eq 0 ] && grep -q "^PASS $name\$" "$log"; then
    echo "PASS $name $build $seed"
    pass=$((pass + 1))
  else
    reason=$(grep -m1 '^FAIL' "$log" || echo "exit status $status, no result line")
    echo "FAIL $name $build $seed: $reason"
    fail=$((fail + 1))
  fi
done < "$list"

echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $pass -gt 0 ]
