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

ran=0
bad=0
exec 3< "$table"
while IFS=$'\t' read -r -u 3 id unit class file line old new test waiver; do
  [[ $id == id || $id == \#* || -z $id ]] && continue
  [[ $# -gt 0 && " $* " != *" $unit "* ]] && continue
  ran=$((ran + 1))
  start=$SECONDS

  # Copy the RTL and share the rest
  dir=$out/$id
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

  # Count anything but a kill or a waived survivor as a failure
  if [[ $verdict == survived && -n $waiver ]]; then
    verdict="survived, waived: $waiver"
  elif [[ $verdict != killed ]]; then
    bad=$((bad + 1))
  fi
  seconds=$((SECONDS - start))
  printf '%s\t%s\t%s\n' "$id" "$verdict" "$seconds" >> "$out/results.tsv"
  echo "$id $unit $class $file:$line $verdict (${seconds} s)"
done
exec 3<&-

if [[ $ran -eq 0 ]]; then
  echo "no mutant rows for: ${*:-any unit}"
  exit 1
fi
echo "$ran mutants, $((ran - bad)) killed or waived, $bad not"
[[ $bad -eq 0 ]]
