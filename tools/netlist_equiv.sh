#!/usr/bin/env bash
# Equivalence of a routed netlist with the RTL

set -euo pipefail

if [ $# -lt 6 ]; then
  echo "usage: tools/netlist_equiv.sh NETLIST STAGES WORK THREADS PARAMS LIBERTY..." >&2
  echo "(the macros' Liberty files among the others)" >&2
  exit 4
fi
netlist=$1
stages=$2
work=$3
threads=$4
params=$5
shift 5
libs=("$@")
macros=(fakeram_256x128 fakeram7_64x256)

for path in "$netlist" "$stages"; do
  [ -e "$path" ] || { echo "netlist-equiv: $path is missing" >&2; exit 4; }
done
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)

# Reference of the RTL at the netlist's parameters, the macros kept as boxes. Their Liberty
# models, which have no function, make them boxes in the netlist and the synthesis stages too.
param_flags=()
for word in $params; do
  param_flags+=("-G$word")
done
box_flags=()
for macro in "${macros[@]}"; do
  box_flags+=(--blackbox "$macro")
done
echo "netlist-equiv: reference of zt_cluster ($params)"
gatesyn ref --top zt_cluster "${param_flags[@]}" "${box_flags[@]}" --threads "$threads" \
  -o "$work/in/ref.v" --findings "$work/in/ref.findings" \
  -f rtl/zt_cluster.f rtl/macros/fakeram_256x128.sv rtl/macros/fakeram7_64x256.sv \
  > "$work/ref.log" 2>&1 || { tail -20 "$work/ref.log"; echo "netlist-equiv: no reference"; exit 4; }
echo "netlist-equiv: findings of the reference by kind"
awk '{ print $1 }' "$work/in/ref.findings" | sort | uniq -c

# An x of the RTL (such as a read past the end of an array) may take any value in the netlist,
# so such a reference is compared with golden_x dont_care, and the x findings are printed
golden_x=free
if grep -q '^x ' "$work/in/ref.findings"; then
  golden_x=dont_care
  echo "netlist-equiv: the reference holds x, so golden_x is dont_care:"
  grep '^x \|^warning ' "$work/in/ref.findings"
fi

# The inputs sit one folder below the folder where the check runs, with no symbolic link
cp "$netlist" "$work/in/net.v"
cp -r "$(cd "$stages" && pwd -P)" "$work/in/stages"

{
  echo "input_paths: [in/ref.v, in/net.v]"
  echo "verilog_design1_top: zt_cluster"
  echo "verilog_design2_top: zt_cluster"
  printf 'liberty_files: [%s]\n' "$(IFS=,; echo "${libs[*]}" | sed 's/,/, /g')"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: [clk]"
  echo "hints: [in/stages]"
  echo "threads: $threads"
  echo "budget_wall_s: 3600"
  echo "report_json: report.json"
  echo "log_file: check.log"
} > "$work/job.yaml"

echo "netlist-equiv: checking $netlist against the RTL"
status=0
(cd "$work" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
grep -m1 'Verdict' "$work/run.log" || tail -5 "$work/run.log"
case $status in
  0) echo "netlist-equiv: the netlist is equivalent to the RTL (exit 0)" ;;
  1) echo "netlist-equiv: the netlist is NOT equivalent to the RTL (exit 1)" ;;
  2) echo "netlist-equiv: no answer (exit 2), which is no proof" ;;
  *) echo "netlist-equiv: the check did not run (exit $status), see $work/run.log" ;;
esac
exit $status
