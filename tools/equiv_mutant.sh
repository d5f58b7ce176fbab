#!/usr/bin/env bash
# Equivalence of one planted fault

set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: tools/equiv_mutant.sh ID BUILD THREADS LIBERTY..." >&2
  exit 4
fi
id=$1
build=$2
threads=$3
shift 3
libs=("$@")

# Find the row's module
file=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' dv/mutants/mutants.tsv)
if [ -z "$file" ]; then
  echo "equiv-mutant: no row $id in dv/mutants/mutants.tsv" >&2
  exit 4
fi
top=$(basename "$file" .sv)
repo=$(pwd -P)
work=$build/equiv/$id
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)

# Write the faulty copy
python3 scripts/mutants.py copy "$id" "$work"

sources() {
  local rtl=$1
  echo "$rtl/zt_pkg.sv"
  for package in "$rtl"/*_pkg.sv; do
    [ "$package" = "$rtl/zt_pkg.sv" ] || echo "$package"
  done
  echo "$rtl/$(basename "$file")"
  echo "-y $rtl -y $rtl/lib -y $rtl/macros +libext+.sv"
}

lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done

# Reference of the unchanged module
echo "equiv-mutant: reference of $top from rtl/"
# shellcheck disable=SC2046
gatesyn ref --top "$top" -o "$work/in/ref.v" --findings "$work/in/ref.findings" \
  $(sources "$repo/rtl") > "$work/ref.log" 2>&1

# Synthesize the faulty copy. The period is loose because timing is not judged here.
echo "equiv-mutant: synthesis of $top with $id applied"
# shellcheck disable=SC2046
TMPDIR=/tmp gatesyn --top "$top" "${lib_flags[@]}" --period 2000 --same-polarity \
  --threads "$threads" --stages "$work/in/stages" -o "$work/in/net.v" \
  $(sources "$work/rtl") > "$work/synth.log" 2>&1

# Write the job. The check runs in the work folder, with its inputs one folder below.
{
  echo "input_paths: [in/ref.v, in/net.v]"
  echo "verilog_design1_top: $top"
  echo "verilog_design2_top: $top"
  printf 'liberty_files: [%s]\n' "$(IFS=,; echo "${libs[*]}" | sed 's/,/, /g')"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: [clk]"
  echo "hints: [in/stages]"
  echo "budget_wall_s: 1800"
  echo "report_json: report.json"
  echo "log_file: check.log"
} > "$work/job.yaml"

echo "equiv-mutant: checking the netlist of $id against the unchanged $top"
status=0
(cd "$work" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
grep -m1 'Verdict' "$work/run.log" || tail -3 "$work/run.log"
case $status in
  0) echo "equiv-mutant: $id is equivalent to the unchanged RTL (exit 0)" ;;
  1) echo "equiv-mutant: $id is not equivalent (exit 1)" ;;
  2) echo "equiv-mutant: no answer for $id (exit 2), which is no proof" ;;
  *) echo "equiv-mutant: the check did not run (exit $status), see $work/run.log" ;;
esac
exit $status
