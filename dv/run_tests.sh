#!/bin/bash
# Run the tests of a list file
#
# List lines: NAME FILELIST TOP SEED FLAGS [PLUSARGS...]
# FLAGS is "-" or a comma list of: xfail (known to fail, reported only),
# randinit=MODULE (random initial state in MODULE).
#
# With the list alone, JOBS tests run at once and the totals follow. make
# check calls the three steps one by one instead, with one make target a test:
#   run_tests.sh LIST --prepare     empty the caches and the old results
#   run_tests.sh LIST --one NAME    run one test
#   run_tests.sh LIST --report      print the totals, fail on any failure
# SIM_CACHE holds the simulator's cache option with @DIR@ for its folder: the
# tests of one bench configuration then share one build.
set -u
list="$1"
mode="${2:-all}"
build="${BUILD_DIR:-build/test}"
jobs="${JOBS:-2}"
cache_option="${SIM_CACHE:-}"
mkdir -p "$build"

run_one() {
  name="$1"; flist="$2"; top="$3"; seed="$4"; flags="$5"; shift 5
  log="$build/$name.log"
  extra=""
  case ",$flags," in
    *,randinit=*)
      module=$(echo "$flags" | tr ',' '\n' | sed -n 's/^randinit=//p')
      extra=$(printf '%s' "$SIM_RANDINIT" | sed "s/@SEED@/$seed/g; s/@MODULE@/$module/g")
      ;;
  esac

  # One cache a bench configuration: file list, top, parameters and build options
  if [ -n "$cache_option" ]; then
    params=""
    for arg in "$@"; do case "$arg" in -G*) params="$params $arg" ;; esac; done
    key=$(printf '%s %s %s %s' "$flist" "$top" "$params" "$extra" | cksum | cut -d' ' -f1)
    mkdir -p "$build/cache/$key"
    extra="$extra $(printf '%s' "$cache_option" | sed "s|@DIR@|$build/cache/$key|g")"
  fi
  echo "test: $name started"
  mkdir -p "$build/$name.cap"
  start=$(date +%s)
  # shellcheck disable=SC2086
  eval "$SIM_RUN $extra -f $flist --top $top --seed $seed +CAPTURE_DIR=$build/$name.cap $*" > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log"; then
    verdict=pass
  else
    verdict=fail
  fi
  case ",$flags," in *,xfail,*) verdict="x$verdict" ;; esac
  echo "$verdict $name" > "$build/$name.result"
  echo "test: $name $verdict (exit $rc) in $(($(date +%s) - start)) s"
}

# Start every run with empty caches, so that no build of older sources is used
prepare() {
  rm -rf "$build/cache"
  mkdir -p "$build/cache"
  rm -f "$build"/*.result
  grep -v '^[[:space:]]*#' "$list" | grep -v '^[[:space:]]*$' > "$build/list.txt"
}

report() {
  passed=$(grep -l '^pass ' "$build"/*.result 2>/dev/null | wc -l)
  failed=$(grep -l '^fail ' "$build"/*.result 2>/dev/null | wc -l)
  xfailed=$(grep -l '^xfail ' "$build"/*.result 2>/dev/null | wc -l)
  xpassed=$(grep -l '^xpass ' "$build"/*.result 2>/dev/null | wc -l)
  expected=$(wc -l < "$build/list.txt")
  ran=$(ls "$build"/*.result 2>/dev/null | wc -l)
  for f in "$build"/*.result; do
    [ -e "$f" ] || continue
    case "$(cut -d' ' -f1 "$f")" in fail) echo "FAILED: $(cut -d' ' -f2 "$f") (log $build/$(cut -d' ' -f2 "$f").log)";; esac
  done
  echo "known issues: $xfailed failing as listed, $xpassed now passing"
  if [ "$ran" -ne "$expected" ]; then
    echo "error: $expected tests listed, $ran reported"
    failed=$((failed + expected - ran))
  fi
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ] && [ "$expected" -gt 0 ]
}

case "$mode" in
  --prepare)
    prepare
    exit 0
    ;;
  --one)
    line=$(awk -v name="$3" '$1 == name' "$build/list.txt")
    if [ -z "$line" ]; then
      echo "test: $3 is not in $list"
      echo "fail $3" > "$build/$3.result"
      exit 0
    fi
    # shellcheck disable=SC2086
    run_one $line
    exit 0
    ;;
  --report)
    report
    exit
    ;;
esac

# Longest first: the more engines a top-level test has, the earlier it starts
prepare
awk '{
  weight = ($1 ~ /^top_/) ? 2 : 0
  for (i = 6; i <= NF; i++) if ($i ~ /^-GNODES=/) weight = substr($i, 9) + 0
  print weight "\t" $0
}' "$build/list.txt" | sort -s -t "$(printf '\t')" -k1,1nr | cut -f2- > "$build/order.txt"

# JOBS tests at once
while read -r line; do
  while [ "$(jobs -pr | wc -l)" -ge "$jobs" ]; do wait -n; done
  # shellcheck disable=SC2086
  run_one $line &
done < "$build/order.txt"
wait
report
