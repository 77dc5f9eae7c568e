#!/usr/bin/env bash
# Run mutants
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
out=build/mutants
time_limit=${MUTANT_TIMEOUT:-1800}

if [[ ! -f $table ]]; then
  echo "no mutant table at $table"
  exit 1
fi
mkdir -p "$out"
printf 'id\tverdict\tseconds\n' > "$out/results.tsv"

jobs=${MUTANT_JOBS:-$(nproc)}

# Apply one row to a copy of the RTL and run its test there
run_row() {
  local id=$1 unit=$2 class=$3 file=$4 line=$5 old=$6 new=$7 test=$8 waiver=$9
  local start=$SECONDS dir=$out/$id verdict current module testcase
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  ln -s "$root/dv" "$root/tools" "$root/Makefile" "$dir/"

  # Apply the row, keeping the indentation
  current=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//')
  if [[ $current != "$old" ]]; then
    verdict=line-gone
  else
    LINE=$line NEW=$new perl -i -pe 's/^(\s*).*$/$1$ENV{NEW}/ if $. == $ENV{LINE}' "$dir/$file"

    # Run the named test on the first simulator only
    module=${test%%:*}
    testcase=
    [[ $test == *:* ]] && testcase=${test#*:}
    (cd "$dir" && make --no-print-directory "$module" SIMS='$(SIM)' TEST_TIMEOUT="$time_limit" \
      ${testcase:+TESTCASE="$testcase"}) < /dev/null > "$dir/run.log" 2>&1
    python3 dv/check_results.py "$dir"/build/*/*/"$module" > "$dir/verdict.log"
    case $? in
      0) verdict=survived ;;
      1) verdict=killed ;;
      3) verdict=timeout ;;
      *) verdict=build-error ;;
    esac
  fi
  if [[ $verdict == survived && $waiver == "proved equivalent"* ]]; then
    verdict="survived, $waiver"
  elif [[ $verdict == survived && -n $waiver ]]; then
    verdict="survived, waived: $waiver"
  fi
  printf '%s\t%s\t%s\n' "$id" "$verdict" "$((SECONDS - start))" > "$dir/verdict.tsv"
  echo "$id $unit $class $file:$line $verdict ($((SECONDS - start)) s)"
}

# Run the selected rows, several at a time
ids=()
exec 3< "$table"
while IFS=$'\t' read -r -u 3 id unit class file line old new test waiver; do
  [[ $id == id || $id == \#* || -z $id ]] && continue
  [[ $# -gt 0 && " $* " != *" $unit "* ]] && continue
  ids+=("$id")
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  run_row "$id" "$unit" "$class" "$file" "$line" "$old" "$new" "$test" "$waiver" &
done
exec 3<&-
wait

if [[ ${#ids[@]} -eq 0 ]]; then
  echo "no mutant rows for: ${*:-any unit}"
  exit 1
fi

# Count anything but a kill or a waived survivor as a failure
bad=0
for id in "${ids[@]}"; do
  if [[ -f $out/$id/verdict.tsv ]]; then
    cat "$out/$id/verdict.tsv" >> "$out/results.tsv"
    verdict=$(cut -f2 "$out/$id/verdict.tsv")
  else
    printf '%s\tno verdict\t0\n' "$id" >> "$out/results.tsv"
    verdict="no verdict"
  fi
  [[ $verdict == killed || $verdict == "survived, waived:"* || $verdict == "survived, proved equivalent"* ]] ||
    bad=$((bad + 1))
done
echo "${#ids[@]} mutants, $((${#ids[@]} - bad)) killed or waived, $bad not"
[[ $bad -eq 0 ]]
