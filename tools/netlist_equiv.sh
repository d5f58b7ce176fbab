#!/usr/bin/env bash
# Equivalence of a routed netlist with the RTL, unit by unit

set -uo pipefail

if [ $# -lt 6 ]; then
  echo "usage: tools/netlist_equiv.sh NETLIST WORK THREADS PARAMS UNITS LIBERTY..." >&2
  echo "(UNITS are the modules that the netlist keeps; the macros' Liberty files among the others)" >&2
  exit 4
fi
netlist=$1
work=$2
threads=$3
params=$4
units=($5)
shift 5
libs=("$@")
macros=(fakeram_256x128 fakeram7_64x256)
budget=${EQUIV_BUDGET:-3600}
top=zt_cluster

[ -e "$netlist" ] || { echo "netlist-equiv: $netlist is missing" >&2; exit 4; }
rm -rf "$work"
mkdir -p "$work"
work=$(cd "$work" && pwd -P)

# Parameter of the cluster that each module takes, as the tops pass them down
declare -A param_names=(
  [zt_cluster]="CORES DTLB_ENTRIES WALK_CTX SQ_DEPTH"
  [zt_slice]="DTLB_ENTRIES WALK_CTX"
  [zt_dtlb]="ENTRIES=DTLB_ENTRIES"
  [zt_ptw]="WALK_CTX"
  [zt_ptw_step]="WALK_CTX"
  [zt_ptw_issue]="WALK_CTX"
  [zt_ptw_atomic]="WALK_CTX"
  [zt_ptw_ctx]="WALK_CTX"
  [zt_pref]="WALK_CTX"
  [zt_hub]="CORES SQ_DEPTH DTLB_ENTRIES WALK_CTX"
)

declare -A cluster_values=()
for word in $params; do
  cluster_values[${word%%=*}]=${word#*=}
done

# Name the unit of a module of the netlist. The layout writes a copy of a unit that it changed in
# one place alone under a name of its own, the unit's name and more (such as
# zt_rst_sync_u_hold_core), and synthesis marks its copies with a dollar sign.
unit_of() {
  local module=$1 unit best=""
  if [ "$module" = "$top" ] || [[ " ${units[*]} " == *" $module "* ]]; then
    echo "$module"
    return
  fi
  for unit in "${units[@]}"; do
    if [[ "$module" == "$unit"_* || "$module" == "$unit"\$* ]] && [ ${#unit} -gt ${#best} ]; then
      best=$unit
    fi
  done
  echo "$best"
}

# List the modules of the netlist, which must be the top and the kept units or their copies
mapfile -t modules < <(sed -n 's/^module \\\{0,1\}\([^ (]*\).*/\1/p' "$netlist")
echo "netlist-equiv: ${#modules[@]} modules in $netlist"
declare -A module_unit=()
for module in "${modules[@]}"; do
  module_unit[$module]=$(unit_of "$module")
  if [ -z "${module_unit[$module]}" ]; then
    echo "netlist-equiv: module $module of the netlist is neither the top nor a kept unit" >&2
    exit 4
  fi
  [ "${module_unit[$module]}" != "$module" ] && echo "netlist-equiv: $module is a copy of ${module_unit[$module]}"
done
for unit in "$top" "${units[@]}"; do
  [[ " ${module_unit[*]} " == *" $unit "* ]] || {
    echo "netlist-equiv: the netlist has no module $unit, so its hierarchy was not kept" >&2
    exit 4
  }
done

# Write one module of the netlist to a file of its own. Cells with no connection (taps, fill
# and decaps of the layout) are left out, because the libraries have no model of them, and the
# copies of a unit that it holds take the unit's name, so that they meet the unit's box. The
# layout escapes a name with a dollar sign, which the module's own header loses here.
extract_module() {
  local copies="" module
  for module in "${modules[@]}"; do
    [ "${module_unit[$module]}" != "$module" ] && copies+="$module=${module_unit[$module]} "
  done
  awk -v name="$1" -v copies="$copies" '
    BEGIN {
      n = split(copies, pair, " ")
      for (i = 1; i <= n; i++) { split(pair[i], side, "="); unit[side[1]] = side[2] }
    }
    /^module / {
      split($2, word, "("); plain = word[1]; sub(/^\\/, "", plain); keep = (plain == name)
      if (keep) { $0 = "module " name " (" substr($0, index($0, "(") + 1) }
    }
    keep && /^ *[A-Za-z][A-Za-z0-9_]* [^ ]+ \(\);$/ { dropped++; next }
    keep && $0 ~ /^ / {
      plain = $1; sub(/^\\/, "", plain)
      if (plain in unit) { at = index($0, $1); $0 = substr($0, 1, at - 1) unit[plain] substr($0, at + length($1)) }
    }
    keep { print }
    /^endmodule/ { keep = 0 }
    END { printf "%d\n", dropped > "/dev/stderr" }
  ' "$netlist" > "$2" 2> "$2.dropped"
}

# Prove one module of the netlist against the reference of its unit, the other units and the
# macros kept as boxes. Print one line of the result table.
prove() {
  local module=$1 unit=${module_unit[$1]}
  local dir=$work/$module
  mkdir -p "$dir/in"

  local param_flags=() word name value
  for word in ${param_names[$unit]:-}; do
    name=${word%%=*}
    value=${cluster_values[${word#*=}]:-}
    [ -n "$value" ] && param_flags+=("-G$name=$value")
  done
  local box_flags=()
  for name in "${macros[@]}" "${units[@]}"; do
    [ "$name" != "$unit" ] && box_flags+=(--blackbox "$name")
  done

  local start=$SECONDS status=0 verdict
  if ! gatesyn ref --top "$unit" "${param_flags[@]}" "${box_flags[@]}" --threads "$threads" \
      -o "$dir/in/ref.v" --findings "$dir/in/ref.findings" \
      -f rtl/zt_cluster.f rtl/macros/fakeram_256x128.sv rtl/macros/fakeram7_64x256.sv \
      > "$dir/ref.log" 2>&1; then
    echo "$module	no reference	$((SECONDS - start))"
    return
  fi

  # The macros are boxes by their Liberty models, which a declaration would shadow, so only the
  # units stay in the file of boxes
  awk -v macros="${macros[*]}" '
    BEGIN { split(macros, list, " "); for (i in list) macro[list[i]] = 1 }
    /^\(\* blackbox \*\)$/ { held = $0; next }
    /^module / { split($2, word, "("); skip = (word[1] in macro) }
    !skip && held != "" { print held }
    { held = "" }
    !skip { print }
    /^endmodule/ { skip = 0 }
  ' "$dir/in/ref.v.boxes" > "$dir/in/boxes.v"

  # An x of the RTL may take any value in the netlist, so such a reference is compared with
  # golden_x dont_care
  local golden_x=free
  grep -q '^x \|^undriven \|^full_case \|^parallel_case ' "$dir/in/ref.findings" && golden_x=dont_care

  # Name the clock only where the module has one, as the walker's decoders have none
  extract_module "$module" "$dir/in/net.v"
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/boxes.v']"
    echo "  - ['in/net.v', 'in/boxes.v']"
    echo "verilog_design1_top: $unit"
    echo "verilog_design2_top: '$module'"
    printf 'liberty_files: [%s]\n' "$(IFS=,; echo "${libs[*]}" | sed 's/,/, /g')"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    grep -q '^ *input clk;' "$dir/in/net.v" && echo "clock: [clk]"
    echo "threads: $threads"
    echo "budget_wall_s: $budget"
    echo "report_json: report.json"
    echo "log_file: check.log"
  } > "$dir/job.yaml"

  (cd "$dir" && timeout $((budget + 300)) eqcheck --config job.yaml > run.log 2>&1) || status=$?
  case $status in
    0) verdict="proved" ;;
    1) verdict="not equivalent" ;;
    2) verdict="no answer" ;;
    124) verdict="time-out" ;;
    *) verdict="did not run (exit $status)" ;;
  esac
  echo "$module	$verdict	$((SECONDS - start))"
}

# Prove the units, then the top's own logic, or only the modules that EQUIV_ONLY names
selected=("${modules[@]}")
if [ -n "${EQUIV_ONLY:-}" ]; then
  selected=($EQUIV_ONLY)
fi
# Run up to EQUIV_JOBS proofs at once (2 unless given), and write their lines in the order of
# the netlist
jobs_max=${EQUIV_JOBS:-2}
running=0
for module in "${selected[@]}"; do
  [ "$module" = "$top" ] && continue
  echo "netlist-equiv: proving $module"
  { prove "$module" > "$work/$module.line"; cat "$work/$module.line"; } &
  running=$((running + 1))
  if [ "$running" -ge "$jobs_max" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait
if [[ " ${selected[*]} " == *" $top "* ]]; then
  echo "netlist-equiv: proving $top with the units as boxes"
  prove "$top" | tee "$work/$top.line"
fi
printf 'module\tresult\tseconds\n' > "$work/results.tsv"
for module in "${selected[@]}"; do
  [ "$module" = "$top" ] && continue
  cat "$work/$module.line" >> "$work/results.tsv"
done
[[ " ${selected[*]} " == *" $top "* ]] && cat "$work/$top.line" >> "$work/results.tsv"

# Pass only if every module is proved
echo "netlist-equiv: results (also in $work/results.tsv)"
column -t -s $'\t' "$work/results.tsv"
failed=$(awk -F'\t' 'NR > 1 && $2 !~ /^proved/' "$work/results.tsv" | wc -l)
if [ "$failed" -ne 0 ]; then
  echo "netlist-equiv: $failed modules not proved, which is no proof of the netlist"
  exit 1
fi
if [ -n "${EQUIV_ONLY:-}" ]; then
  echo "netlist-equiv: only $EQUIV_ONLY were checked, which is no proof of the netlist"
  exit 1
fi
echo "netlist-equiv: every module of the netlist is equivalent to its RTL"
