#!/usr/bin/env bash
# usage: tools/block_eq.sh FOLDER REFERENCE NETLIST STAGES TOP LIBERTY...
set -euo pipefail
folder=$1
reference=$2
netlist=$3
stages=$4
top=$5
shift 5

# The checker refuses inputs in its working folder and paths through a
# link, so the inputs are copied one folder below its real working folder.
mkdir -p "$folder"
folder=$(realpath "$folder")
rm -rf "$folder/in" "$folder/result.txt"
mkdir -p "$folder/in"
cp "$reference" "$folder/in/ref.v"
cp "$reference.boxes" "$folder/in/ref.v.boxes"
cp "$netlist" "$folder/in/net.v"
cp -r "$stages" "$folder/in/st"

# Where the reference holds an x (a read past an array's end, say) or an
# undriven net, the netlist may give any value there. Such a pass is told
# apart as equivalent-x, because it claims less.
golden_x=free
if grep -qE "^(x|undriven|full_case|parallel_case) " "$reference.found"; then
  golden_x=dont_care
fi

libs=$(printf "'%s', " "$@")
cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/st']
threads: 4
budget_wall_s: 3600
JOB

cd "$folder"
status=0
eqcheck --config job.yaml > eq.log 2>&1 || status=$?
# Only exit 0 is a proof. A difference, no answer or a refused input fails.
case $status in
  0) result=equivalent$([ $golden_x = free ] || echo -x) ;;
  1) result=different ;;
  2) result=undecided ;;
  *) result=failed ;;
esac
echo "$result" > result.txt
grep -i "verdict" eq.log | tail -1 || true
exit $status
