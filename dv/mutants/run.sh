#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy of the tree and run its test
# =============================================================================
# Usage: dv/mutants/run.sh [id...]
# A mutant is killed when its test fails, by its own checks or by the cycle
# watchdog. A build error or a wall-clock time-out decides nothing.
set -uo pipefail

cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
root=build/mutants
build_timeout=${MUTANT_BUILD_TIMEOUT:-1800}

if [[ ! -f $table ]]; then
  echo "$table is missing, draw it with dv/mutants/draw.sh" >&2
  exit 1
fi

# ---- One mutant --------------------------------------------------------------

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$root/$id
  local sim result

  rm -rf "$copy"
  mkdir -p "$copy"
  tar -c --exclude='./build*' --exclude=./.git . | tar -x -C "$copy"

  # The line must still hold the old text, or the row is stale.
  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [[ $current != "$old" ]]; then
    echo "line gone"
    return
  fi
  OLD=$old NEW=$new perl -i -pe \
    'if ($. == '"$line"') { s/^(\s*).*$/$1$ENV{NEW}/ }' "$copy/$file"

  if [[ $test == unit/* ]]; then
    sim=build/unit/${test#unit/}/sim
  else
    sim=build/lane/sim
  fi
  if ! timeout "$build_timeout" make -C "$copy" --no-print-directory LANES=32 COVERAGE=no BUILD_JOBS=2 "$sim" > "$copy/build.log" 2>&1; then
    echo "build error, no kill"
    return
  fi
  make -C "$copy" --no-print-directory LANES=32 COVERAGE=no "build/test/$test.res" > "$copy/run.log" 2>&1
  result=$(cat "$copy/build/test/$test.res" 2> /dev/null || echo "FAIL no result")

    # A survivor with an equivalence check of its own is proved equal to the
  # original or stays a survivor.
  if [[ $result == PASS && -f dv/mutants/eqy/$id.eqy ]]; then
    if timeout "$build_timeout" eqy -j 2 -f -d "$copy/eqy" "dv/mutants/eqy/$id.eqy" > "$copy/eqy.log" 2>&1; then
      echo "equivalent (eqy)"
    else
      echo "survived, eqy did not prove it equivalent"
    fi
    return
  fi
  case $result in
    PASS)            echo "survived" ;;
    "FAIL time-out"*) echo "time-out, no kill" ;;
    "FAIL build"*)   echo "build error, no kill" ;;
    FAIL*)           echo "killed (${result#FAIL })" ;;
  esac
}

# ---- All rows ----------------------------------------------------------------

# Mutants run side by side, each building on two cores.
jobs_max=${MUTANT_JOBS:-$(( $(nproc) > 8 ? 4 : ($(nproc) + 1) / 2 ))}
mkdir -p "$root"
ids=()
while IFS=$'\t' read -r id unit file line old new test; do
  [[ $id == \#* || $id == id || -z $id ]] && continue
  if (( $# > 0 )) && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  ids+=("$id")
  rm -f "$root/$id.status"
  ( run_one "$id" "$file" "$line" "$old" "$new" "$test" > "$root/$id.status" ) &
  while (( $(jobs -rp | wc -l) >= jobs_max )); do
    wait -n
  done
done < "$table"
wait

killed=0
equivalent=0
survived=0
undecided=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ unit _ _ _ _ test < <(grep -P "^$id\t" "$table")
  status=$(cat "$root/$id.status" 2> /dev/null || echo "no result")
  printf '%-6s %-8s %-24s %s\n' "$id" "$unit" "$test" "$status"
  case $status in
    killed*)     killed=$(( killed + 1 )) ;;
    equivalent*) equivalent=$(( equivalent + 1 )) ;;
    survived*)   survived=$(( survived + 1 )) ;;
    *)           undecided=$(( undecided + 1 )) ;;
  esac
done

# A survivor listed in survivors.tsv, waived with its reason or open as a
# known issue, does not fail the run; any other survivor does.
listed=0
for id in "${ids[@]}"; do
  status=$(cat "$root/$id.status" 2> /dev/null || echo "no result")
  if [[ $status == survived* ]] && grep -q -P "^$id\t" dv/mutants/survivors.tsv 2> /dev/null; then
    listed=$(( listed + 1 ))
  fi
done
echo "$killed killed, $equivalent equivalent, $survived survived ($listed listed), $undecided undecided"
(( survived == listed && undecided == 0 ))
