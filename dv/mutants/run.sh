#!/usr/bin/env bash
# usage: run.sh [-j jobs] [-a] [-b] [-t seconds] [id...]
#   -a  run the rows of every unit, not only those in units.txt
#   -b  run every named test once on the unmodified RTL first
set -euo pipefail
shopt -u patsub_replacement 2>/dev/null || true

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
units_file=${MUTANT_UNITS:-$root/dv/mutants/units.txt}
waived_file=${MUTANT_WAIVED:-$root/dv/mutants/waived.tsv}
out=${MUTANT_BUILD:-$root/build/mutants}
export TMPDIR=/tmp

jobs=$(nproc)
all_units=0
baseline=0
limit=900
while getopts "j:abt:" opt; do
  case $opt in
    j) jobs=$OPTARG ;;
    a) all_units=1 ;;
    b) baseline=1 ;;
    t) limit=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

rows() {
  grep -v -e '^#' -e '^id	' -e '^[[:space:]]*$' "$table"
}

field() {
  awk -F'\t' -v id="$1" -v col="$2" '$1 == id {print $col; exit}' <(rows)
}

# one mutant, or a baseline run when the id starts with "base"
run_one() {
  local id=$1 unit file line old new testdir test
  local dir=$out/$id
  if [[ $id == base* ]]; then
    testdir=${id#base:}
    test=${testdir#*:}
    testdir=${testdir%%:*}
    dir=$out/baseline/$(echo "$testdir-$test" | tr '/' '_')
  else
    IFS=$'\t' read -r _ unit file line _ old new testdir test < <(awk -F'\t' -v id="$id" '$1 == id' <(rows))
  fi

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"

  if [[ $id != base* ]]; then
    local target=$dir/$file
    local text
    text=$(sed -n "${line}p" "$target" 2>/dev/null || true)
    if [[ -z $text || $text != *"$old"* ]]; then
      echo gone > "$dir/status"
      return 0
    fi
    TEXT=${text/"$old"/"$new"} awk -v n="$line" 'NR == n {print ENVIRON["TEXT"]; next} {print}' \
      "$target" > "$dir/mutated.sv"
    mv "$dir/mutated.sv" "$target"
  fi

  local filter=()
  if [[ $test != all ]]; then
    # the filter reaches a shell unquoted, so it stays a plain name anchored at the end
    filter=(COCOTB_TEST_FILTER="$test\$\$")
  fi

  # the anti-jam folders check their NumPy model with pytest before the simulation, and that step
  # never reads rtl/, so only their simulation is run and its results counted
  local goal=()
  if [[ $testdir == dv/aj/* ]]; then
    goal=(sim)
  fi

  local rc=0
  touch "$dir/stamp"
  (
    cd "$root"
    NO_COLOR=1 COCOTB_ANSI_OUTPUT=0 COCOTB_RESULTS_FILE="$dir/results.xml" \
      timeout -k 30 "$limit" make --no-print-directory -C "$testdir" \
      RTL_DIR="$dir/rtl" BUILD_DIR="$dir/build" "${filter[@]}" "${goal[@]}"
  ) > "$dir/run.log" 2>&1 || rc=$?

  # a test Makefile may place its results file under its own BUILD_DIR
  local status results
  results=$(find "$dir" -name 'results*.xml' ! -name 'results_model*.xml' -newer "$dir/stamp" -print0 |
    xargs -0 -r cat)
  if [[ $rc == 124 || $rc == 137 ]]; then
    # a wall-clock limit is no kill, only the testbench's own cycle watchdog is
    status="timeout"
  elif [[ -z $results ]] && grep -q 'Assertion failed' "$dir/run.log"; then
    # an assertion stopped a simulation that writes no results file
    status="killed (assertion)"
  elif [[ -z $results ]]; then
    status="build error"
  elif ! grep -q '<testcase ' <<< "$results"; then
    status="no test"
  elif grep -q -e '<failure' -e '<error' <<< "$results"; then
    status=killed
  else
    status=survived
  fi
  # a survivor with an equivalence file (top module, then sources relative to rtl/) goes to eqy
  local equiv=$root/dv/mutants/equiv/$id
  if [[ $status == survived && -f $equiv ]]; then
    read -r top sources < "$equiv"
    local side
    {
      for side in gold:$root/rtl gate:$dir/rtl; do
        echo "[${side%%:*}]"
        echo "read_slang -DSYNTHESIS -I${side#*:}/common $(for f in $sources; do printf '%s ' "${side#*:}/$f"; done)--top $top"
        echo "prep -top $top"
        echo "memory_map"
        echo
      done
      printf '[strategy sat]\nuse sat\ndepth 5\n'
    } > "$dir/equiv.eqy"
    # eqy proves one partition per register, several hundred in a register block, so it gets the
    # same job count as the mutants to stay inside the time limit
    if (cd "$dir" && timeout "$limit" eqy -j "$jobs" -f equiv.eqy > eqy.log 2>&1) &&
      grep -q 'Successfully proved designs equivalent' "$dir/equiv/equiv.log" "$dir/eqy.log" 2> /dev/null; then
      status="equivalent (eqy)"
    fi
  fi
  echo "$status" > "$dir/status"
  rm -rf "$dir/build"
}
export -f run_one rows
export root table out limit jobs

# selection
if [[ ! -f $table ]]; then
  echo "mutants: no table at $table"
  exit 1
fi
listed=$(grep -v -e '^#' -e '^[[:space:]]*$' "$units_file" 2>/dev/null | awk '{print $1}' || true)
if [[ $# -gt 0 ]]; then
  ids=("$@")
else
  mapfile -t ids < <(rows | awk -F'\t' -v all="$all_units" -v listed="$listed" '
    BEGIN { n = split(listed, names, /[ \n]+/); for (i = 1; i <= n; i++) keep[names[i]] = 1 }
    all == 1 || ($2 in keep) { print $1 }')
fi
if [[ ${#ids[@]} -eq 0 ]]; then
  echo "mutants: no row selected (units listed: ${listed:-none})"
  exit 1
fi
skipped=$(($(rows | wc -l) - ${#ids[@]}))
if [[ $skipped -gt 0 ]]; then
  echo "mutants: $skipped rows not run, their units are not in $(basename "$units_file")"
fi

mkdir -p "$out"

if [[ $baseline == 1 ]]; then
  mapfile -t bases < <(for id in "${ids[@]}"; do echo "base:$(field "$id" 8):$(field "$id" 9)"; done | sort -u)
  printf '%s\n' "${bases[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}
  bad=0
  for base in "${bases[@]}"; do
    spec=${base#base:}
    dir=$out/baseline/$(echo "${spec%%:*}-${spec#*:}" | tr '/' '_')
    if [[ $(cat "$dir/status") != survived ]]; then
      echo "baseline ${spec/:/ } does not pass: $(cat "$dir/status") (log $dir/run.log)"
      bad=1
    fi
  done
  [[ $bad == 0 ]] || exit 1
fi

printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

# results
status=0
killed=0
equivalent=0
survived=0
results=$out/results.tsv
printf 'id\tunit\tkind\ttest\tresult\n' > "$results"
printf '%-6s %-6s %-8s %-40s %s\n' id unit kind test result
for id in "${ids[@]}"; do
  result=$(cat "$out/$id/status" 2>/dev/null || echo "not run")
  reason=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$waived_file" 2>/dev/null || true)
  case $result in
    killed*) killed=$((killed + 1)) ;;
    equivalent*) equivalent=$((equivalent + 1)) ;;
    survived)
      survived=$((survived + 1))
      if [[ -n $reason ]]; then
        result="survived, waived: $reason"
      else
        status=1
      fi
      ;;
    "no test" | "not run" | timeout) status=1 ;;
  esac
  testname="$(field "$id" 8)/$(field "$id" 9)"
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$(field "$id" 2)" "$(field "$id" 5)" "$testname" "$result" >> "$results"
  printf '%-6s %-6s %-8s %-40s %s\n' "$id" "$(field "$id" 2)" "$(field "$id" 5)" "$testname" "$result"
done
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $((${#ids[@]} - killed - equivalent - survived)) gone or not built (table $results)"
if [[ $((killed + survived)) -eq 0 ]]; then
  echo "mutants: no mutant was built and run"
  status=1
fi
exit $status
