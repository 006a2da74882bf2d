#!/bin/sh
# Prove a synthesized or routed netlist equal to its RTL.
# usage: eqcheck.sh DIR TOP FILELIST NETLIST STAGES "PARAMS" THREADS LIB...
set -eu
dir=$1
top=$2
filelist=$3
netlist=$4
stages=$5
params=$6
threads=$7
shift 7

rm -rf "$dir"
mkdir -p "$dir/in"

lib_args=""
lib_list=""
for lib in "$@"; do
  lib_args="$lib_args --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
param_args=""
for param in $params; do
  param_args="$param_args -G $param"
done

# Reference from the RTL, with the same parameters as the netlist
gatesyn ref --top "$top" $lib_args --ignore-assertions \
  --findings "$dir/in/ref.findings" -o "$dir/in/ref.v" -f "$filelist" $param_args

# Unknown values of the reference are never taken as don't-care, so the
# netlist must agree whatever they hold. List them for whoever reads a failure.
grep -E '^(x|z|undriven|full_case|parallel_case)[[:space:]]' "$dir/in/ref.findings" || true

cp "$netlist" "$dir/in/net.v"
cp -r "$stages" "$dir/in/st"
cat > "$dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/st']
threads: $threads
budget_wall_s: 3600
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$(realpath "$dir")"
eqcheck --config job.yaml
