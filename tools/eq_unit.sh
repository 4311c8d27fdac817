#!/bin/sh
# Equivalence check of one routed unit against its RTL
set -u
top="$1"
netlist="$2"
work="$3"
file_list="$4"
shift 4
status=0

echo "eq: $top, $(basename "$netlist") against the RTL"
mkdir -p "$work/in"
rm -f "$work/in/net.v" "$work/in/ref.v" "$work/eq.log" "$work/eq.json"
if [ ! -s "$netlist" ]; then
  echo "eq: FAILED: no netlist $netlist"
  exit 1
fi
cp "$netlist" "$work/in/net.v"

# Write the reference, with the unit's parameters and the macros as boxes
ref_args="--top $top"
for param in "$@"; do
  ref_args="$ref_args -G $param"
done
for macro in $MR_MACRO_NAMES; do
  ref_args="$ref_args --blackbox $macro"
done
gatesyn ref $ref_args -o "$work/in/ref.v" --findings "$work/in/ref.found" \
  -f "$file_list" ${MR_MACRO_MODELS:-} > "$work/ref.log" 2>&1 || {
  tail -20 "$work/ref.log"
  echo "eq: FAILED: no reference for $top"
  exit 1
}

# Write the job: the macros come from the box file and are compared at their
# pins, so their Liberty files are left out
libs=""
for lib in $SYN_LIBS; do
  case " $MR_MACRO_NAMES " in
    *" $(basename "$lib" .lib) "*) continue ;;
  esac
  libs="$libs${libs:+, }'$lib'"
done
hints=""
[ -d "$work/in/st" ] && hints="hints: ['in/st']"
cat > "$work/job.yaml" <<JOB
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
report_json: eq.json
budget_wall_s: ${EQ_WALL_S:-1800}
threads: ${EQ_THREADS:-2}
$hints
JOB

# Only exit 0 is a proof
started=$(date +%s)
(cd "$work" && eqcheck --config job.yaml > eq.log 2>&1)
status=$?
elapsed=$(($(date +%s) - started))
sed -n 's/.*Verdict: \([^:]*\).*/eq:   verdict \1/p' "$work/eq.log" | tail -1
if [ $status -eq 0 ]; then
  echo "eq: $top proved equal in $elapsed s"
else
  echo "eq: FAILED: $top, exit $status after $elapsed s (see $work/eq.log)"
fi
exit $status
