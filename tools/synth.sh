#!/usr/bin/env bash
# Synthesis of several designs at the slow ASAP7 corner, with one summary
#   synth.sh OUT PLATFORM_DIR JOBS TOP_SDC UNIT_SDC "PARAMS" DESIGN:LIST[,LIST].. ..
# nd_top takes TOP_SDC, and every unit UNIT_SDC with its ports timed from
# its own registers.
set -euo pipefail

out=$1
platform=$2
jobs=$3
top_sdc=$4
unit_sdc=$5
params=$6
shift 6
designs=("$@")

timeout_s=${SYNTH_TIMEOUT:-1800}
effort=${SYNTH_EFFORT:-high}
tools_dir=$(cd "$(dirname "$0")" && pwd)

# slow corner, RVT, as the platform's WC_NLDM_LIB_FILES
lib_dir=$platform/lib/NLDM
libs=(
  "$lib_dir"/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  "$lib_dir"/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  "$lib_dir"/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  "$lib_dir"/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
)

# The macros come last, because their Liberty is in ns and the first file
# sets the time unit of the run.
libs+=("$lib_dir"/fakeregfile_*.lib "$lib_dir"/fakeram7_*.lib)
lefs=("$platform"/lef/asap7_tech_1x_201209.lef "$platform"/lef/asap7sc7p5t_28_R_1x_220121a.lef)
dont_use='*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*'

for file in "${libs[@]}" "${lefs[@]}" "$top_sdc" "$unit_sdc"; do
  [ -f "$file" ] || { echo "synth: missing $file" >&2; exit 1; }
done

rm -rf "$out"
mkdir -p "$out"
start=$(date +%s)

# one run per design, in the order given
export out top_sdc unit_sdc jobs params timeout_s effort tools_dir dont_use start
export lib_files="${libs[*]}" lef_files="${lefs[*]}"
run_one() {
  local design=${1%%:*}
  local lists=${1#*:}
  local dir=$out/$design
  local sdc=$unit_sdc
  local tree=0
  if [ "$design" = nd_top ]; then
    sdc=$top_sdc
    tree=1
  fi
  local code=0
  mkdir -p "$dir"
  timeout "$timeout_s" gatesyn "$tools_dir/synth.tcl" \
    top "$design" out "$dir" sdc "$sdc" threads "$jobs" effort "$effort" libs "$lib_files" lefs "$lef_files" \
    dont_use "$dont_use" lists "${lists//,/ }" params "$params" tree_at_ports "$tree" > "$dir/synth.log" 2>&1 ||
    code=$?
  if [ $code -ne 0 ]; then
    echo $code > "$dir/exit_code"
    echo "synth $design: FAILED with exit code $code ($dir/synth.log)"
  elif "$tools_dir/sdc_check.sh" "$dir/synth.log"; then
    echo 0 > "$dir/exit_code"
    echo "synth $design: done at $(( $(date +%s) - start )) s"
  else
    echo 1 > "$dir/exit_code"
    echo "synth $design: FAILED, a constraint was not applied ($dir/synth.log)"
  fi
}
export -f run_one
printf '%s\n' "${designs[@]}" | xargs -P "$jobs" -I {} bash -c 'run_one "$1"' _ {}

# summary, with a line for every design whether or not it finished
keys=(cells area slack netlist_slack startpoint endpoint)
status=0
missed=()
unbuffered=()
summary_file=$out/summary.txt
printf '%-11s %8s %10s %9s %9s  %s\n' design cells 'area um2' 'slack ps' 'netlist' 'worst path (layout estimate)' > "$summary_file"
for entry in "${designs[@]}"; do
  design=${entry%%:*}
  declare -A value=()
  if [ -f "$out/$design/$design.summary.txt" ]; then
    while read -r key rest; do
      value[$key]=$rest
    done < "$out/$design/$design.summary.txt"
  fi
  absent=()
  for key in "${keys[@]}"; do
    [ -n "${value[$key]:-}" ] || absent+=("$key")
  done
  [ "$(cat "$out/$design/exit_code" 2> /dev/null)" = 0 ] || absent+=("clean exit")
  if [ ${#absent[@]} -ne 0 ]; then
    status=1
    printf '%-11s FAILED, no %s in %s\n' "$design" "${absent[*]}" "$out/$design"
  else
    printf '%-11s %8s %10s %9s %9s  %s -> %s\n' "$design" "${value[cells]}" "${value[area]}" \
      "${value[slack]}" "${value[netlist_slack]}" "${value[startpoint]}" "${value[endpoint]}"
    case ${value[slack]} in -*) missed+=("$design") ;; esac
    case ${value[netlist_slack]} in -*) unbuffered+=("$design") ;; esac
  fi
  unset value
done >> "$summary_file"

{
  echo "synth: $(( $(date +%s) - start )) s on $jobs cores, slow corner, slack against the clock of $top_sdc and $unit_sdc"
  if [ $status -ne 0 ]; then
    echo "synth: FAILED, a run did not finish or a report is missing"
  elif [ ${#missed[@]} -ne 0 ]; then
    echo "synth: complete, timing MISSED (negative slack) in ${missed[*]}"
  else
    echo "synth: complete, timing met in every design"
  fi
  if [ ${#unbuffered[@]} -ne 0 ]; then
    echo "synth: the netlist under ideal clocks, before layout buffers its wide nets, has negative slack in ${unbuffered[*]}"
  fi
} >> "$summary_file"
cat "$summary_file"

exit $status
