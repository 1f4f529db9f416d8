#!/usr/bin/env bash
# Mutant equivalence proof

set -euo pipefail

work=$(realpath "$1")
wall=${PROOF_WALL:-1200}
cd "$work"

# Read the proof settings
top="" parameters="" packages="" clock="" reset="" wrapper=""
while IFS= read -r line; do
  line=${line%%#*}
  [[ $line == *=* ]] || continue
  key=$(echo "${line%%=*}" | xargs)
  value=$(echo "${line#*=}" | xargs)
  case $key in
    top) top=$value ;;
    parameters) parameters=$value ;;
    packages) packages=$value ;;
    clock) clock=$value ;;
    reset) reset=$value ;;
    wrapper) wrapper=$value ;;
    *) echo "equiv_proof: unknown setting '$key' in proof.cfg"; exit 1 ;;
  esac
done < proof.cfg
for name in top packages clock reset; do
  [[ -n ${!name} ]] || { echo "equiv_proof: proof.cfg sets no $name"; exit 1; }
done
[[ -n ${EQUIV_LIBS:-} ]] || { echo "equiv_proof: EQUIV_LIBS is empty"; exit 1; }

# Keep the inputs one folder below the checker's working folder
rm -rf in job.yaml eqcheck.log synth.log ref.log
mkdir in
for file in $packages gold.sv gate.sv; do
  cp "$file" in/
done
package_files=()
for file in $packages; do
  package_files+=("in/$file")
done

# Give each side its own copy of the wrapper, whose PREFIX_ names become gold_ or gate_
gold_files=(in/gold.sv)
gate_files=(in/gate.sv)
if [[ -n $wrapper ]]; then
  [[ -f $wrapper ]] || { echo "equiv_proof: wrapper $wrapper is missing"; exit 1; }
  sed 's/PREFIX_/gold_/g' "$wrapper" > in/gold_wrapper.sv
  sed 's/PREFIX_/gate_/g' "$wrapper" > in/gate_wrapper.sv
  gold_files+=(in/gold_wrapper.sv)
  gate_files+=(in/gate_wrapper.sv)
fi
parameter_flags=()
for parameter in $parameters; do
  parameter_flags+=(-G "$parameter")
done
lib_flags=()
libs_yaml=""
for lib in $EQUIV_LIBS; do
  lib_flags+=(--lib "$lib")
  libs_yaml+="${libs_yaml:+, }'$lib'"
done
export TMPDIR=/tmp

# Synthesize the changed copy, which proves its netlist against the copy as read. The longer
# self-check (--check) is used because the default one may only simulate some steps and still
# print PROOF-001, so only "self-check: proved" is accepted.
echo "equiv_proof: synthesizing the changed $top"
gatesyn --top "gate_$top" "${parameter_flags[@]}" "${lib_flags[@]}" --reset "${reset%%=*}" \
  --check --stages in/stages -o in/gate_net.v "${package_files[@]}" "${gate_files[@]}" > synth.log 2>&1 \
  || { tail -n 20 synth.log; exit 1; }
grep -q 'PROOF-001.*self-check: proved' synth.log \
  || { echo "equiv_proof: synthesis did not prove its netlist, see $work/synth.log"; exit 1; }

# Write the original as the reference
echo "equiv_proof: writing the reference of the original $top"
gatesyn ref --top "gold_$top" "${parameter_flags[@]}" -o in/gold_ref.v "${package_files[@]}" \
  "${gold_files[@]}" > ref.log 2>&1 || { tail -n 20 ref.log; exit 1; }

# Compare both from reset, with registers free to differ
cat > job.yaml <<EOF
input_paths:
  - ['in/gold_ref.v', 'in/gold_ref.v.boxes']
  - ['in/gate_net.v', 'in/gold_ref.v.boxes']
verilog_design1_top: 'gold_$top'
verilog_design2_top: 'gate_$top'
liberty_files: [$libs_yaml]
mode: reset
reset: {${reset%%=*}: ${reset#*=}}
reset_cycles: 1
golden_x: free
coarse_cells: true
clock: ['$clock']
hints: ['in/stages']
log_file: eqcheck.log
budget_wall_s: $wall
threads: 2
EOF
echo "equiv_proof: comparing from reset, at most $wall s"
status=0
eqcheck --config job.yaml > eqcheck.out 2>&1 || status=$?
grep 'Verdict' eqcheck.out || true
if [[ $status -eq 0 ]] && grep -q 'Verdict: EQUIVALENT' eqcheck.out; then
  echo "equiv_proof: proved equivalent"
  exit 0
fi
echo "equiv_proof: not proved (exit $status), see $work/eqcheck.out"
exit 1
