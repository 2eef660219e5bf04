#!/usr/bin/env bash
# Applies each mutant of tests/mutants/mutants.tsv to a copy of the tree under BUILD/mutants,
# builds the benches its tests need there and runs them, after a sanity run of the same tests
# on an unmodified copy; fills in the table's result column and prints the table.
set -u
table=tests/mutants/mutants.tsv
work=$(realpath -m "${BUILD:-build}")/mutants
jobs=2
mkdir -p "$work"
# Runs from a copy, so that an edit of this file does not disturb a run in progress.
if [ "${MUTANTS_COPY:-}" != 1 ]; then
  cp "$0" "$work/run_mutants.sh"; MUTANTS_COPY=1 exec bash "$work/run_mutants.sh" "$@"
fi

# id|unit|class|category|old|new|change|tests|waiver|result; comments start with #.
rows() { grep -v '^#' "$table" | grep -v '^id'$'\t'; }

# The bench binary of one run id ("unit <bench> <test> <seed>" or
# "top <config> <test> <osc_khz> <seed>"), relative to a copy's root.
bench_of() {
  set -- $1
  if [ "$1" = unit ]; then echo "build/unit/$2/V$2"; else echo "build/top_$2/Vtb_top"; fi
}

# Runs one run id in a copy; prints PASS, KILL <first failing line> or ERROR <why>.
# A kill is a FAIL line (a failed check or the bench's cycle watchdog) or a failed assertion,
# whose %Error line names it; a wall-clock time-out or a crash without one is no result, even
# one with another %Error line (a combinational region that does not converge, for one).
run_test() {
  local root=$1 id=$2 bin args log rc
  set -- $id
  if [ "$1" = unit ]; then args="+TEST=$3 +SEED=$4"; else args="+TEST=$3 +OSC_KHZ=$4 +SEED=$5"; fi
  bin=$(bench_of "$id"); log="$root/logs/${id// /_}.log"; mkdir -p "$root/logs"
  (cd "$root" && timeout 1800 "$bin" $args +verilator+rand+reset+2 \
    +verilator+seed+"${!#}" > "${log#"$root"/}" 2>&1)
  rc=$?
  local first; first=$(grep -m1 -E '^(FAIL|%Error)' "$log" | cut -c1-150)
  if [ -n "$first" ] && grep -qE '^FAIL|%Error: .*Assertion failed' "$log"; then
    echo "KILL $first"
  elif [ -z "$first" ] && [ $rc -eq 0 ] && grep -q "^PASS $3\$" "$log"; then echo PASS
  else echo "ERROR rc=$rc without a FAIL line or a failed assertion${first:+ ($first)}"; fi
}

