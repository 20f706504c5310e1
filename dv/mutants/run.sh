#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy of the tree and run its test
# =============================================================================
# Usage: dv/mutants/run.sh [id...]
# A mutant is killed when its test fails, by its own checks or by the cycle
# watchdog. A build error or a wall-clock time-out decides nothing, and
# neither does a test that also fails on the unmutated tree.
set -uo pipefail

cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
root=build/mutants
build_timeout=${MUTANT_BUILD_TIMEOUT:-1800}
build_jobs=${MUTANT_BUILD_JOBS:-2}

# Wall-clock limits of the test runs, for a loaded machine
run_limits=()
if [[ -n ${MUTANT_TEST_TIMEOUT:-} ]]; then
  run_limits=(TEST_TIMEOUT="$MUTANT_TEST_TIMEOUT" UNIT_TIMEOUT="$MUTANT_TEST_TIMEOUT" TX_TIMEOUT="$MUTANT_TEST_TIMEOUT")
fi

if [[ ! -f $table ]]; then
  echo "$table is missing, draw it with dv/mutants/draw.sh" >&2
  exit 1
fi

# ---- Shared build cache ------------------------------------------------------

# The Verilator makefiles call the compiler through OBJCACHE. The base
# directory makes the include paths of every copy look alike to ccache, so
# the runtime library and any unchanged file compile once for all copies.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=$PWD/$root/ccache
  export CCACHE_BASEDIR=$PWD/$root
  export CCACHE_NOHASHDIR=1
else
  echo "ccache not found, every copy compiles on its own"
fi

# ---- Copies ------------------------------------------------------------------

# A transmit lane test, tx/<name>, runs on the transmit testbench at width 32,
# and an eight-state test, s8w32/<name>, on the eight-state lane at width 32.
sim_of() {
  case $1 in
    unit/*)  echo "build/unit/${1#unit/}/sim" ;;
    tx/*)    echo "build/tx32/sim" ;;
    s8w32/*) echo "build/lane8_32/sim" ;;
    *)       echo "build/lane/sim" ;;
  esac
}

result_file() {
  case $1 in
    tx/*) echo "build/test/tx32/${1#tx/}.res" ;;
    *)    echo "build/test/$1.res" ;;
  esac
}

make_copy() {
  local copy=$1
  rm -rf "$copy"
  mkdir -p "$copy/build"
  tar -c --exclude='./build*' --exclude=./.git . | tar -x -C "$copy"
  if [[ -d $root/ref.model/build/model ]]; then
    cp -a "$root/ref.model/build/model" "$copy/build/"
  fi
}

build_sim() {
  local copy=$1 sim=$2
  timeout "$build_timeout" make -C "$copy" --no-print-directory LANES=32 COVERAGE=no BUILD_JOBS="$build_jobs" "$sim" \
    > "$copy/build.log" 2>&1
}

# The builds are large, so only the logs and results of a copy are kept.
trim_copy() {
  rm -rf "$1"/build/lane/obj "$1"/build/lane8_32/obj "$1"/build/tx32/obj "$1"/build/unit/*/obj
}

# ---- Reference runs ----------------------------------------------------------

# Every test in use runs once on an unmutated copy, one job per testbench,
# two tests at a time. The copies sit at the depth of the mutant copies, so
# their compiles share the cache.
reference() {
  echo "$root/ref.$(sed -e 's:^build/::' -e 's:/sim$::' -e 's:/:.:g' <<< "$1")"
}

result_of() {
  echo "$root/ref.results/${1//\//.}"
}

run_reference() {
  local sim=$1 copy test targets=()
  copy=$(reference "$sim")
  shift
  make_copy "$copy"
  if build_sim "$copy" "$sim"; then
    for test in "$@"; do targets+=("$(result_file "$test")"); done
    make -C "$copy" --no-print-directory -j 2 LANES=32 COVERAGE=no "${run_limits[@]}" "${targets[@]}" > "$copy/run.log" 2>&1
  fi
  for test in "$@"; do
    cat "$copy/$(result_file "$test")" > "$(result_of "$test")" 2> /dev/null \
      || echo "FAIL no result" > "$(result_of "$test")"
  done
  trim_copy "$copy"
}

# ---- One mutant --------------------------------------------------------------

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$root/$id
  local current moved="" result places

  make_copy "$copy"

  # Follow a moved line by its text, when exactly one line holds it
  current=$(sed -n "${line}p" "$copy/$file" | sed -e 's://.*$::' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [[ $current != "$old" ]]; then
    places=$(OLD=$old perl -ne 's{//.*}{}; s/^\s+|\s+$//g; print "$.\n" if $_ eq $ENV{OLD}' "$copy/$file")
    if [[ $(wc -w <<< "$places") != 1 ]]; then
      echo "line gone"
      return
    fi
    moved=", line $line moved to $places"
    line=$places
  fi
  NEW=$new perl -i -pe 'if ($. == '"$line"') { s/^(\s*).*$/$1$ENV{NEW}/ }' "$copy/$file"

  # An equivalence proof needs no simulation. A proof that fails leaves the
  # decision to the test.
  if [[ -f dv/mutants/eqy/$id.eqy ]]; then
    if timeout "$build_timeout" eqy -j 2 -f -d "$copy/eqy" "dv/mutants/eqy/$id.eqy" > "$copy/eqy.log" 2>&1; then
      echo "equivalent (eqy)$moved"
      return
    fi
    echo "eqy did not prove $id equivalent, see $copy/eqy.log" > "$copy/eqy.note"
  fi

  if ! build_sim "$copy" "$(sim_of "$test")"; then
    echo "build error, no kill$moved"
    return
  fi
  make -C "$copy" --no-print-directory LANES=32 COVERAGE=no "${run_limits[@]}" "$(result_file "$test")" > "$copy/run.log" 2>&1
  result=$(cat "$copy/$(result_file "$test")" 2> /dev/null || echo "FAIL no result")
  trim_copy "$copy"

  case $result in
    PASS)             echo "survived$moved" ;;
    "FAIL time-out"*) echo "time-out, no kill$moved" ;;
    "FAIL build"*)    echo "build error, no kill$moved" ;;
    FAIL*)            echo "killed (${result#FAIL })$moved" ;;
  esac
}

