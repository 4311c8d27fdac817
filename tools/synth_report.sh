#!/bin/sh
# Synthesis summary from one log
set -u
log="$1"
shift
status=0

fail() {
  echo "synth: FAILED: $*"
  status=1
}

if [ ! -s "$log" ]; then
  echo "synth: FAILED: no log $log"
  exit 1
fi

# Check that every report section is present
for section in results "worst paths" estimate "run time"; do
  grep -q "^synth: $section" "$log" || fail "report section '$section' missing"
done

# Refuse errors, unread constraints and a relaxed clock
grep -q "^ERROR" "$log" && fail "errors in the log"
grep -q "SDC-002" "$log" && fail "a constraint was not applied: $(grep -m1 'SDC-002' "$log")"
grep -q "FLOW-042" "$log" && fail "the clock was relaxed: $(grep -m1 'FLOW-042' "$log")"

# Size
awk '/^synth: results/ {on = 1; next} on && /^(cells|registers|area) / {print "synth: " $1 " " $2} /^synth: area/ {on = 0}' "$log"
for macro in "$@"; do
  count=$(awk -v m="$macro" '$3 == m {print $1; exit}' "$log")
  echo "synth: macro $macro ${count:-0}"
done

# Slack by the layout estimate, then by ideal clocks before repair
estimate=$(grep -m1 "FLOW-040" "$log")
if [ -z "$estimate" ]; then
  fail "no timing summary"
else
  echo "synth: estimate: ${estimate#*] }"
  echo "$estimate" | grep -q "is met" || fail "setup not met by the layout estimate"
fi
awk '/^worst slack/ {print "synth: ideal-clock worst slack " $3 " ps"; exit}' "$log"
awk '/^total negative slack/ {print "synth: ideal-clock total negative slack " $4 " ps"; exit}' "$log"

# Ten worst endpoints with their logic depth
echo "synth: worst paths (slack ps, cells, start, end)"
awk '
  /^synth: worst paths/ {on = 1; next}
  /^synth: estimate/ {on = 0}
  !on {next}
  /^Endpoint / {end = $2; sub(/,$/, "", end); slack = $4; cells = -1; next}
  /^Startpoint / {start = $2; sub(/,$/, "", start); next}
  / -> / {cells++}
  /slack \(/ {printf "  %9s %3d  %s -> %s\n", slack, cells, start, end}
' "$log"

# Latest paths behind the layout estimate
echo "synth: estimate paths (slack ps, cells, start, end)"
awk '
  /^synth: estimate/ {on = 1; next}
  /^synth: memories/ {on = 0}
  !on {next}
  /^Path from / {
    if (path != "") printf "  %9s %3d  %s\n", slack, cells, path
    path = $3 " -> " $5; sub(/:$/, "", path); slack = $NF; cells = -1; next
  }
  path != "" && /_ASAP7_|fakeregfile/ {cells++}
  END {if (path != "") printf "  %9s %3d  %s\n", slack, cells, path}
' "$log"

grep -m1 "^synth: run time" "$log"
exit $status
