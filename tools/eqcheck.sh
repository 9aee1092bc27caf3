#!/usr/bin/env bash
# Equivalence of the synthesized netlist with the RTL, called through EQ_CHECK in tools.mk
# eqcheck.sh TOP WORK_DIR NETLIST STAGES_DIR INCLUDE_DIR "DEFINES" "EXTRA_SOURCES" FILE_LIST LIBERTY...
set -euo pipefail

top=$1
work=$2
netlist=$3
stages=$4
include_dir=$5
defines=$6
extra_sources=$7
file_list=$8
shift 8
libs=("$@")
[ ${#libs[@]} -gt 0 ] || { echo "eqcheck.sh: no Liberty files"; exit 1; }

# eqcheck refuses inputs in its own folder and paths through links, so the
# inputs go one folder below a resolved working folder
rm -rf "$work"
mkdir -p "$work/out"
work=$(realpath "$work")
cp "$netlist" "$work/out/net.v"
cp -r "$stages" "$work/out/st"

# Reference from the same sources and defines as synthesis
lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done
define_flags=()
for name in $defines; do
  define_flags+=(-D "$name")
done
# shellcheck disable=SC2086
gatesyn ref --top "$top" "${lib_flags[@]}" -I "$include_dir" "${define_flags[@]}" \
  -o "$work/out/ref.v" --findings "$work/out/findings.txt" -f "$file_list" $extra_sources \
  > "$work/ref.log" 2>&1 || { cat "$work/ref.log"; exit 1; }

# An unknown in the reference would need dont_care, under which it matches
# anything, so we stop rather than prove less than the RTL says
if grep -Eq '^(x|z|undriven|full_case|parallel_case|stop) ' "$work/out/findings.txt"; then
  grep -E '^(x|z|undriven|full_case|parallel_case|stop) ' "$work/out/findings.txt" | head -20
  echo "eqcheck.sh: the reference has unknowns"
  exit 1
fi

lib_list=""
for lib in "${libs[@]}"; do
  lib_list="$lib_list'$lib', "
done
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['out/ref.v', 'out/ref.v.boxes']
  - ['out/net.v', 'out/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['out/st']
budget_wall_s: ${EQCHECK_BUDGET_S:-1200}
report_json: 'report.json'
EOF
# EQCHECK_THREADS caps the checker's threads on a shared machine
if [ -n "${EQCHECK_THREADS:-}" ]; then
  echo "threads: $EQCHECK_THREADS" >> "$work/job.yaml"
fi

# Exit 0 is a proof. 1 is a difference, 2 no answer, 3 to 5 a refused input or
# a failed run, and each of them fails the target.
cd "$work"
status=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
grep -E "Verdict|No difference|difference" eqcheck.log | tail -n 5 || true
if [ "$status" -ne 0 ]; then
  tail -n 20 eqcheck.log
  echo "FAIL equivalence of $top (exit $status)"
  exit 1
fi
echo "PASS equivalence of $top"
