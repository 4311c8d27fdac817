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
estimate=$(grep -m1 "\[FLOW-040\]" "$log")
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

# Cells and macros by unit: the instances below the engine and each lane
netlist="${log%.log}.v"
if [ ! -s "$netlist" ]; then
  fail "no netlist $netlist for the count by unit"
else
  echo "synth: cells and macros by unit (cells, share, macros, unit)"
  awk -v macros="$*" '
    BEGIN {n = split(macros, m, " "); for (i = 1; i <= n; i++) is_macro[m[i]] = 1}
    /^  [A-Za-z0-9_]+ [^ (]+ +\(/ {
      name = $2; sub(/^\\/, "", name)
      unit = ""
      if (match(name, /^u_engine\./)) {unit = "engine"; name = substr(name, RLENGTH + 1)}
      if (match(name, /^g_lane\[[0-9]+\]\.u_lane\./)) {
        unit = "lane " substr(name, 8, index(name, "]") - 8); name = substr(name, RLENGTH + 1)
      }
      dot = index(name, ".")
      if (dot > 0) unit = (unit == "" ? "" : unit " ") substr(name, 1, dot - 1)
      else unit = (unit == "" ? "top" : unit) " own logic"
      cells[unit]++; total++
      if ($1 in is_macro) macro_count[unit]++
    }
    END {
      for (u in cells) printf "  %8d %5.1f%% %4d  %s\n", cells[u], 100 * cells[u] / total, macro_count[u], u
    }
  ' "$netlist" | sort -k1,1nr | tee "${log%.log}.units"
  awk '$2 + 0 > 25 {$1 = $2 = $3 = ""; sub(/^ +/, ""); print "synth: " $0 " holds more than a quarter of the cells"}' \
    "${log%.log}.units"
  [ -s "${log%.log}.units" ] || fail "no cells counted by unit"
fi

grep -m1 "^synth: run time" "$log"
exit $status
