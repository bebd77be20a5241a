#!/usr/bin/env bash
# usage: run.sh [ID..]   every row of the table, or the rows named
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

table=dv/mutants/table.tsv
work=build/mutants
timeout_s=${MUTANT_TIMEOUT:-300}

mapfile -t rows < <(grep -v '^#' "$table" 2>/dev/null | tr '\t' '\037' || true)
if ((${#rows[@]} == 0)); then
  echo "run.sh: $table holds no mutants" >&2
  exit 1
fi
wanted=" $* "

# a copy of the repository whose rtl/ alone is real
prepare() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r rtl "$1/rtl"
  for entry in *; do
    [[ $entry == rtl || $entry == build ]] || ln -s "$root/$entry" "$1/$entry"
  done
}

# one status word from the make rule of the test's Verilator run, built without coverage counters
run_test() {
  make -C "$1" --no-print-directory TESTS="$2" TEST_TIMEOUT="$timeout_s" COVERAGE=0 VERILATOR_JOBS="$build_jobs" \
    "build/test/$2/verilator.status" >"$1/make.log" 2>&1 || true
  cat "$1/build/test/$2/verilator.status" 2>/dev/null || echo no-status
}

jobs=${MUTANT_JOBS:-$((($(nproc) + 1) / 2))}
build_jobs=${MUTANT_BUILD_JOBS:-2}
mkdir -p "$work"
results=$work/results.tsv
: >"$results"

# a row's result word into its own folder, so rows can run side by side
mutate() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 dir=$work/$1
  if [[ -z $test ]]; then echo no-test >"$work/$id.result"; return; fi
  local base
  base=$(cat "$work/base-$test.status")
  if [[ $base != pass ]]; then echo "baseline-$base" >"$work/$id.result"; return; fi
  prepare "$dir"
  if ! OLD=$old NEW=$new awk -v target="$line" '
      NR == target { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text)
                     if (text != ENVIRON["OLD"]) exit 3
                     match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]; hit = 1 }
      { print }
      END { if (!hit) exit 3 }' "$file" >"$dir/mutated.sv"; then
    echo line-gone >"$work/$id.result"; return
  fi
  mv "$dir/mutated.sv" "$dir/$file"
  case $(run_test "$dir" "$test") in
    fail) echo killed ;;
    pass) echo survived ;;
    *) echo "not-killed-$(cat "$dir/build/test/$test/verilator.status" 2>/dev/null || echo no-status)" ;;
  esac >"$work/$id.result"
}

# rows asked for, and the tests they name
selected=()
declare -A tests
for row in "${rows[@]}"; do
  IFS=$'\037' read -r id file line old new test status kind <<<"$row"
  [[ $wanted == "  " || $wanted == *" $id "* ]] || continue
  selected+=("$row")
  [[ -n $test ]] && tests[$test]=1
done

# one baseline per test, twice as many at a time as rows, since every row waits for the slowest
for test in "${!tests[@]}"; do
  (
    start=$SECONDS
    prepare "$work/base-$test" && run_test "$work/base-$test" "$test" >"$work/base-$test.status"
    echo $((SECONDS - start)) >"$work/base-$test.seconds"
  ) &
  while (($(jobs -rp | wc -l) >= 2 * jobs)); do wait -n; done
done
wait

# rows of the slowest tests first, so that no long build starts last
mapfile -t order < <(
  for row in "${selected[@]}"; do
    IFS=$'\037' read -r id file line old new test status kind <<<"$row"
    printf '%s\t%s\n' "$(cat "$work/base-$test.seconds" 2>/dev/null || echo 0)" "$row"
  done | sort -t $'\t' -k1,1nr -s | cut -f2-
)

for row in "${order[@]}"; do
  IFS=$'\037' read -r id file line old new test status kind <<<"$row"
  rm -f "$work/$id.result"
  mutate "$id" "$file" "$line" "$old" "$new" "$test" &
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
done
wait

killed=0
accepted=0
open=0
waived=0
for row in "${selected[@]}"; do
  IFS=$'\037' read -r id file line old new test status kind <<<"$row"
  [[ $status == waived* ]] && waived=$((waived + 1))
  result=$(cat "$work/$id.result" 2>/dev/null || echo no-result)
  if [[ $result == killed ]]; then
    killed=$((killed + 1))
  elif [[ $result == survived && ($status == equivalent* || $status == waived*) ]]; then
    accepted=$((accepted + 1))
  else
    open=$((open + 1))
  fi
  printf '%s\t%s:%s\t%s\t%s\n' "$id" "$file" "$line" "${test:--}" "$result" | tee -a "$results"
done

echo "mutants: $killed killed, $accepted survived as equivalent or waived, $open open"
if ((waived > 2)); then
  echo "run.sh: $waived rows are waived, at most 2 may be" >&2
  exit 1
fi
((open == 0 && killed + accepted > 0))
