#!/usr/bin/env bash
# usage: run.sh [ID..]         run every row of the table, or the rows named, then report
#        run.sh --row ID       run one row and leave its result for a later report
#        run.sh --report [ID..] report the rows' results from earlier runs
# make mutants runs each row's test first, and its four-state run is the row's baseline
set -euo pipefail
shopt -s nullglob
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

table=dv/mutants/table.tsv
work=build/mutants
tests=build/test
timeout_floor=${MUTANT_TIMEOUT:-300}

mode=all
case ${1:-} in
  --row)
    mode=row
    shift
    (($# == 1)) || { echo "run.sh: --row takes one row" >&2; exit 1; }
    ;;
  --report)
    mode=report
    shift
    ;;
esac

mapfile -t rows < <(grep -v '^#' "$table" 2>/dev/null | tr '\t' '\037' || true)
if ((${#rows[@]} == 0)); then
  echo "run.sh: $table holds no mutants" >&2
  exit 1
fi
wanted=" $* "

# a copy of the repository whose rtl/ alone is real, with the test's vectors linked in
prepare() {
  local dir=$1 test=$2 entry
  rm -rf "$dir"
  mkdir -p "$dir/build/test/$test"
  cp -r rtl "$dir/rtl"
  for entry in *; do
    [[ $entry == rtl || $entry == build ]] || ln -s "$root/$entry" "$dir/$entry"
  done
  for entry in "$tests/$test"/*; do
    case ${entry##*/} in
      verilator | fourstate | part[0-9]* | *.status | *.log | *.seconds | coverage.dat) ;;
      *) ln -s "$root/$entry" "$dir/build/test/$test/" ;;
    esac
  done
  echo pass >"$dir/build/test/$test/vectors.status"
}

# the wall-clock limit grows with the baseline's run time, since a slow machine must not turn a kill into a time-out
limit() {
  local seconds
  seconds=$(cat "$tests/$1/fourstate.seconds" 2>/dev/null || echo 0)
  echo $((5 * seconds + 60 > timeout_floor ? 5 * seconds + 60 : timeout_floor))
}

# One status word from the make rule of the test's four-state run. That simulator compiles a testbench in seconds,
# where a Verilator rebuild of a mutated copy takes minutes. The run ends at its first error, because one failed
# check kills the row and a faulty copy of the channel store printed 3 GB of errors before its testbench ended.
run_test() {
  make -C "$1" --no-print-directory TESTS="$2" TEST_TIMEOUT="$(limit "$2")" VECTORS=keep FOURSTATE_FIRST_ERROR=1 \
    "build/test/$2/fourstate.status" >"$1/make.log" 2>&1 || true
  cat "$1/build/test/$2/fourstate.status" 2>/dev/null || echo no-status
}

mkdir -p "$work"

# a row's result word into its own file, so rows can run side by side
mutate() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 dir=$work/$1 base
  if [[ -z $test ]]; then echo no-test >"$work/$id.result"; return; fi
  base=$(cat "$tests/$test/fourstate.status" 2>/dev/null || echo missing)
  if [[ $base != pass ]]; then echo "baseline-$base" >"$work/$id.result"; return; fi
  prepare "$dir" "$test"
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
    *) echo "not-killed-$(cat "$dir/build/test/$test/fourstate.status" 2>/dev/null || echo no-status)" ;;
  esac >"$work/$id.result"
}

# rows asked for
selected=()
for row in "${rows[@]}"; do
  IFS=$'\037' read -r id file line old new test status kind <<<"$row"
  [[ $wanted == "  " || $wanted == *" $id "* ]] || continue
  selected+=("$row")
done
if ((${#selected[@]} == 0)); then
  echo "run.sh: no row of $table is named$wanted" >&2
  exit 1
fi

if [[ $mode == row ]]; then
  IFS=$'\037' read -r id file line old new test status kind <<<"${selected[0]}"
  rm -f "$work/$id.result"
  mutate "$id" "$file" "$line" "$old" "$new" "$test"
  exit 0
fi

if [[ $mode == all ]]; then
  jobs=${MUTANT_JOBS:-$((($(nproc) + 1) / 2))}

  # rows of the slowest tests first, so that no long run starts last
  mapfile -t order < <(
    for row in "${selected[@]}"; do
      IFS=$'\037' read -r id file line old new test status kind <<<"$row"
      printf '%s\t%s\n' "$(cat "$tests/$test/fourstate.seconds" 2>/dev/null || echo 0)" "$row"
    done | sort -t $'\t' -k1,1nr -s | cut -f2-
  )

  for row in "${order[@]}"; do
    IFS=$'\037' read -r id file line old new test status kind <<<"$row"
    rm -f "$work/$id.result"
    mutate "$id" "$file" "$line" "$old" "$new" "$test" &
    while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  done
  wait
fi

results=$work/results.tsv
: >"$results"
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
