#!/bin/bash
# Run top-level cases of the given groups, TOP_JOBS at a time, and tally them in index order
# usage: run_cases.sh SIM INDEX KNOWN_LIST LOG_DIR TIMEOUT "GROUPS" ["NAMES"]
set -u
export sim=$1 log_dir=$4 limit=$5
index=$2 known_list=$3 groups=$6 only=${7:-}

run_one() {
  rm -f "$log_dir/$1.dat"
  timeout "$limit" "$sim" +verilator+rand+reset+2 +verilator+error+limit+100 +case="$2" \
    +verilator+coverage+file+"$log_dir/$1.dat" > "$log_dir/$1.log" 2>&1
  return 0
}
export -f run_one

names=()
while read -r name group path; do
  case " $groups " in *" $group "*) ;; *) continue ;; esac
  if [ -n "$only" ] && [[ " $only " != *" $name "* ]]; then continue; fi
  names+=("$name")
  printf '%s %s\n' "$name" "$path"
done < "$index" | xargs -P "${TOP_JOBS:-2}" -L 1 bash -c 'run_one "$@"' _

passed=0 failed=0 known=0 fixed="" failures=""
while read -r name group path; do
  case " $groups " in *" $group "*) ;; *) continue ;; esac
  if [ -n "$only" ] && [[ " $only " != *" $name "* ]]; then continue; fi
  log=$log_dir/$name.log
  grep -h "^perf " "$log" 2>/dev/null
  listed=$(grep -c "^$name:" "$known_list")
  # Design assertions are counted instead of stopping the run, so every case reports in full
  if grep -qx PASS "$log" 2>/dev/null && ! grep -q "Assertion failed" "$log"; then
    passed=$((passed + 1))
    echo "PASS $name"
    if [ "$listed" != 0 ]; then fixed="$fixed $name"; fi
  elif [ "$listed" != 0 ]; then
    known=$((known + 1))
    echo "FAIL $name (known failing)"
  else
    failed=$((failed + 1))
    failures="$failures $name"
    echo "FAIL $name, see $log"
    grep -m 5 -e "ERROR" -e "%Error" -e "%Fatal" "$log" 2>/dev/null
  fi
done < "$index"

if [ -n "$fixed" ]; then echo "passing but listed as known failing:$fixed"; fi
if [ -n "$failures" ]; then echo "failed:$failures"; fi
echo "top: $passed passed, $failed failed, $known known failing"
[ "$failed" -eq 0 ] && [ $((passed + known)) -gt 0 ]
