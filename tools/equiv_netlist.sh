#!/usr/bin/env bash
# Routed netlist equivalence

set -euo pipefail

if [[ $# -lt 5 ]]; then
  echo "equiv_netlist: expected TOP FILE_LIST NETLIST HINTS WORK [PARAMETER=VALUE ..]"
  exit 2
fi
top=$1
file_list=$(realpath "$2")
netlist=$(realpath "$3")
hints=$(realpath "$4")
work=$5
shift 5
wall=${PROOF_WALL:-1800}
threads=${EQUIV_THREADS:-2}
[[ -n ${EQUIV_LIBS:-} ]] || { echo "equiv_netlist: EQUIV_LIBS is empty"; exit 2; }
[[ -s $netlist ]] || { echo "equiv_netlist: no netlist $netlist"; exit 1; }
[[ -d $hints ]] || { echo "equiv_netlist: no stage folder $hints"; exit 1; }

# Keep the inputs one folder below the checker's working folder, as real files
root=$(pwd)
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$hints" "$work/in/stages"
export TMPDIR=/tmp

# Write the RTL as the reference, with the macros as boxes
parameter_flags=()
for parameter in "$@"; do
  parameter_flags+=(-G "$parameter")
done
define_flags=()
for define in ${SYNTH_DEFINES:-}; do
  define_flags+=(-D "$define")
done
lib_flags=()
libs_yaml=""
for lib in $EQUIV_LIBS; do
  lib_flags+=(--lib "$lib")
  libs_yaml+="${libs_yaml:+, }'$lib'"
done
echo "equiv_netlist: writing the reference of $top"
(cd "$root" && gatesyn ref --top "$top" "${parameter_flags[@]}" "${define_flags[@]}" \
  "${lib_flags[@]}" --findings "$work/in/ref.found" -o "$work/in/ref.v" -f "$file_list") \
  > "$work/ref.log" 2>&1 || { tail -n 20 "$work/ref.log"; exit 1; }
boxes=in/ref.v.boxes
[[ -f $work/$boxes ]] || : > "$work/$boxes"

# Compare the routed netlist with the reference, each power-up as one of the reference
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', '$boxes']
  - ['in/net.v', '$boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs_yaml]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
log_file: eqcheck.log
budget_wall_s: $wall
threads: $threads
JOB
echo "equiv_netlist: comparing $top, at most $wall s"
status=0
(cd "$work" && eqcheck --config job.yaml > eqcheck.out 2>&1) || status=$?
grep 'Verdict' "$work/eqcheck.out" || true
if [[ $status -eq 0 ]] && grep -q 'Verdict: EQUIVALENT' "$work/eqcheck.out"; then
  echo "equiv_netlist: proved equivalent"
  exit 0
fi
echo "equiv_netlist: not proved (exit $status), see $work/eqcheck.out"
exit 1
