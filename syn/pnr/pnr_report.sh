#!/bin/sh
# Sign-off summary of the unit layouts from the flow's reports
set -u
reports="$1"
shift
status=0

fail() {
  echo "pnr: FAILED: $*"
  status=1
}

# Read a figure from a line of the unit report
figure() {
  awk -v key="$1" -v field="$2" '$1 == key {print $field; found = 1; exit} END {if (!found) print "missing"}' "$3"
}
corner_figure() {
  awk -v corner="$1" -v key="$2" '$1 == "corner" && $2 == corner {
    for (i = 3; i < NF; i++) if ($i == key) {print $(i + 1); found = 1; exit}
  } END {if (!found) print "missing"}' "$3"
}

printf "%-18s %7s %6s %9s %8s %8s %8s %8s %5s  %s\n" unit cells macros "area um2" \
  "WC WNS" "WC WHS" "BC WNS" "BC WHS" DRC result
for unit in "$@"; do
  dir="$reports/$unit/base"
  unit_report="$dir/6_unit.rpt"
  drc_report="$dir/5_route_drc.rpt"
  finish_report="$dir/6_finish.rpt"
  unit_status=0

  # Check that every report and section is there
  for report in "$unit_report" "$drc_report" "$finish_report"; do
    [ -f "$report" ] || { fail "$unit: no report $(basename "$report")"; unit_status=1; }
  done
  if [ $unit_status -ne 0 ]; then
    printf "%-18s %s\n" "$unit" "no reports"
    continue
  fi
  grep -q "finish report_worst_slack" "$finish_report" ||
    { fail "$unit: 6_finish.rpt has no worst slack section"; unit_status=1; }

  # Read the figures
  cells=$(figure cells 2 "$unit_report")
  macros=$(figure macros 2 "$unit_report")
  area=$(figure area 2 "$unit_report")
  unrouted=$(figure unrouted_nets 2 "$unit_report")
  drc=$(grep -c "^violation type" "$drc_report")
  wc_setup=$(corner_figure WC setup "$unit_report")
  wc_hold=$(corner_figure WC hold "$unit_report")
  bc_setup=$(corner_figure BC setup "$unit_report")
  bc_hold=$(corner_figure BC hold "$unit_report")

  # Refuse missing figures, unrouted nets, DRC violations and negative slack
  for value in "$cells" "$macros" "$area" "$unrouted" "$wc_setup" "$wc_hold" "$bc_setup" "$bc_hold"; do
    [ "$value" = missing ] && { fail "$unit: a figure is missing from 6_unit.rpt"; unit_status=1; break; }
  done
  if [ $unit_status -eq 0 ]; then
    [ "$unrouted" -eq 0 ] || { fail "$unit: $unrouted nets unrouted"; unit_status=1; }
    [ "$drc" -eq 0 ] || { fail "$unit: $drc DRC violations"; unit_status=1; }
    negative=$(printf "WC setup %s\nWC hold %s\nBC setup %s\nBC hold %s\n" \
      "$wc_setup" "$wc_hold" "$bc_setup" "$bc_hold" | awk '$3 < 0 {printf "%s%s %s %s ps", sep, $1, $2, $3; sep = ", "}')
    [ -z "$negative" ] || { fail "$unit: negative slack: $negative"; unit_status=1; }
  fi

  result=pass
  [ $unit_status -eq 0 ] || { result=FAIL; status=1; }
  printf "%-18s %7s %6s %9s %8s %8s %8s %8s %5s  %s\n" "$unit" "$cells" "$macros" "$area" \
    "$wc_setup" "$wc_hold" "$bc_setup" "$bc_hold" "$drc" "$result"
done
exit $status
