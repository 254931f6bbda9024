#!/usr/bin/env bash
# Runs each bank test (name or name:seed) on each build; prints one line per run and the total.
# The bank's checker keeps its 2,000-cycle completion bound here (one bank, its own traffic).
build=$1 dut=$2 configs=$3 tests=$4
pass=0 fail=0
for config in $configs; do
  bin=$build/$dut-$config/Vbank_tb
  for t in $tests; do
    name=${t%%:*} seed=1
    [[ $t == *:* ]] && seed=${t##*:}
    log=$build/$dut-$config/$name-$seed.log
    if [[ -x $bin ]] && timeout 120 "$bin" +test=$name +seed=$seed +verilator+seed+$seed +sva_done_bound=2000 >"$log" 2>&1 &&
       grep -q "TEST $name seed $seed PASSED" "$log"; then
      pass=$((pass + 1)); echo "PASS $dut-$config $name seed $seed"
    else
      fail=$((fail + 1)); echo "FAIL $dut-$config $name seed $seed ($log)"
      grep -m 5 "FAIL" "$log" | sed 's/^/    /'
    fi
  done
done
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
