#!/usr/bin/env bash
# Draw one-line RTL mutants
set -u

here=$(cd "$(dirname "$0")" && pwd)
repo_root=$(cd "$here/../.." && pwd)
table=${MUTANTS_TABLE:-$here/mutants.tsv}
registry=${REGISTRY:-$repo_root/dv/tests/tests.tsv}
src_root=${SRC_ROOT:-$repo_root}
seed_base=casiquiare-dba-mutants

usage() {
  echo "usage: $0 -u UNIT -t TEST -n COUNT [-s REVISION] FILE..." >&2
  echo "  Appends COUNT rows for UNIT, caught by registry row TEST, drawn from FILE (repository paths)," >&2
  echo "  or only from the lines that changed since REVISION." >&2
  exit 2
}

unit=""
test_name=""
count=""
since=""
while getopts "u:t:n:s:" option; do
  case $option in
    u) unit=$OPTARG ;;
    t) test_name=$OPTARG ;;
    n) count=$OPTARG ;;
    s) since=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[ -n "$unit" ] && [ -n "$test_name" ] && [[ $count =~ ^[0-9]+$ ]] && [ $# -gt 0 ] || usage
[[ $unit =~ ^[a-z0-9_]+$ ]] || { echo "draw: unit names use a-z, 0-9 and _" >&2; exit 2; }

# Check the catching test
python3 "$repo_root/dv/registry_report.py" rows --registry "$registry" --only "$test_name" >/dev/null || exit 2

# Start the table
if [ ! -f "$table" ]; then
  printf '%s\n' \
    "# Deliberate test bugs: each row is applied to a copy of rtl/ only, never to the design itself" \
    "# id	file	line	old	new	test	status" \
    "# A survivor proved equivalent has the status \"waived: <reason>\"" >"$table"
fi

# Repeatable byte stream for shuf
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

# List every applicable fault: class, file, line, old text, new text
mutation_options() {
  local file=$1
  (cd "$src_root" && awk -v file="$file" '
    function trim(text) {
      sub(/^[ \t]+/, "", text)
      sub(/[ \t]+$/, "", text)
      return text
    }
    function emit(new_code) {
      print class "\t" file "\t" FNR "\t" trim($0) "\t" trim(new_code comment)
    }
    # Replace each occurrence of a literal, with guards on its neighbours
    function swap(from, to, bad_before, bad_after,    start, at, before, after) {
      start = 1
      while ((at = index(substr(code, start), from)) > 0) {
        at += start - 1
        before = substr(code, at - 1, 1)
        after = substr(code, at + length(from), 1)
        if ((bad_before == "" || index(bad_before, before) == 0) &&
            (bad_after == "" || index(bad_after, after) == 0) &&
            (from != " <= " || depth_at(at) > 0)) {
          emit(substr(code, 1, at - 1) to substr(code, at + length(from)))
        }
        start = at + 1
      }
    }
    function depth_at(position,    i, level, character) {
      level = 0
      for (i = 1; i < position; i++) {
        character = substr(code, i, 1)
        if (character == "(") level++
        if (character == ")") level--
      }
      return level
    }
    # Swap _r and _nxt where both names exist, right of any assignment
    function swap_suffix(from, to,    rest, offset, name, base, at, end_at, left_end) {
      left_end = 0
      if (match(code, /^[ \t]*(assign[ \t]+)?[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*[ \t]*<?=[^=]/)) left_end = RLENGTH
      rest = code
      offset = 0
      while (match(rest, /[A-Za-z_][A-Za-z0-9_$]*/)) {
        name = substr(rest, RSTART, RLENGTH)
        at = offset + RSTART
        end_at = at + RLENGTH
        if (at > left_end && length(name) > length(from) && substr(name, length(name) - length(from) + 1) == from) {
          base = substr(name, 1, length(name) - length(from))
          if ((base to) in names) {
            emit(substr(code, 1, at - 1) base to substr(code, end_at))
          }
        }
        offset = end_at - 1
        rest = substr(code, end_at)
      }
    }
    function is_control_name(name,    parts, count, i) {
      count = split(name, parts, "_")
      for (i = 1; i <= count; i++) {
        if (parts[i] ~ /^(state|en|enable|valid|ready|we|req|ack|push|pop|stall|load|sel|grant|start|done|busy|commit|flush|clear|clr|hold|kill)$/) return 1
      }
      return 0
    }
    FNR == 1 { pass++ }
    pass == 1 {
      line = $0
      while (match(line, /[A-Za-z_][A-Za-z0-9_$]*/)) {
        names[substr(line, RSTART, RLENGTH)] = 1
        line = substr(line, RSTART + RLENGTH)
      }
      next
    }
    {
      # Split off a trailing comment
      code = $0
      comment = ""
      at = index(code, "//")
      if (at > 0) {
        comment = substr(code, at)
        code = substr(code, 1, at - 1)
      }
      stripped = trim(code)

      # Skip assertion sections
      if (stripped ~ /^`ifndef[ \t]+SYNTHESIS/) { skip_depth = 1; next }
      if (skip_depth > 0) {
        if (stripped ~ /^`if/) skip_depth++
        if (stripped ~ /^`endif/) skip_depth--
        next
      }

      # Track always blocks
      if (stripped ~ /^always(_ff|_comb|_latch)?([ \t@(]|$)/) {
        in_always = 1
        block_depth = 0
        opened = 0
      }
      line_opens = gsub(/(^|[^A-Za-z0-9_])begin([^A-Za-z0-9_]|$)/, "&", stripped)
      line_closes = gsub(/(^|[^A-Za-z0-9_])end([^A-Za-z0-9_]|$)/, "&", stripped)
      was_in_always = in_always

      if (in_always) {
        block_depth += line_opens - line_closes
        if (line_opens > 0) opened = 1
        if ((opened && block_depth <= 0) || (!opened && stripped ~ /;$/)) in_always = 0
      }

      # Leave out lines that hold no logic
      if (stripped == "" || index($0, "\t") > 0) next
      if (stripped ~ /^(`|module|import|package|parameter|localparam|input|output|inout|logic|wire|reg|bit|int|integer|typedef|function|task|genvar|for[ \t(]|\.)/) next
      if (stripped ~ /(assert|assume|cover|\$display|\$error|\$fatal|\$warning|\$info)/) next

      # Classify the line
      class = "other"
      if (was_in_always && stripped ~ /(^|[^A-Za-z0-9_])(if|case|casez|casex)[ \t]*\(/) class = "control"
      target = stripped
      sub(/^assign[ \t]+/, "", target)
      if (match(target, /^[A-Za-z_][A-Za-z0-9_]*/) && is_control_name(substr(target, 1, RLENGTH))) class = "control"

      # List the faults of the line
      swap("==", "!=", "=!", "=")
      swap("!=", "==", "", "=")
      swap("&&", "||", "", "")
      swap("||", "&&", "", "")
      swap(" < ", " <= ", "", "")
      swap(" > ", " >= ", "", "")
      swap(" >= ", " > ", "", "")
      swap(" <= ", " < ", "", "")
      swap(" + ", " - ", "", "")
      swap(" - ", " + ", "", "")
      swap(" & ", " | ", "", "")
      swap(" | ", " & ", "", "")
      swap("1'\''b1", "1'\''b0", "", "")
      swap("1'\''b0", "1'\''b1", "", "")
      swap("'\''1", "'\''0", "0123456789ABCDEFGHIJKLMNOPQRSTUVWXYZabcdefghijklmnopqrstuvwxyz_)", "0123456789abcdefghijklmnopqrstuvwxyz_")
      swap("'\''0", "'\''1", "0123456789ABCDEFGHIJKLMNOPQRSTUVWXYZabcdefghijklmnopqrstuvwxyz_)", "0123456789abcdefghijklmnopqrstuvwxyz_")
      swap("!", "", "", "=")
      swap("~", "", "^", "^&|")
      swap_suffix("_r", "_nxt")
      swap_suffix("_nxt", "_r")
    }
  ' "$file" "$file")
}

# Gather the faults of every file
options=$(mktemp)
taken=$(mktemp)
trap 'rm -f "$options" "$taken"' EXIT
for file in "$@"; do
  file=${file#./}
  case $file in
    rtl/*.sv) ;;
    *) echo "draw: $file is not an RTL file under rtl/" >&2; exit 2 ;;
  esac
  if [ ! -f "$src_root/$file" ]; then
    echo "draw: no file $file in the repository" >&2
    exit 2
  fi
  mutation_options "$file" >>"$options" || exit 2
done

# Keep only the lines that changed since the revision
if [ -n "$since" ]; then
  changed=$(mktemp)
  for file in "$@"; do
    file=${file#./}
    (cd "$src_root" && git diff -U0 "$since" -- "$file") | awk -v file="$file" '
      /^@@/ {
        split($3, added, ",")
        first = substr(added[1], 2)
        count = (length(added) > 1) ? added[2] : 1
        for (i = 0; i < count; i++) print file "\t" (first + i)
      }
    ' >>"$changed" || { rm -f "$changed"; echo "draw: no diff against $since" >&2; exit 2; }
  done
  awk -F'\t' -v changed_file="$changed" '
    FILENAME == changed_file { keep[$1 "\t" $2] = 1; next }
    ($2 "\t" $3) in keep
  ' "$changed" "$options" >"$options.kept" && mv "$options.kept" "$options"
  rm -f "$changed"
fi

# Leave out lines that already have a row
awk -F'\t' '!/^#/ && NF >= 3 { print $2 "\t" $3 }' "$table" >"$taken"
lines_of() {
  awk -F'\t' -v class="$1" -v taken_file="$taken" '
    FILENAME == taken_file { taken[$0] = 1; next }
    $1 == class && !(($2 "\t" $3) in taken) { print $2 "\t" $3 }
  ' "$taken" "$options" | sort -u
}
control_lines=$(lines_of control)
other_lines=$(lines_of other)
control_total=$(printf '%s' "$control_lines" | grep -c . || true)
other_total=$(printf '%s' "$other_lines" | grep -c . || true)
echo "draw: $control_total control lines and $other_total other lines with a fault to apply"

# Split the count half and half
want_control=$(((count + 1) / 2))
want_other=$((count - want_control))
if [ "$want_control" -gt "$control_total" ]; then
  want_other=$((want_other + want_control - control_total))
  want_control=$control_total
fi
if [ "$want_other" -gt "$other_total" ]; then
  want_control=$((want_control + want_other - other_total))
  want_other=$other_total
fi
if [ "$want_control" -ne $(((count + 1) / 2)) ]; then
  echo "draw: warning: $want_control control and $want_other other lines, not half and half"
fi
if [ "$want_control" -gt "$control_total" ] || [ $((want_control + want_other)) -lt "$count" ]; then
  echo "draw: only $((control_total + other_total)) lines to draw from, $count wanted" >&2
  exit 1
fi

# Number the new rows after the highest of the unit, because removed rows leave gaps
highest=$(awk -F'\t' -v unit="$unit" '
  !/^#/ && index($1, unit "-") == 1 {
    number = substr($1, length(unit) + 2)
    if (number ~ /^[0-9]+$/ && number + 0 > highest) highest = number + 0
  }
  END { print highest + 0 }
' "$table")
all_rows=$(awk -F'\t' '!/^#/ && NF > 0' "$table" | wc -l)
seed="$seed_base-$unit-$all_rows"
number=$highest

# Draw lines, then one fault on each
draw_lines() {
  [ "$2" -gt 0 ] || return 0
  printf '%s\n' "$1" | shuf --random-source=<(random_source "$seed-$3") -n "$2"
}
{
  draw_lines "$control_lines" "$want_control" control
  draw_lines "$other_lines" "$want_other" other
} | while IFS=$'\t' read -r file line; do
  number=$((number + 1))
  id=$(printf '%s-%02d' "$unit" "$number")
  fault=$(awk -F'\t' -v file="$file" -v line="$line" '$2 == file && $3 == line { print $4 "\t" $5 }' "$options" |
    shuf --random-source=<(random_source "$seed-$file-$line") -n 1)
  printf '%s\t%s\t%s\t%s\t%s\t\n' "$id" "$file" "$line" "$fault" "$test_name" >>"$table"
  echo "draw: $id $file:$line"
  printf '    - %s\n    + %s\n' "${fault%%$'\t'*}" "${fault#*$'\t'}"
done
