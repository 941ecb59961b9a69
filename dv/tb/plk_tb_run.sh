#!/usr/bin/env bash
# Run top-level testbench scenarios in parallel
set -u
out=$1
shift

# Start each scenario with its own seed and log
pids=()
logs=()
for spec in "$@"; do
  IFS=: read -r config name seed cycles <<<"$spec"
  log="$out/$config/$name.$seed.log"

  # Give each scenario its own coverage file when TB_COV_DIR is set
  coverage=()
  if [ -n "${TB_COV_DIR:-}" ]; then
    mkdir -p "$TB_COV_DIR/$config.$name.$seed"
    coverage=(+verilator+coverage+file+"$TB_COV_DIR/$config.$name.$seed/coverage.dat")
  fi

  echo "tb: running $name on the $config build, seed $seed${TB_PLUSARGS:+ (${TB_PLUSARGS})}"

  # Flush every line to the log when extra plusargs ask for progress lines
  linebuf=()
  if [ -n "${TB_PLUSARGS:-}" ]; then
    linebuf=(stdbuf -oL)
  fi
  (cd "$out/$config" && ${linebuf[@]+"${linebuf[@]}"} ./Vplk_tb_top +test="$name" +seed="$seed" +cycles="$cycles" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" ${coverage[@]+"${coverage[@]}"} ${TB_PLUSARGS:-} \
    >"$log" 2>&1) &
  pids+=($!)
  logs+=("$log")
done

# A scenario passes only on its own closing line with no failure
passed=0
failed=0
for i in "${!pids[@]}"; do
  wait "${pids[$i]}"
  code=$?
  log=${logs[$i]}
  if [ $code -eq 0 ] && grep -q "^[0-9]* passed, 0 failed$" "$log"; then
    echo "PASS  $(basename "$log" .log)  $(grep '^[0-9]* passed' "$log" | tail -1)"
    passed=$((passed + 1))
  else
    echo "FAIL  $(basename "$log" .log)"
    grep -E "FAIL|Error|error|watchdog|passed, " "$log" | head -20
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