# Copies the tree to $1 and, with a mutant row given, applies it to the copy's rtl/.
make_copy() {
  local root=$1 unit=${2:-} old=${3:-} new=${4:-}
  # The unmodified copy keeps its build folder: cp -a keeps the sources' times, so make
  # rebuilds only the benches whose sources changed since the last run.
  if [ -z "$unit" ]; then rm -rf "$root/Makefile" "$root/rtl" "$root/tests"; else rm -rf "$root"; fi
  mkdir -p "$root"; cp -a Makefile rtl tests "$root"/; rm -rf "$root/tests/mutants"
  [ -n "$unit" ] || return 0
  # The old text must be exactly one line of the file, leading indentation aside.
  OLD=$old NEW=$new awk '
    { line = $0; sub(/^ */, "", line) }
    line == ENVIRON["OLD"] { hits++; match($0, /^ */); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
    { print }
    END { exit hits == 1 ? 0 : 3 }' "rtl/$unit" > "$root/rtl/$unit"
}

build_benches() {
  local root=$1 tests=$2 jobs=${3:-1} targets
  targets=$(tr ';' '\n' <<< "$tests" | while read -r id; do [ -n "$id" ] && bench_of "$id"; done | sort -u)
  make -C "$root" -j"$jobs" BUILD=build $targets > "$root/build.log" 2>&1
}

# One mutant: prints id<TAB>result.
run_mutant() {
  local id=$1 unit=$2 old=$3 new=$4 tests=$5 root=$work/$1 verdict
  if ! make_copy "$root" "$unit" "$old" "$new"; then
    printf '%s\tINVALID: old text not found exactly once in rtl/%s\n' "$id" "$unit"; return
  fi
  if ! build_benches "$root" "$tests"; then
    printf '%s\tINVALID: build error, see %s/build.log\n' "$id" "$root"; return
  fi
  while read -r test_id; do
    [ -n "$test_id" ] || continue
    verdict=$(run_test "$root" "$test_id")
    case $verdict in
      KILL*) printf '%s\tKILLED by %s: %s\n' "$id" "$test_id" "${verdict#KILL }"; return ;;
      ERROR*) printf '%s\tERROR in %s: %s\n' "$id" "$test_id" "${verdict#ERROR }"; return ;;
    esac
  done <<< "$(tr ';' '\n' <<< "$tests")"
  # A survivor with an eqy configuration beside the table is checked for equivalence, in its
  # copy: gold.f lists the unmodified rtl/, gate.f the copy's.
  if [ -f "tests/mutants/$id.eqy" ]; then
    sed -e "s|^rtl/|$PWD/rtl/|" rtl/brio_ports.f > "$root/gold.f"
    sed -e "s|^rtl/|$root/rtl/|" rtl/brio_ports.f > "$root/gate.f"
    cp "tests/mutants/$id.eqy" "$root/"
    if (cd "$root" && eqy -j 2 -f -d eqy "$id.eqy" > eqy.log 2>&1) && [ -f "$root/eqy/PASS" ]; then
      printf '%s\tSURVIVED, equivalent (eqy PASS)\n' "$id"
    else
      printf '%s\tSURVIVED, eqy did not prove equivalence (see %s/eqy.log)\n' "$id" "$root"
    fi
    return
  fi
  printf '%s\tSURVIVED\n' "$id"
}
export -f run_mutant run_test make_copy build_benches bench_of
export work

selected=" $* "
want() { [ "$selected" = "  " ] || [[ $selected == *" $1 "* ]]; }

# Sanity run: the unmodified tree must pass every test that a selected mutant runs.
all_tests=$(rows | while IFS=$'\t' read -r id unit class cat old new change tests rest; do
  want "$id" && tr ';' '\n' <<< "$tests"; done | sed '/^$/d' | sort -u)
echo "sanity run: $(wc -l <<< "$all_tests") tests on the unmodified RTL"
make_copy "$work/base"
build_benches "$work/base" "$(tr '\n' ';' <<< "$all_tests")" 2 \
  || { echo "sanity run: build failed, see $work/base/build.log"; exit 1; }
sanity=$(xargs -P $jobs -I{} bash -c 'echo "$(run_test "$work/base" "{}")|{}"' <<< "$all_tests")
if grep -qv '^PASS|' <<< "$sanity"; then
  grep -v '^PASS|' <<< "$sanity"; echo "sanity run: the unmodified RTL fails, no result"; exit 1
fi
echo "sanity run: all passed"

results=$(rows | while IFS=$'\t' read -r id unit class cat old new change tests rest; do
  want "$id" && printf '%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$old" "$new" "$tests"; done \
  | xargs -0 -n 5 -P $jobs bash -c 'run_mutant "$@"' _)

# Fill in the result column of the rows that ran.
tmp=$(mktemp)
awk -F'\t' -v OFS='\t' 'NR == FNR { res[$1] = $2; next }
  /^#/ || $1 == "id" { print; next }
  ($1 in res) { $10 = res[$1] } { print }' <(printf '%s\n' "$results") "$table" > "$tmp"
cat "$tmp" > "$table"; rm -f "$tmp"

# A row is accounted for when killed, proved equivalent, or waived (at most two) with a reason.
rows | awk -F'\t' '{ printf "%-4s %-24s %-7s %s%s\n", $1, $2, $3, $10,
  ($10 ~ /^SURVIVED/ && $9 != "-") ? "  [" $9 "]" : "" }'
rows | awk -F'\t' '
  $10 ~ /^KILLED/ { killed++; next }
  $10 == "SURVIVED, equivalent (eqy PASS)" && $9 ~ /^equivalent: ./ { equivalent++; next }
  $10 == "SURVIVED" && $9 ~ /^waived: ./ { waived++; next }
  { open++ }
  END { printf "%d killed, %d proved equivalent, %d waived, %d open\n", killed, equivalent, waived, open
        exit (open > 0 || waived > 2) }'
