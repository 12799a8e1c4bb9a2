#!/bin/sh
# eqcheck of one routed unit against its RTL:
# UNIT ROUTED_NETLIST WORK_FOLDER THREADS BUDGET_S "PARAMETERS" LIBRARIES...
# EQUIV_OWN_LADDER, if set, is the ladder.txt of the run that wrote the netlist
set -u
unit=$1
routed=$2
work=$3
threads=$4
budget=$5
params=$6
shift 6
libs="$*"
top=bdg_$unit
root=$(pwd)
started=$(date +%s)

rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
log=$work/result.txt

fail() {
  echo "$top: EQCHECK FAILED ($1)" | tee -a "$log"
  exit 1
}

if [ ! -s "$routed" ]; then
  fail "no routed netlist at $routed"
fi

# A unit may read files of other units from its own list
deps=""
deps_options=""
if [ -f "rtl/${unit}_deps.f" ]; then
  deps="rtl/${unit}_deps.f"
  deps_options="-f rtl/${unit}_deps.f"
fi

# Stages of the current RTL
# synth.tcl has no switch for the stages, so its synthesize call is wrapped
# here. The stages only guide the search, and eqcheck believes nothing in them.
TMPDIR=/tmp SYN_TOP=$top SYN_LISTS="rtl/common.f $deps rtl/$unit.f rtl/ram_macros.f" SYN_PARAMS="$params" \
  SYN_SDC=syn/bdg_top.sdc SYN_OUT="$work/synth" SYN_THREADS=$threads SYN_STAGES="$work/in/stages" \
  gatesyn -e 'rename synthesize synthesize_plain' \
  'proc synthesize {args} {synthesize_plain {*}$args -stages $::env(SYN_STAGES)}' \
  "source $root/tools/synth.tcl" > "$work/synth.log" 2>&1 || fail "synthesis, see $work/synth.log"

# Reference
ref_options=""
for lib in $libs; do
  ref_options="$ref_options --lib $lib"
done
for param in $params; do
  ref_options="$ref_options -G $param"
done
TMPDIR=/tmp gatesyn ref --top "$top" $ref_options -D BDG_RAM_MACROS --ignore-assertions \
  -f rtl/common.f $deps_options -f "rtl/$unit.f" -f rtl/ram_macros.f \
  -o "$work/in/ref.v" --findings "$work/ref_findings.txt" > "$work/ref.log" 2>&1 \
  || fail "reference, see $work/ref.log"
grep -E '^(x|z|undriven|full_case|parallel_case|latch|async|init) ' "$work/ref_findings.txt" \
  | sed "s/^/$top: reference finding: /" | tee -a "$log"

# Where the reference holds an x (an out-of-range read of a tiled RAM, a
# default that cannot be reached), the netlist may give any value there, as
# synthesis may. A pass then says less, so the result line names it.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/ref_findings.txt"; then
  golden_x=dont_care
fi

# Inputs one folder below the job, as real files
if [ -n "${EQUIV_OWN_LADDER:-}" ]; then
  # The netlist was synthesized from other RTL, such as an earlier commit.
  # Its flip-flops take the names that the stages give them, or eqcheck
  # cannot follow the stages to it. Cells and nets stay as they are.
  matched=$(python3 "$(dirname "$0")/match_registers.py" "$EQUIV_OWN_LADDER" \
    "$work/in/stages/ladder.txt" "$routed" "$work/in/net.v") || fail "register names: $matched"
  echo "$top: $matched" | tee -a "$log"
else
  cp "$routed" "$work/in/net.v"
fi
lib_list=""
for lib in $libs; do
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

start=$(date +%s)
(cd "$work" && eqcheck --config job.yaml > run.log 2>&1)
status=$?
seconds=$(($(date +%s) - start))
tail -5 "$work/run.log"
case $status in
  0) echo "$top: EQCHECK PASSED, proof $seconds s, $(($(date +%s) - started)) s in all, golden_x $golden_x, parameters: ${params:-none}" | tee -a "$log" ;;
  1) fail "not equivalent, exit 1 after $seconds s" ;;
  2) fail "no answer, exit 2 after $seconds s of $budget, golden_x $golden_x" ;;
  *) fail "exit $status after $seconds s, see $work/run.log" ;;
esac
