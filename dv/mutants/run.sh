#!/usr/bin/env bash
set -euo pipefail
script=$(realpath "$0")
cd "$(dirname "$script")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
tests=build/mut/tests.tsv
out=build/mut
: "${MUTANT_SIM_FLAGS:?run.sh is started by make mutants}"
: "${MUTANT_RUN_FLAGS:?run.sh is started by make mutants}"
jobs=${MUTANT_JOBS:-2}
limit=${MUTANT_TIMEOUT:-900}

# ONE RUN
# $1 id, $2 test, and for a mutant $3 file, $4 line, $5 old text, $6 new text
run_one() {
  local id=$1 test=$2 dir=$out/$1 top args flags word result code at
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"

  # The table's line wins. Text that has moved is taken at its new line only when it occurs
  # exactly once in the file, since other designers keep editing the RTL.
  if [ $# -gt 2 ]; then
    at=$4
    if ! awk -v n="$4" -v old="$5" 'FNR == n && index($0, old) { found = 1 } END { exit !found }' "$dir/$3"; then
      at=$(awk -v old="$5" 'index($0, old) { count++; line = FNR } END { if (count == 1) print line }' "$dir/$3")
      if [ -z "$at" ]; then
        echo GONE > "$dir/result"
        return
      fi
      echo "$at" > "$dir/relocated"
    fi
    awk -v n="$at" -v old="$5" -v new="$6" 'FNR == n {
        at = index($0, old); $0 = substr($0, 1, at - 1) new substr($0, at + length(old)) }
      { print }' "$dir/$3" > "$dir/mutant.v"
    mv "$dir/mutant.v" "$dir/$3"
    diff "$3" "$dir/$3" > "$dir/change.diff" || true
  fi

  # Sources under rtl/ and the include path point into the copy.
  IFS=$'\t' read -r _ top args < <(awk -F'\t' -v t="$test" '$1 == t' "$tests")
  flags=()
  for word in $MUTANT_SIM_FLAGS $args; do
    word=${word//'\"'/'"'}
    case $word in
      rtl/*) flags+=("$dir/$word") ;;
      -Irtl/*) flags+=("-I$dir/${word#-I}") ;;
      *) flags+=("$word") ;;
    esac
  done
  if ! verilator "${flags[@]}" --top-module "$top" -Mdir "$dir/obj" > "$dir/build.log" 2>&1; then
    echo NOBUILD > "$dir/result"
    return
  fi

  code=0
  # shellcheck disable=SC2086
  timeout "$limit" "$dir/obj/V$top" $MUTANT_RUN_FLAGS > "$dir/run.log" 2>&1 || code=$?
  if [ $code -eq 124 ]; then
    result=TIMEOUT
  elif [ $code -ne 0 ] || grep -qE '^%(Error|Fatal)' "$dir/run.log" ||
    ! grep -qxE "PASS $test[[:space:]]*" "$dir/run.log"; then
    result=KILLED
  else
    result=SURVIVED
  fi

  # A survivor with an equivalence proof of its own is judged by the proof.
  if [ $result = SURVIVED ] && [ -f "dv/mutants/eqy/$id.eqy" ]; then
    if eqy -f -j 1 -d "$dir/eqy" "dv/mutants/eqy/$id.eqy" > "$dir/eqy.log" 2>&1 &&
      grep -q 'DONE (PASS' "$dir/eqy.log"; then
      result=EQUIVALENT
    fi
  fi
  case $id:$result in
    base-*:SURVIVED) result=PASS ;;
    base-*:KILLED) result=FAIL ;;
  esac
  echo "$result" > "$dir/result"
  rm -rf "$dir/obj"
}

if [ "${1:-}" = --one ]; then
  shift
  run_one "$@"
  exit 0
fi

# SELECTION
[ $# -gt 0 ] || { echo "run.sh: no unit given" >&2; exit 1; }
[ -f "$tests" ] || { echo "run.sh: $tests is missing" >&2; exit 1; }
selected=$(awk -F'\t' -v units=" $* " '!/^#/ && $1 != "id" && index(units, " " $2 " ")' "$table")
[ -n "$selected" ] || { echo "run.sh: no rows for units $*" >&2; exit 1; }

waived=$(awk -F'\t' '!/^#/ && $1 != "id" && $1 != ""' "$waivers")
if [ "$(grep -c . <<< "$waived")" -gt 2 ] || awk -F'\t' 'NF < 2 || $2 == ""' <<< "$waived" | grep -q .; then
  echo "run.sh: $waivers holds more than two waivers or one without a reason" >&2
  exit 1
fi

# Every test is first run on the unchanged RTL, since a kill means nothing
# against a test that fails anyway.
used=$(cut -f8 <<< "$selected" | sort -u)
for test in $used; do
  if [ "$test" = - ] || ! cut -f1 "$tests" | grep -qx "$test"; then continue; fi
  printf '%s\0%s\0' "base-$test" "$test"
done | xargs -0 -n 2 -P "$jobs" "$script" --one

while IFS=$'\t' read -r id unit file line old new kind test; do
  rm -rf "${out:?}/$id"
  if [ "$(cat "$out/base-$test/result" 2> /dev/null)" = PASS ]; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$test" "$file" "$line" "$old" "$new"
  fi
done <<< "$selected" | xargs -0 -n 6 -P "$jobs" "$script" --one

# SUMMARY
failed=0
moved=0
{
  printf '%-5s %-8s %-38s %-8s %-10s %s\n' ID UNIT FILE KIND TEST RESULT
  while IFS=$'\t' read -r id unit file line old new kind test; do
    if [ "$test" = - ] || ! cut -f1 "$tests" | grep -qx "$test"; then
      result=NOTEST
    elif [ "$(cat "$out/base-$test/result" 2> /dev/null)" != PASS ]; then
      result=NOBASE
    else
      result=$(cat "$out/$id/result" 2> /dev/null || echo NORESULT)
    fi
    case $result in
      KILLED | EQUIVALENT | GONE | NOBUILD) ;;
      *)
        if cut -f1 <<< "$waived" | grep -qx "$id"; then
          result="$result (waived)"
        else
          failed=$((failed + 1))
        fi
        ;;
    esac
    where=$file:$line
    if [ -f "$out/$id/relocated" ]; then
      where="$where>$(cat "$out/$id/relocated")"
      moved=$((moved + 1))
    fi
    printf '%-5s %-8s %-38s %-8s %-10s %s\n' "$id" "$unit" "$where" "$kind" "$test" "$result"
  done <<< "$selected"
  echo "$moved rows applied at a new line (old>new), $failed rows neither killed nor waived"
  echo "GONE and NOBUILD rows leave the table, with a note for a GONE row."
} > "$out/summary.txt"
cat "$out/summary.txt"
[ $failed -eq 0 ]
