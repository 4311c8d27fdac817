#!/bin/sh
# Run the tests of a list file in parallel and report the totals
#
# List lines: NAME FILELIST TOP SEED FLAGS [PLUSARGS...]
# FLAGS is "-" or a comma list of: xfail (known to fail, reported only),
# randinit=MODULE (random initial state in MODULE).
set -u
list="$1"
build="${BUILD_DIR:-build/test}"
jobs="${JOBS:-2}"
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
  echo "test: $name started"
  mkdir -p "$build/$name.cap"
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
  echo "test: $name $verdict (exit $rc)"
}

rm -f "$build"/*.result
grep -v '^[[:space:]]*#' "$list" | grep -v '^[[:space:]]*$' > "$build/list.txt"
while read -r line; do
  # shellcheck disable=SC2086
  (run_one $line) &
  while [ "$(jobs -r | wc -l)" -ge "$jobs" ]; do sleep 1; done
done < "$build/list.txt"
wait

passed=$(grep -l '^pass ' "$build"/*.result 2>/dev/null | wc -l)
failed=$(grep -l '^fail ' "$build"/*.result 2>/dev/null | wc -l)
xfailed=$(grep -l '^xfail ' "$build"/*.result 2>/dev/null | wc -l)
xpassed=$(grep -l '^xpass ' "$build"/*.result 2>/dev/null | wc -l)
expected=$(wc -l < "$build/list.txt")
ran=$(ls "$build"/*.result 2>/dev/null | wc -l)
for f in "$build"/*.result; do
  case "$(cut -d' ' -f1 "$f")" in fail) echo "FAILED: $(cut -d' ' -f2 "$f") (log $build/$(cut -d' ' -f2 "$f").log)";; esac
done
echo "known issues: $xfailed failing as listed, $xpassed now passing"
if [ "$ran" -ne "$expected" ]; then
  echo "error: $expected tests listed, $ran reported"
  failed=$((failed + expected - ran))
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$expected" -gt 0 ]
