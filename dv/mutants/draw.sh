#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
count=30
units="prim ingest feature net ctrl regs pm"

# A later draw only adds rows: "draw.sh add C D [N]" appends C control and D
# data rows on lines not yet in the table, numbered after the last row or from
# N, so that the id of a row that left the table is never used again.
mode=${1:-new}
if [ "$mode" = add ]; then
  [ -e "$table" ] || { echo "$table does not exist, so there is nothing to add to" >&2; exit 1; }
  add_control=$2
  add_data=$3
  last=$(awk -F'\t' '/^m[0-9]/ { sub(/^m/, "", $1); if ($1 + 0 > n) n = $1 + 0 } END { print n + 0 }' "$table")
  [ -z "${4:-}" ] || last=$(($4 - 1))
elif [ -e "$table" ]; then
  echo "$table exists, and a new draw would replace rows that are already committed" >&2
  exit 1
fi

# Fixed byte stream for shuf, so the draw is repeatable on any host.
seeded() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

# TESTS PER UNIT DIRECTORY
# A file belongs to the first test that lists it, in the unit directory whose
# test lists the fewest RTL files. A file with synthesis branches prefers a
# test built with SYNTHESIS, because only that build reaches both branches.
tests=$(for fragment in dv/unit/*/unit.mk; do
  dir=$(basename "$(dirname "$fragment")")
  make -s --no-print-directory -f "$fragment" -f - list << 'EOF' | sed "s|^|$dir |"
list: ; @$(foreach t,$(UNIT_TESTS),echo '$(t) $(filter -DSYNTHESIS,$($(t)_VFLAGS)) $(filter rtl/%,$($(t)_FILES))';)
EOF
done)

owner() {
  local file=$1 synth=0
  grep -q '^`ifdef SYNTHESIS' "$file" && synth=1
  awk -v file="$file" -v synth="$synth" '
    { hit = 0; rtl = 0; defined = 0
      for (i = 3; i <= NF; i++) {
        if ($i == file) hit = 1
        if ($i ~ /^rtl\//) rtl++
        if ($i == "-DSYNTHESIS") defined = 1
      }
      if (!hit) next
      score = rtl * 2 + (synth && !defined)
      if (best == "" || score < best) { best = score; pick = $1 "\t" $2 } }
    END { print pick }' <<< "$tests"
}

# CANDIDATE LINES
# Lines inside conditional compilation, declarations, module headers, loop
# headers, generate conditions, sensitivity lists and reset branches are not
# drawn. Reset values of data registers are left out because most of them
# cannot change a result, and would only fill the draw with equivalents.
ops_awk='
function code_of(text) {
  sub(/\/\/.*/, "", text); gsub(/\/\*[^*]*\*\//, "", text); gsub(/\(\*[^*]*\*\)/, "", text)
  sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text); return text
}
function ops(c,   list) {
  list = ""
  if (c ~ /[^=!]==[^=]/) list = list " eq"
  if (c ~ /!=[^=]/) list = list " ne"
  if (c ~ /[^<]<[^<=]/) list = list " lt"
  if (c ~ /[^->=]>[^>=]/) list = list " gt"
  if (c ~ /[^>]>=/) list = list " ge"
  if (c ~ /&&/) list = list " and"
  if (c ~ /\|\|/) list = list " or"
  if (c ~ / \+ /) list = list " add"
  if (c ~ / - /) list = list " sub"
  if (c ~ /![^=]/) list = list " not"
  if (c ~ /~[^^&|]/) list = list " inv"
  if (c ~ /1'"'"'b1/) list = list " one"
  if (c ~ /1'"'"'b0/) list = list " zero"
  if (c ~ /[0-9]+'"'"'[dhb][0-9a-fA-F]+/ && c ~ /([2-9]|[1-9][0-9])'"'"'[dhb]/) list = list " const"
  if (c ~ /\[[0-9]+\]/) list = list " index"
  if (c ~ / \| /) list = list " bor"
  if (c ~ / & /) list = list " band"
  return substr(list, 2)
}
function swap(c, pattern, offset, length_old, text) {
  if (!match(c, pattern)) return c
  return substr(c, 1, RSTART + offset - 1) text substr(c, RSTART + offset + length_old)
}
function mutate(c, op,   literal, base, digits, last, value) {
  if (op == "eq") return swap(c, "[^=!]==[^=]", 1, 2, "!=")
  if (op == "ne") return swap(c, "!=[^=]", 0, 2, "==")
  if (op == "lt") return swap(c, "[^<]<[^<=]", 1, 1, "<=")
  if (op == "gt") return swap(c, "[^->=]>[^>=]", 1, 1, ">=")
  if (op == "ge") return swap(c, "[^>]>=", 1, 2, ">")
  if (op == "and") return swap(c, "&&", 0, 2, "||")
  if (op == "or") return swap(c, "\\|\\|", 0, 2, "&&")
  if (op == "add") return swap(c, " \\+ ", 1, 1, "-")
  if (op == "sub") return swap(c, " - ", 1, 1, "+")
  if (op == "not") return swap(c, "![^=]", 0, 1, "")
  if (op == "inv") return swap(c, "~[^^&|]", 0, 1, "")
  if (op == "one") return swap(c, "1'"'"'b1", 3, 1, "0")
  if (op == "zero") return swap(c, "1'"'"'b0", 3, 1, "1")
  if (op == "index") {
    match(c, /\[[0-9]+\]/); value = substr(c, RSTART + 1, RLENGTH - 2) + 0
    return substr(c, 1, RSTART) (value > 0 ? value - 1 : value + 1) substr(c, RSTART + RLENGTH - 1)
  }
  if (op == "bor") return swap(c, " \\| ", 1, 1, "&")
  if (op == "band") return swap(c, " & ", 1, 1, "|")
  if (op == "const") {
    match(c, /([2-9]|[1-9][0-9])'"'"'[dhb][0-9a-fA-F]+/); literal = substr(c, RSTART, RLENGTH)
    base = substr(literal, index(literal, "'"'"'") + 1, 1); last = substr(literal, RLENGTH, 1)
    if (base == "d") {
      digits = substr(literal, index(literal, "'"'"'") + 2) + 0
      value = substr(literal, 1, index(literal, "'"'"'") + 1) (digits % 2 ? digits - 1 : digits + 1)
    } else {
      digits = "0123456789abcdef"; value = index(digits, tolower(last)) - 1
      value = substr(literal, 1, RLENGTH - 1) substr(digits, (value % 2 ? value - 1 : value + 1) + 1, 1)
    }
    return substr(c, 1, RSTART - 1) value substr(c, RSTART + RLENGTH)
  }
  return c
}
'

word='([^A-Za-z0-9_]|$)'
export CONTROL="(^|[^A-Za-z0-9_])(if|case|en|we)$word|_en$word|_en_|state|_st_|vld|valid|ready|req|ack|busy|done|start|cnt|count|ptr|full|empty|tick|fire|take|stall|flip|swap|trig|first|last|sel|grant|arm|clear|clr|phase|wait|pend|load|flt|fault|err|miss|strobe|pulse|commit|drop|overflow|cycle|stop|irq|init|_go"

candidates() {
  local file
  for file in $(for unit in $units; do [ -d "rtl/$unit" ] && ls "rtl/$unit"/*.v; done); do
    awk -v file="$file" "$ops_awk"'
      /^[ \t]*`(ifdef|ifndef)/ { depth++; next }
      /^[ \t]*`endif/ { depth--; next }
      depth > 0 || /^[ \t]*`/ { next }
      /^[ \t]*module[ \t(#]/ { header = 1 }
      header { if ($0 ~ /\);/) header = 0; next }
      { c = code_of($0) }
      reset < 0 { reset = 0; next }
      reset > 0 {
        n = split(c, token, /[^a-z_]+/)
        for (i = 1; i <= n && reset; i++) reset += (token[i] == "begin") - (token[i] == "end")
        next
      }
      c ~ /if \(!rst_n\)/ { reset = (c ~ /begin$/) ? 1 : (c ~ /;$/ ? 0 : -1); next }
      declaration { if (c ~ /;/) declaration = 0; next }
      c ~ /^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|function|task)([^a-z_]|$)/ {
        if (c !~ /;/) declaration = 1; next }
      c == "" || c ~ /^(always|for)([^a-z_]|$)/ || c ~ /rst_n/ || c ~ /begin *: *g_/ { next }
      { list = ops(c); if (list == "") next
        kind = (tolower(c) ~ ENVIRON["CONTROL"]) ? "control" : "data"
        print file "\t" FNR "\t" c "\t" kind "\t" list }' "$file"
  done
}

# DRAW
pool=$(candidates)
if [ "$mode" = add ]; then
  taken=$(awk -F'\t' '/^m[0-9]/ { print $3 "\t" $4 "\t" }' "$table")
  pool=$(grep -vF -f <(printf '%s\n' "$taken") <<< "$pool" || true)
  # shuf -n 0 reads nothing, so a kind with no rows to add is skipped.
  draw=$( { [ "$add_control" -eq 0 ] ||
      grep -P "\tcontrol\t" <<< "$pool" | shuf -n "$add_control" --random-source=<(seeded "greenlet-control-$last")
    [ "$add_data" -eq 0 ] ||
      grep -P "\tdata\t" <<< "$pool" | shuf -n "$add_data" --random-source=<(seeded "greenlet-data-$last"); } |
    sort -t $'\t' -k1,1 -k2,2n)
else
  draw=$(for kind in control data; do
    grep -P "\t$kind\t" <<< "$pool" | shuf -n $((count / 2)) --random-source=<(seeded "greenlet-$kind")
  done | sort -t $'\t' -k1,1 -k2,2n)
fi

# TABLE
rows() {
  while IFS=$'\t' read -r file line code kind list; do
    number=$((number + 1))
    op=$(tr ' ' '\n' <<< "$list" | shuf -n 1 --random-source=<(seeded "$file:$line"))
    new=$(awk -v c="$code" -v op="$op" "$ops_awk"'BEGIN { print mutate(c, op) }')
    read -r unit test <<< "$(owner "$file")"
    [ -n "${unit:-}" ] || { unit=$(basename "$(dirname "$file")"); test=-; }
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$number" "$unit" "$file" "$line" "$code" "$new" "$kind" "$test"
  done <<< "$draw"
}

if [ "$mode" = add ]; then
  number=$last
  rows >> "$table"
else
  number=0
  {
    echo "# Generated by dv/mutants/draw.sh. Every row is a deliberate test bug, planted only in a copy of the RTL under build/mut and never in the product."
    printf 'id\tunit\tfile\tline\told\tnew\tkind\ttest\n'
    rows
  } > "$table"
fi

echo "the table holds $(grep -c '^m[0-9]' "$table") rows"
