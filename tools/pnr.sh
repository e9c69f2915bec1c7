#!/usr/bin/env bash
# Layout of one unit: gatesyn, the stock OpenROAD flow under laypnr, eqcheck
#   pnr.sh UNIT OUT PLATFORM_DIR CORES CONFIG
set -euo pipefail

unit=$1
out=$(realpath -m "$2")
platform=$3
cores=$4
config=$(realpath "$5")

design=nd_$unit
tools_dir=$(cd "$(dirname "$0")" && pwd)
sdc=$(dirname "$config")/nd_unit.sdc
flow_timeout=${PNR_TIMEOUT:-5400}
eq_budget=${PNR_EQ_BUDGET:-1800}

# slow corner RVT cells, then the macros, whose Liberty is in ns
lib_dir=$platform/lib/NLDM
libs=(
  "$lib_dir"/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  "$lib_dir"/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  "$lib_dir"/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  "$lib_dir"/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
)
libs+=("$lib_dir"/fakeregfile_*.lib "$lib_dir"/fakeram7_*.lib)
lefs=("$platform"/lef/asap7_tech_1x_201209.lef "$platform"/lef/asap7sc7p5t_28_R_1x_220121a.lef)
dont_use='*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*'
for file in "${libs[@]}" "${lefs[@]}" "$sdc" rtl/$unit/$unit.f; do
  [ -f "$file" ] || { echo "pnr $unit: missing $file" >&2; exit 1; }
done

rm -rf "$out"
mkdir -p "$out/synth" "$out/eq/in"
times=$out/times.txt
: > "$times"
step_start=$(date +%s)
step_done() {
  echo "$1 $(( $(date +%s) - step_start ))" >> "$times"
  step_start=$(date +%s)
}

# synthesis, with the stages and the reference that the equivalence check reads
if ! gatesyn "$tools_dir/synth.tcl" top "$design" out "$out/synth" sdc "$sdc" threads "$cores" \
    effort high libs "${libs[*]}" lefs "${lefs[*]}" dont_use "$dont_use" \
    lists "rtl/common/common.f rtl/$unit/$unit.f" stages "$out/eq/in/stages" \
    reference "$out/eq/in/ref.v" tree_at_ports 0 > "$out/synth/synth.log" 2>&1; then
  echo "pnr $unit: synthesis failed ($out/synth/synth.log)" >&2
  exit 1
fi
if ! "$tools_dir/sdc_check.sh" "$out/synth/synth.log"; then
  echo "pnr $unit: a constraint was not applied in synthesis ($out/synth/synth.log)" >&2
  exit 1
fi
step_done synth

# Layout. The flow's make must not join the job server of a parallel make
# above it, whose jobs would run its steps out of order.
flow_status=0
MAKEFLAGS= MFLAGS= timeout "$flow_timeout" make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" PNR_UNIT="$unit" \
  PNR_NETLIST="$out/synth/$design.v" WORK_HOME="$out/flow" OPENROAD_EXE="$(command -v laypnr)" \
  NUM_CORES="$cores" finish > "$out/flow.log" 2>&1 || flow_status=$?
step_done flow
if [ $flow_status -ne 0 ]; then
  echo "pnr $unit: layout failed with exit code $flow_status ($out/flow.log)" >&2
  echo "not run, the layout failed" > "$out/eq/result.txt"
  exit 1
fi

# Equivalence of the routed netlist. The checker refuses inputs in its own
# folder, so they lie one folder below it.
cp "$out/flow/results/asap7/$design/base/6_final.v" "$out/eq/in/net.v"
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$out/eq/in/ref.v.findings"; then
  golden_x=dont_care
fi
quoted_libs=$(printf "'%s', " "${libs[@]}")
cat > "$out/eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$design'
verilog_design2_top: '$design'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $cores
budget_wall_s: $eq_budget
report_json: 'report.json'
JOB
eq_status=0
(cd "$out/eq" && eqcheck --config job.yaml > eq.log 2>&1) || eq_status=$?
step_done eq
case $eq_status in
  0) echo "equal" > "$out/eq/result.txt" ;;
  1) echo "not equal" > "$out/eq/result.txt" ;;
  2) echo "undecided" > "$out/eq/result.txt" ;;
  *) echo "not run, exit code $eq_status" > "$out/eq/result.txt" ;;
esac
[ "$golden_x" = free ] || sed -i 's/$/ (x any value)/' "$out/eq/result.txt"
echo "pnr $unit: layout done, equivalence $(cat "$out/eq/result.txt")"
