#!/usr/bin/env bash
# arguments: file list, top, parameters (name=value, space separated), netlist, synthesis stages folder,
# work folder, library folder, macro names
set -euo pipefail
file_list=$1
top=$2
parameters=$3
netlist=$4
stages=$5
work=$6
lib_dir=$7
macros=$8

rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")

libs=()
for group in AO INVBUF OA SIMPLE; do
  libs+=("$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz)
done
libs+=("$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
for macro in $macros; do
  libs+=("$lib_dir/$macro.lib")
done

lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done

parameter_flags=()
for parameter in $parameters; do
  parameter_flags+=(-G "$parameter")
done

# reference from the RTL, with the macros as boxes
gatesyn ref --top "$top" -D SYNTHESIS=1 "${parameter_flags[@]}" "${lib_flags[@]}" \
  -o "$work/in/ref.v" --findings "$work/findings.txt" -F "$file_list" > "$work/ref.log" 2>&1

# eqcheck refuses inputs in its own folder and paths through links
cp "$(realpath "$netlist")" "$work/in/netlist.v"
cp -r "$(realpath "$stages")" "$work/in/stages"

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: ${EQUIVALENCE_WALL_S:-1200}
JOB

cd "$work"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -n 5 run.log
echo "exit $status" > exit_code.txt
exit $status
