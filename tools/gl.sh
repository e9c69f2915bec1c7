#!/usr/bin/env bash
# Gate-level run of nd_top: gatesyn, then one top-level test in Poppy from X
#   gl.sh OUT PLATFORM_DIR CORES "PARAMS" TEST SEED
set -euo pipefail

out=$(realpath -m "$1")
platform=$2
cores=$3
params=$4
test_name=$5
seed=$6
tools_dir=$(cd "$(dirname "$0")" && pwd)
cells=$platform/verilog/stdcell

rm -rf "$out"
mkdir -p "$out"
start=$(date +%s)

"$tools_dir/synth.sh" "$out/synth" "$platform" "$cores" syn/nd_top.sdc pnr/nd_unit.sdc "$params" nd_top:rtl/nd_top.f \
  > "$out/synth.log" 2>&1 || { cat "$out/synth.log"; echo "gate level: synthesis failed" >&2; exit 1; }
echo "synth $(( $(date +%s) - start ))" > "$out/times.txt"

# The testbench sets the build parameters on nd_top, so the netlist copy
# declares them, with the values it was built for.
awk -v params="$params" '
  { print }
  /^module nd_top[ (]/ { header = 1 }
  header && /\);[ \t]*$/ {
    n = split(params, list, " ")
    for (i = 1; i <= n; i++) {
      split(list[i], pair, "=")
      printf "  parameter %s = %s;\n", pair[1], pair[2]
    }
    header = 0
  }' "$out/synth/nd_top/nd_top.v" > "$out/nd_top_gl.v"
for param in $params; do
  grep -q "^  parameter ${param%%=*} = ${param#*=};" "$out/nd_top_gl.v" ||
    { echo "gate level: no parameter ${param%%=*} in the netlist copy" >&2; exit 1; }
done

# cell and macro models, the netlist, the testbench without the bound RTL checkers
{
  echo "-Irtl/include"
  echo "-Idv/top"
  echo "+define+ND_GATE_LEVEL"
  ls "$cells"/asap7sc7p5t_*_RVT_*.v "$cells"/empty.v
  echo "dv/sim/nd_macro_models.v"
  echo "$out/nd_top_gl.v"
  grep -E '^dv/(model|bfm)/' dv/top/files.f
  echo "pnr/gl/nd_gl_chk.sv"
  echo "dv/top/tb_top.sv"
} > "$out/gl.f"

status=0
poppy sim --timescale 1ns/1ps -nospecify --top tb --seed "$seed" $(for p in $params; do echo -G "$p"; done) \
  -f "$out/gl.f" +TEST="$test_name" > "$out/sim.log" 2>&1 || status=$?
echo "sim $(( $(date +%s) - start ))" >> "$out/times.txt"
if [ $status -eq 0 ] && grep -q '^TEST PASSED' "$out/sim.log"; then
  echo "passed" > "$out/result.txt"
else
  echo "failed, exit code $status" > "$out/result.txt"
fi
grep -E '^gate level:' "$out/sim.log" || true
echo "gate level $test_name ($params): $(cat "$out/result.txt") ($out/sim.log)"
[ "$(cat "$out/result.txt")" = passed ]
