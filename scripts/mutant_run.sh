#!/usr/bin/env bash
# Runs every mutant of the table on a copy of rtl/, against its unit test or its
# eqy proof of equivalence
set -euo pipefail

table=${1:-dv/mutants/table.tsv}
out=$(realpath -m "${BUILD:-build}/mutants")
jobs=${MUTANT_JOBS:-$(nproc)}
make=${MAKE:-make}
export table out make

# Every copy compiles through one ccache, so a mutant recompiles only the C++
# files that its change reaches
CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "${BUILD:-build}/ccache")}
CCACHE_BASEDIR=$PWD
CCACHE_NOHASHDIR=1
export CCACHE_DIR CCACHE_BASEDIR CCACHE_NOHASHDIR

# Unit, top-level or model test on a source tree, prints pass, fail, timeout
# or no-build. unit/NAME:CASE runs one case of a unit testbench.
run_test() {
  local root=$1 test=$2 target
  target=$test
  if [[ $test == unit/*:* ]]; then
    target=unit-case/${test#unit/}
    target=${target/://}
  fi
  $make -s --no-print-directory ROOT="$root" BUILD="$root/build" "$root/build/results/$target" \
    > "$root.log" 2>&1 || true
  cat "$root/build/results/$target" 2>/dev/null || echo no-build
}

# Equivalence proof of the mutant in root/rtl against rtl/, prints equivalent
# only when eqy proves the designs equivalent
run_proof() {
  local root=$1 proof=$PWD/$2
  ln -s "$PWD/rtl" "$root/gold"
  if (cd "$root" && timeout "${PROOF_TIMEOUT:-1200}" eqy -f -d eqy "$proof") > "$root.log" 2>&1 \
    && [ -f "$root/eqy/PASS" ]; then
    echo equivalent
  else
    echo not-proved
  fi
}

# One mutant: copy, apply, build and run
run_mutant() {
  local id=$1 file line operator old new test status root current indent result start=$SECONDS
  IFS=$'\t' read -r _ file line operator old new test status \
    < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  root=$out/$id
  rm -rf "$root"
  mkdir -p "$root"
  cp -r rtl "$root/rtl"
  ln -s "$PWD/dv" "$root/dv"
  current=$(sed -n "${line}p" "$root/$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    result=line-gone
  else
    indent=$(sed -n "${line}p" "$root/$file" | sed 's/[^[:space:]].*//')
    NEW_TEXT="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
      "rtl/${file#rtl/}" > "$root/$file"
    if [[ $status == equivalent:* ]]; then
      result=$(run_proof "$root" "${status#equivalent: }")
    else
      result=$(run_test "$root" "$test")
      case $result in
        pass) result=survived ;;
        fail) result=killed ;;
      esac
    fi
  fi
  # A copy's build takes about 200 MB, so it goes once its result is known
  rm -rf "$root/build"
  printf '%s\t%s\n' "$id" "$result" > "$out/$id.result"
  echo "$id: $result ($((SECONDS - start)) s)"
}
export -f run_test run_proof run_mutant

[ -f "$table" ] || { echo "mutants: $table is missing" >&2; exit 1; }
mkdir -p "$out"
rows=$(awk -F'\t' '$1 !~ /^#/ && $1 != "id" && NF' "$table")
if [ -z "$rows" ]; then
  echo "mutants: the table has no rows yet"
  exit 0
fi

# Row checks
bad=$(awk -F'\t' 'NF != 8 || $7 !~ /^((unit|top|model)\/[A-Za-z0-9_]+|unit\/[A-Za-z0-9_]+:[A-Za-z0-9_]+)$/ || ($8 != "active" \
  && $8 !~ /^waived: ./ && $8 != "equivalent: dv/mutants/eqy/" $1 ".eqy")' <<< "$rows")
[ -z "$bad" ] || { echo "mutants: malformed rows:"; echo "$bad"; exit 1; }
waived=$(awk -F'\t' '$8 ~ /^waived/' <<< "$rows" | wc -l)
[ "$waived" -le 2 ] || { echo "mutants: $waived waived rows, at most 2 allowed"; exit 1; }

# Each test must pass on the unmutated design first. The baselines also fill
# the compile cache for the mutants of their unit. A proved row runs no test,
# so its test needs no baseline.
run_baseline() {
  local test=$1 base
  base=$out/baseline-${test//[\/:]/-}
  rm -rf "$base"
  mkdir -p "$base"
  cp -r rtl "$base/rtl"
  ln -s "$PWD/dv" "$base/dv"
  echo "baseline $test: $(run_test "$base" "$test")"
}

# The proofs need no baseline, so they share the first pool with the
# baselines and keep both cores busy until the last baseline ends
run_first() {
  case $1 in
    proof\ *) run_mutant "${1#proof }" ;;
    *) run_baseline "${1#baseline }" ;;
  esac
}
export -f run_baseline run_first
first=$(
  awk -F'\t' '$8 ~ /^equivalent/ { print "proof " $1 }' <<< "$rows"
  awk -F'\t' '$8 !~ /^equivalent/ { print ($7 ~ /:/ ? 1 : 0) "\tbaseline " $7 }' <<< "$rows" \
    | sort -u | sort -k1,1n -s | cut -f2
)
first=$(xargs -P "$jobs" -I{} bash -c 'run_first "$1"' _ {} <<< "$first")
echo "$first"
if grep '^baseline ' <<< "$first" | grep -qv ': pass$'; then
  echo "mutants: a baseline test does not pass"
  exit 1
fi

# Then the rows that run a whole unit testbench, which take longest, and the
# rows that run one case, so that none is left running alone at the end
awk -F'\t' '$8 !~ /^equivalent/ { print ($7 ~ /:/ ? 1 : 0) "\t" NR "\t" $1 }' <<< "$rows" \
  | sort -k1,1n -k2,2n | cut -f3 | xargs -P "$jobs" -I{} bash -c 'run_mutant "$1"' _ {}

# Summary
killed=0
problems=0
while IFS=$'\t' read -r id _ _ _ _ _ _ status; do
  result=$(cut -f2 "$out/$id.result" 2>/dev/null || echo missing)
  case $result in
    killed | equivalent) killed=$((killed + 1)) ;;
    survived)
      if [[ $status == waived:* ]]; then
        echo "survivor $id is waived (${status#waived: })"
      else
        echo "SURVIVOR: $id"
        problems=$((problems + 1))
      fi ;;
    no-build | line-gone) echo "REMOVE ROW: $id ($result)"; problems=$((problems + 1)) ;;
    *) echo "NOT DECIDED: $id ($result)"; problems=$((problems + 1)) ;;
  esac
done <<< "$rows"
echo "$(wc -l <<< "$rows") mutants, $killed killed, $problems problems"
[ $problems -eq 0 ]
