#!/usr/bin/env bash
# ============================================================================
# pnr_unit.sh : synthesis, layout and equivalence of one unit
# ============================================================================
# pnr_unit.sh OUT UNIT SIZE THREADS [NAME=VALUE ...]
set -euo pipefail

out=$(mkdir -p "$1" && cd "$1" && pwd)
unit=$2
size=$3
threads=$4
shift 4

root=$(pwd)
variant=${unit}_${size}
work=$out/work
results=$work/results/asap7/villarrica/$variant
check=$out/eqcheck
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

parameters=()
for setting in "$@"; do
  parameters+=(-G "$setting")
done

slow_libs=(
  "$lib_dir"/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  "$lib_dir"/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  "$lib_dir"/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  "$lib_dir"/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  "$lib_dir"/fakeram7_256x32.lib
  "$lib_dir"/fakeregfile_128x64.lib
)
lib_args=()
for lib in "${slow_libs[@]}"; do
  lib_args+=(--lib "$lib")
done

start=$(date +%s)
rm -rf "$check" "$work"
mkdir -p "$check/in" "$results"

# Synthesis
# The stages guide the equivalence proof of the routed netlist.
gatesyn --top "$unit" "${parameters[@]}" "${lib_args[@]}" --threads "$threads" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc syn/vl_unit.sdc --same-polarity --stages "$check/in/stages" \
  -o "$out/$variant.v" -f rtl/vl_top.f > "$out/synth.log" 2>&1

# A read past the end of an array is x in the reference, and the proof under
# golden_x: free fails on it. The run stops before the layout.
if grep -q 'SV-276' "$out/synth.log"; then
  grep 'SV-276' "$out/synth.log" >&2
  echo "pnr_unit.sh: $unit reads past the end of an array" >&2
  exit 1
fi

# Layout
# The netlist and constraints stand in for the flow's own synthesis, which
# make is told to take as up to date.
cp "$out/$variant.v" "$results/1_2_yosys.v"
cp syn/vl_unit.sdc "$results/1_2_yosys.sdc"
make -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" UNIT="$unit" SIZE="$size" \
  UNIT_NETLIST="$out/$variant.v" WORK_HOME="$work" \
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$threads" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  finish > "$out/flow.log" 2>&1
layout_end=$(date +%s)

# Equivalence of the routed netlist
gatesyn ref --top "$unit" "${parameters[@]}" "${lib_args[@]}" \
  -o "$check/in/ref.v" -f rtl/vl_top.f > "$out/ref.log" 2>&1
cp "$results/6_final.v" "$check/in/routed.v"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/routed.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(printf "'%s', " "${slow_libs[@]}" | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: 7200"
  echo "threads: $threads"
  echo "report_json: 'report.json'"
} > "$check/job.yaml"
equivalence=0
(cd "$check" && eqcheck --config job.yaml > ../eqcheck.log 2>&1) || equivalence=$?
end=$(date +%s)

# Summary
{
  echo "unit $unit"
  echo "size $size${*:+ $*}"
  echo "layout_seconds $((layout_end - start))"
  echo "total_seconds $((end - start))"
  echo "equivalence_exit $equivalence"
} > "$out/run.txt"
cat "$out/run.txt"
[ "$equivalence" -eq 0 ]
