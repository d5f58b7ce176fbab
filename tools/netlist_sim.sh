#!/usr/bin/env bash
# Four-state simulation of the synthesized netlist

set -euo pipefail

if [ $# -lt 5 ]; then
  echo "usage: tools/netlist_sim.sh reset_x|cluster NETLIST WORK CELL_MODELS PARAMS [PLUSARGS]" >&2
  exit 4
fi
kind=$1
netlist=$2
work=$3
cells=$4
params=$5
plusargs=${6:-}
mkdir -p "$work"

# Rename the netlist's top, so that the wrapper can carry the RTL's name and parameters
echo "netlist-sim: taking $netlist"
sed -e 's/^module zt_cluster(/module zt_cluster_netlist(/' "$netlist" > "$work/zt_cluster_netlist.v"
grep -q '^module zt_cluster_netlist(' "$work/zt_cluster_netlist.v" || {
  echo "netlist-sim: no module zt_cluster in $netlist" >&2
  exit 4
}

# Name the parameter set of the netlist for the wrapper's check
defines=()
param_flags=()
for word in $params; do
  defines+=("-DZT_NETLIST_${word}")
  param_flags+=("-G${word}")
done

# Cell models without timing, the macros' own models and the packages ahead of the rest
sources=(rtl/zt_pkg.sv rtl/zt_ptw_pkg.sv)
sources+=("$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v")
sources+=(rtl/macros/fakeram_256x128.sv rtl/macros/fakeram7_64x256.sv)
sources+=(dv/gate/zt_cluster_netlist_wrap.sv "$work/zt_cluster_netlist.v")

case $kind in
  reset_x)
    top=tb_reset_x
    sources+=(dv/gate/tb_reset_x.sv)
    ;;
  cluster)
    top=tb_cluster
    while read -r line; do
      line=${line%%//*}
      [ -n "${line// /}" ] && sources+=("$line")
    done < dv/tb/tests/files.f
    ;;
  *)
    echo "netlist-sim: unknown run $kind" >&2
    exit 4
    ;;
esac

plus=()
for word in ${plusargs//,/ }; do
  plus+=("$word")
done
seed=1
for word in "${plus[@]}"; do
  case $word in +seed=*) seed=${word#+seed=} ;; esac
done

echo "netlist-sim: $top on the netlist ($params) ${plus[*]}"
status=0
poppy sim -nospecify --timescale 1ns/1ps +incdir+dv/model +incdir+dv/tb --top "$top" \
  --seed "$seed" "${defines[@]}" "${param_flags[@]}" "${sources[@]}" "${plus[@]}" \
  > "$work/$kind.log" 2>&1 || status=$?
tail -25 "$work/$kind.log"

# Pass only on exit 0 and the testbench's own PASS line
if [ $status -ne 0 ] || ! grep -q '^PASS' "$work/$kind.log"; then
  echo "netlist-sim: $kind FAILED (exit $status), see $work/$kind.log"
  exit 1
fi
echo "netlist-sim: $kind passed"
