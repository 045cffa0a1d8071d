#!/usr/bin/env bash
# arguments: file list, top, parameters (name=value, space separated), netlist, synthesis folder,
# work folder, library folder, macro names
# the synthesis folder holds the stages (stages/) and, where registers moved, the hints (hints/)
set -euo pipefail
file_list=$1
top=$2
parameters=$3
netlist=$4
synth=$5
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
cp -r "$(realpath "$synth/stages")" "$work/in/stages"
moved=0
if [ -f "$synth/hints/retime_in.v" ]; then
  moved=1
  cp -r "$(realpath "$synth/hints")" "$work/in/hints"
  cp "$(realpath "$synth/$top.v")" "$work/in/synth.v"
fi

lib_list=$(printf "'%s', " "${libs[@]}")

# $1 job name, $2 golden, $3 candidate, then further lines of the job
write_job() {
  local job=$1 golden=$2 candidate=$3
  shift 3
  {
    echo "input_paths:"
    echo "  - ['in/$golden', 'in/ref.v.boxes']"
    echo "  - ['in/$candidate', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [${lib_list%, }]"
    echo "clock: ['clk_i']"
    echo "report_json: '$job.report.json'"
    echo "log_file: '$job.eqcheck.log'"
    echo "budget_wall_s: ${EQUIVALENCE_WALL_S:-1200}"
    printf '%s\n' "$@"
  } > "$work/$job.yaml"
}

run_job() {
  local status=0
  (cd "$work" && eqcheck --config "$1.yaml" > "$1.run.log" 2>&1) || status=$?
  echo "$1: exit $status"
  tail -n 3 "$work/$1.run.log"
  return $status
}

status=0
if [ $moved = 0 ]; then
  write_job netlist ref.v netlist.v "mode: replace" "golden_x: free" "coarse_cells: true" \
    "hints: ['in/stages']"
  run_job netlist || status=$?
else
  # after retiming, the RTL against the netlist before the moves, that netlist against the one
  # after the moves from reset, guided by the moves, then on to the synthesized and the routed
  # netlist register by register, since neither mapping nor layout moves a register
  cycles=$(sed -n 's/^# the job needs reset_cycles: \([0-9]*\)$/\1/p' "$work/in/hints/hints.lec")
  if [ -z "$cycles" ]; then
    echo "no reset cycles in the retiming hints"
    echo "exit 4" > "$work/exit_code.txt"
    exit 4
  fi
  # the moves hold only from reset, so the RTL is compared with the netlist before them from
  # reset as well: registers that synthesis joined or dropped from reset on have no partner
  # in a free start
  # The stages guide this job, since they end at retime_in.v. The hints folder chains on past
  # the moves to retime_out.v, which left the link back to retime_in.v open.
  write_job moves_in ref.v hints/retime_in.v "mode: reset" "coarse_cells: true" \
    "fine_cells: both" "reset: {rst_ni: 0}" "reset_cycles: $cycles" "hints: ['in/stages']"
  write_job moves hints/retime_in.v hints/retime_out.v "mode: reset" "fine_cells: both" \
    "reset: {rst_ni: 0}" "reset_cycles: $cycles" "hints: ['in/hints/moves']"
  write_job mapping hints/retime_out.v synth.v "mode: strict" "fine_cells: golden"
  write_job layout synth.v netlist.v "mode: strict"
  for job in moves_in moves mapping layout; do
    run_job $job || { status=$?; break; }
  done
fi

echo "exit $status" > "$work/exit_code.txt"
exit $status
