#!/usr/bin/env bash
# usage: run.sh [-j jobs] [-a] [-b] [-t seconds] [id...]
#   -a  run the rows of every unit, not only those in units.txt
#   -b  run every named test once on the unmodified RTL first
set -euo pipefail
shopt -u patsub_replacement 2>/dev/null || true

# compiler prefix for the Verilator runtime objects (OBJCACHE of verilated.mk)
if [[ ${1:-} == --compile ]]; then
  shift
  object= input=${*: -1} args=()
  previous=
  for arg in "$@"; do
    if [[ $previous == -o ]]; then
      object=$arg
    else
      args+=("$arg")
    fi
    previous=$arg
  done
  include=$(verilator --getenv VERILATOR_ROOT)/include
  if [[ -z $object || -z ${MUTANT_OBJECTS:-} || $input != "$include"/* ]]; then
    exec "$@"
  fi

  # one copy of each runtime object for every set of flags, made by the first build that needs it
  key=$({ printf '%s\n' "${args[@]}"; sha256sum "$input"; } | sha256sum | cut -c1-32)
  stored=$MUTANT_OBJECTS/$key
  depend=${object%.o}.d
  exec 9> "$stored.lock"
  flock 9
  if [[ -f $stored.o && -f $stored.d ]]; then
    cp "$stored.o" "$object"
    cp "$stored.d" "$depend"
    exit 0
  fi
  "$@"
  # an object that read any file outside the Verilator sources stays private to its build
  foreign=1
  if [[ -f $depend ]]; then
    foreign=$(tr -s ' \\' '\n\n' < "$depend" | sed 1d | grep -v -F "$include/" | grep -c -v '^$' || true)
  fi
  if [[ $foreign == 0 ]]; then
    cp "$object" "$stored.o.tmp"
    cp "$depend" "$stored.d.tmp"
    mv "$stored.o.tmp" "$stored.o"
    mv "$stored.d.tmp" "$stored.d"
  fi
  exit 0
fi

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

# one test, or the whole folder for "all", on the copy in dir; the status goes to the file named
run_test() {
  local dir=$1 testdir=$2 test=$3 status_file=$4
  local filter=() goal=()
  if [[ $test != all ]]; then
    # the filter reaches a shell unquoted, so it stays a plain name anchored at the end
    filter=(COCOTB_TEST_FILTER="$test\$\$")
    # a named test runs in the main simulation of its folder only, so the other builds of the
    # check target are left out
    goal=(sim)
  fi
  # the anti-jam folders check their NumPy model with pytest before the simulation, and that step
  # never reads rtl/, so only their simulation is run and its results counted
  if [[ $testdir == dv/aj/* ]]; then
    goal=(sim)
  fi

  local rc=0
  find "$dir/build" -name 'results*.xml' -delete 2> /dev/null || true
  touch "$dir/stamp"
  (
    cd "$root"
    NO_COLOR=1 COCOTB_ANSI_OUTPUT=0 COCOTB_RESULTS_FILE="$dir/results.xml" \
      OBJCACHE="$root/dv/mutants/run.sh --compile" \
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
  echo "$status" > "$status_file"
}

# sequential equivalence of the top module of the equivalence file, gold rtl/ against the copy
prove() {
  local dir=$1 equiv=$2
  local proof=$dir/proof top sources side rtl
  read -r top sources < "$equiv"
  mkdir -p "$proof"

  # async2sync makes every asynchronous reset synchronous on both sides, and write_aiger -zinit
  # gives each register an input of its own for its power-up value, so the proof holds from any
  # power-up state. Undriven nets and x constants are tied to zero on both sides.
  local pids=()
  for side in gold gate; do
    rtl=$root/rtl
    [[ $side == gate ]] && rtl=$dir/rtl
    cat > "$proof/$side.ys" << EOF
read_slang -DSYNTHESIS -I$rtl/common $(for f in $sources; do printf '%s ' "$rtl/$f"; done)--top $top
prep -top $top
flatten
memory_map
opt_clean
async2sync
dffunmap
techmap
opt -fast -nodffe -nosdff
dffunmap
setundef -undriven -zero
setundef -zero
aigmap
opt_clean
select -assert-none t:\$_DFF_N_
write_aiger -zinit -no-sort -map $proof/$side.map $proof/$side.aig
EOF
    timeout "$limit" yosys -q -l "$proof/$side.log" "$proof/$side.ys" > /dev/null 2>&1 &
    pids+=($!)
  done
  local pid failed=0
  for pid in "${pids[@]}"; do
    wait "$pid" || failed=1
  done
  [[ $failed == 0 ]] || return 1

  # dsec pairs inputs and outputs by position, so both sides must list the same ports in the same
  # places. The power-up inputs follow the ports and need no pairing, because the proof covers
  # every value of them on either side.
  local inputs_gold inputs_gate outputs_gold outputs_gate
  read -r _ _ inputs_gold _ outputs_gold _ < "$proof/gold.aig"
  read -r _ _ inputs_gate _ outputs_gate _ < "$proof/gate.aig"
  [[ $inputs_gold == "$inputs_gate" && $outputs_gold == "$outputs_gate" ]] || return 1
  cmp -s <(grep -E '^(input|output) ' "$proof/gold.map") <(grep -E '^(input|output) ' "$proof/gate.map") ||
    return 1
  cmp -s <(grep -o 'Treating undriven bit.*' "$proof/gold.log") \
    <(grep -o 'Treating undriven bit.*' "$proof/gate.log") || return 1

  (cd "$proof" && timeout "$limit" yosys-abc -c "dsec -n gold.aig gate.aig") > "$proof/dsec.log" 2>&1 ||
    return 1
  grep -q '^Networks are equivalent' "$proof/dsec.log"
}

# one mutant
run_one() {
  local id=$1 unit file line old new testdir test
  local dir=$out/$id start=$SECONDS
  IFS=$'\t' read -r _ unit file line _ old new testdir test < <(awk -F'\t' -v id="$id" '$1 == id' <(rows))

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"

  local target=$dir/$file
  local text
  text=$(sed -n "${line}p" "$target" 2>/dev/null || true)
  if [[ -z $text || $text != *"$old"* ]]; then
    echo gone > "$dir/status"
    echo 0 > "$dir/seconds"
    return 0
  fi
  TEXT=${text/"$old"/"$new"} awk -v n="$line" 'NR == n {print ENVIRON["TEXT"]; next} {print}' \
    "$target" > "$dir/mutated.sv"
  mv "$dir/mutated.sv" "$target"

  run_test "$dir" "$testdir" "$test" "$dir/status"

  # a survivor with an equivalence file (top module, then sources relative to rtl/) goes to the proof
  local equiv=$root/dv/mutants/equiv/$id
  if [[ $(cat "$dir/status") == survived && -f $equiv ]]; then
    if prove "$dir" "$equiv"; then
      echo "equivalent (dsec)" > "$dir/status"
    fi
  fi
  find "$dir/build" -name 'results*.xml' -exec cp --backup=numbered {} "$dir/" \; 2> /dev/null || true
  rm -rf "$dir/build"
  echo $((SECONDS - start)) > "$dir/seconds"
}

# every named test of one folder on the unmodified RTL, all on one build
run_baseline() {
  local testdir=$1
  shift
  local dir=$out/baseline/$(echo "$testdir" | tr '/' '_')
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  local test
  for test in "$@"; do
    run_test "$dir" "$testdir" "$test" "$dir/$test.status"
    cp "$dir/run.log" "$dir/$test.log"
  done
  rm -rf "$dir/build"
}
export -f run_one run_test run_baseline prove rows
export root table out limit

missing=()
for tool in verilator yosys yosys-abc flock sha256sum timeout; do
  command -v "$tool" > /dev/null || missing+=("$tool")
done
if [[ ${#missing[@]} -gt 0 ]]; then
  echo "mutants: missing tools: ${missing[*]}"
  exit 1
fi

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
if [[ $# -eq 0 && $skipped -gt 0 ]]; then
  echo "mutants: $skipped rows not run, their units are not in $(basename "$units_file")"
fi

mkdir -p "$out"
rm -rf "$out/objects"
mkdir -p "$out/objects"
export MUTANT_OBJECTS=$out/objects

if [[ $baseline == 1 ]]; then
  printf '%s\n' "${ids[@]}" > "$out/selected"
  mapfile -t folders < <(awk -F'\t' 'NR == FNR {keep[$1] = 1; next} ($1 in keep) {print $8}' \
    "$out/selected" <(rows) | sort -u)
  awk -F'\t' 'NR == FNR {keep[$1] = 1; next} ($1 in keep) {print $8, $9}' "$out/selected" <(rows) |
    sort -u | awk '{tests[$1] = tests[$1] " " $2} END {for (d in tests) print d tests[d]}' |
    xargs -P "$jobs" -L 1 bash -c 'run_baseline "$@"' _
  bad=0
  for testdir in "${folders[@]}"; do
    dir=$out/baseline/$(echo "$testdir" | tr '/' '_')
    for status_file in "$dir"/*.status; do
      test=$(basename "$status_file" .status)
      if [[ $(cat "$status_file") != survived ]]; then
        echo "baseline $testdir $test does not pass: $(cat "$status_file") (log $dir/$test.log)"
        bad=1
      fi
    done
  done
  [[ $bad == 0 ]] || exit 1
fi

# the longest rows start first, by seconds per row measured with four jobs on a loaded machine
declare -A cost=(
  [dv/unit/acq]=90
  [dv/unit/loop]=75
  [dv/unit/corr]=70
  [dv/aj/top]=50
  [dv/unit/host]=35
  [dv/unit/code]=20
  [dv/unit/meas]=15
  [dv/unit/fe]=10
)
order() {
  local id testdir test seconds
  for id in "${ids[@]}"; do
    testdir=$(field "$id" 8)
    test=$(field "$id" 9)
    seconds=${cost[$testdir]:-60}
    [[ $test == all ]] && seconds=$((seconds + 100))
    [[ -f $root/dv/mutants/equiv/$id ]] && seconds=$((seconds + 20))
    printf '%s\t%s\n' "$seconds" "$id"
  done | sort -s -t$'\t' -k1,1nr | cut -f2
}

start=$SECONDS
order | xargs -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}
elapsed=$((SECONDS - start))

# results
status=0
killed=0
equivalent=0
survived=0
results=$out/results.tsv
printf 'id\tunit\tkind\ttest\tresult\tseconds\n' > "$results"
printf '%-6s %-6s %-8s %-50s %7s  %s\n' id unit kind test seconds result
for id in "${ids[@]}"; do
  result=$(cat "$out/$id/status" 2>/dev/null || echo "not run")
  seconds=$(cat "$out/$id/seconds" 2>/dev/null || echo -)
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
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$(field "$id" 2)" "$(field "$id" 5)" "$testname" "$result" "$seconds" >> "$results"
  printf '%-6s %-6s %-8s %-50s %7s  %s\n' "$id" "$(field "$id" 2)" "$(field "$id" 5)" "$testname" "$seconds" "$result"
done
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $((${#ids[@]} - killed - equivalent - survived)) gone or not built in $elapsed s (table $results)"
if [[ $((killed + equivalent + survived)) -eq 0 ]]; then
  echo "mutants: no mutant was built and run"
  status=1
fi
exit $status
