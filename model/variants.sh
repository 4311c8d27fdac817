#!/usr/bin/env bash
# Protocol model variants
#
# Each line below sets constants of model/mr_protocol.m and names the result
# that the checker must reach: "fail" for a variant with one rule removed,
# "pass" for a configuration that must still hold or a rule that the model
# cannot show to be needed. Run from the repository root. MODEL_THREADS sets
# the checker's threads (default 2).
set -u

root=${MR_ROOT:-$(pwd)}
out=${BUILD:-$root/build}/model/variants
threads=${MODEL_THREADS:-2}
mkdir -p "$out"

cases=(
  "pass base"
  "pass no_limit LIMIT_RETRIES"
  "fail dup_below RULE_DUP_BELOW LIMIT_RETRIES"
  "fail ack_range RULE_ACK_RANGE"
  "fail epoch RULE_EPOCH"
  "fail sent_only RULE_SENT_ONLY"
  "fail replay_cache RULE_REPLAY_CACHE"
  "fail first_resp RULE_FIRST_RESP"
  "fail rearm RULE_REARM"
  "fail land_at_down RULE_LAND_AT_DOWN"
  "fail sack_holes RULE_SACK_HOLES"
  "pass ack_to_next RULE_ACK_TO_SENT"
)

failures=0
for line in "${cases[@]}"; do
  read -r want name consts <<< "$line"
  src=$out/$name.m

  # Turn the named constants off
  cp "$root/model/mr_protocol.m" "$src"
  for c in $consts; do
    sed -i "s/^  $c: true;/  $c: false;/" "$src"
    grep -q "^  $c: false;" "$src" || { echo "variants: $name: no constant $c"; exit 1; }
  done

  # Build and check
  rumur --threads "$threads" --output "$out/$name.c" "$src" > "$out/$name.rumur.log" 2>&1 &&
    cc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread ||
    { echo "variants: $name: build failed"; failures=$((failures + 1)); continue; }
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1
  rc=$?

  # Compare with the expected result
  if grep -q "No error found" "$out/$name.log" && [ $rc -eq 0 ]; then
    got=pass
    what=$(grep -o '[0-9]* states, [0-9]* rules fired in [0-9]*s' "$out/$name.log" | tail -1)
  elif grep -qE "(failed|violated|deadlock)" "$out/$name.log"; then
    got=fail
    what=$(grep -m1 -E "(failed|violated|deadlock)" "$out/$name.log" | sed 's/^[[:space:]]*//')
  else
    got=undecided
    what="exit $rc"
  fi
  if [ "$got" = "$want" ]; then
    echo "variants: $name: $got as expected ($what)"
  else
    echo "variants: $name: $got, expected $want ($what)"
    failures=$((failures + 1))
  fi
done

[ $failures -eq 0 ] && echo "variants: all as expected" || { echo "variants: $failures not as expected"; exit 1; }