# ---- Queue -------------------------------------------------------------------

rows=()
while IFS=$'\t' read -r id unit file line old new test _; do
  [[ $id == \#* || $id == id || -z $id ]] && continue
  if (( $# > 0 )) && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  rows+=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test")
done < "$table"

ids=()
declare -A tests_of
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id _ _ _ _ test <<< "$row"
  ids+=("$id")
  sim=$(sim_of "$test")
  [[ " ${tests_of[$sim]:-} " == *" $test "* ]] || tests_of[$sim]="${tests_of[$sim]:-} $test"
done

# Mutants of lane tests build the longest, so they start first and the unit
# testbenches fill the cores behind them.
ordered=()
for row in "${rows[@]}"; do
  [[ $(cut -f6 <<< "$row") == unit/* ]] || ordered+=("$row")
done
for row in "${rows[@]}"; do
  [[ $(cut -f6 <<< "$row") == unit/* ]] && ordered+=("$row")
done

# ---- All rows ----------------------------------------------------------------

# Mutants run side by side, each building on two cores unless
# MUTANT_BUILD_JOBS says otherwise.
jobs_max=${MUTANT_JOBS:-$(( $(nproc) > 8 ? 4 : ($(nproc) + 1) / 2 ))}
mkdir -p "$root"
rm -rf "$root"/ref.*
mkdir -p "$root/ref.results"
[[ -z ${OBJCACHE:-} ]] || ccache --zero-stats > /dev/null 2>&1

# The C model is compiled once and copied into every copy.
make_copy "$root/ref.model"
if ! make -C "$root/ref.model" --no-print-directory -j "$jobs_max" model > "$root/ref.model/build.log" 2>&1; then
  echo "the C model does not build, log $root/ref.model/build.log" >&2
  exit 1
fi

wait_slot() {
  while (( $(jobs -rp | wc -l) >= jobs_max )); do
    wait -n
  done
}

for sim in build/lane/sim $(printf '%s\n' "${!tests_of[@]}" | grep -v '^build/lane/sim$' | sort); do
  [[ -n ${tests_of[$sim]:-} ]] || continue
  # shellcheck disable=SC2086
  ( run_reference "$sim" ${tests_of[$sim]} ) &
  wait_slot
done

for row in "${ordered[@]}"; do
  IFS=$'\t' read -r id file line old new test <<< "$row"
  rm -f "$root/$id.status"
  ( run_one "$id" "$file" "$line" "$old" "$new" "$test" > "$root/$id.status" ) &
  wait_slot
done
wait

# ---- Verdicts ----------------------------------------------------------------

# A kill counts only when the same test passes on the unmutated copy.
killed=0
equivalent=0
survived=0
undecided=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id _ _ _ _ test <<< "$row"
  status=$(cat "$root/$id.status" 2> /dev/null || echo "no result")
  clean=$(cat "$(result_of "$test")" 2> /dev/null || echo "FAIL no result")
  if [[ $status == killed* && $clean != PASS ]]; then
    status="undecided, $test fails without the fault too (${clean#FAIL })"
    echo "$status" > "$root/$id.status"
  fi
  unit=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$table")
  printf '%-6s %-8s %-24s %s\n' "$id" "$unit" "$test" "$status"
  case $status in
    killed*)     killed=$(( killed + 1 )) ;;
    equivalent*) equivalent=$(( equivalent + 1 )) ;;
    survived*)   survived=$(( survived + 1 )) ;;
    *)           undecided=$(( undecided + 1 )) ;;
  esac
done

for result in "$root"/ref.results/*; do
  [[ -f $result ]] || continue
  [[ $(cat "$result") == PASS ]] || echo "reference run of ${result##*/}: $(cat "$result")"
done
if [[ -n ${OBJCACHE:-} ]]; then
  ccache --print-stats 2> /dev/null | awk -F'\t' '
    $1 == "direct_cache_hit" || $1 == "preprocessed_cache_hit" { hit += $2 }
    $1 == "cache_miss" { miss = $2 }
    END { printf "ccache: %d hits, %d misses\n", hit, miss }'
fi

# A survivor listed in survivors.tsv, waived with its reason or open as a
# known issue, does not fail the run; any other survivor does. A row listed
# as proved excuses nothing, so a proof that stops passing fails the run.
listed=0
for id in "${ids[@]}"; do
  status=$(cat "$root/$id.status" 2> /dev/null || echo "no result")
  if [[ $status == survived* ]] && grep -q -P "^$id\t(waived|open)\t" dv/mutants/survivors.tsv 2> /dev/null; then
    listed=$(( listed + 1 ))
  fi
done
echo "$killed killed, $equivalent equivalent, $survived survived ($listed listed), $undecided undecided"
(( survived == listed && undecided == 0 ))
