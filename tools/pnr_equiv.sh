#!/bin/sh
# usage: tools/pnr_equiv.sh TOP DIR FILELIST DEFINE LIB..
top=$1
dir=$2
list=$3
define=$4
shift 4

# eqcheck refuses inputs in its working folder, so they go one folder below
rm -rf "$dir/eq"
mkdir -p "$dir/eq/in"
routed=$dir/flow/results/asap7/$top/base/6_final.v
if [ ! -f "$routed" ]; then
  echo "no routed netlist for $top" > "$dir/eq/eq.log"
  echo 5 > "$dir/eq/status"
  exit 1
fi
cp "$routed" "$dir/eq/in/net.v"

libs=""
lib_args=""
for lib in "$@"; do
  libs="$libs${libs:+, }'$lib'"
  lib_args="$lib_args --lib $lib"
done
gatesyn ref --top "$top" $lib_args -D "$define" -f "$list" -o "$dir/eq/in/ref.v" \
  --findings "$dir/eq/findings.txt" > "$dir/eq/ref.log" 2>&1 || {
  echo 4 > "$dir/eq/status"
  exit 1
}

cat > "$dir/eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
budget_wall_s: ${EQ_BUDGET_S:-3600}
report_json: 'report.json'
JOB

cd "$dir/eq" && eqcheck --config job.yaml > eq.log 2>&1
rc=$?
echo $rc > status
exit $rc
