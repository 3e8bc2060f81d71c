#!/usr/bin/env bash
set -euo pipefail

unit=${1:?usage: mutants_draw.sh UNIT N}
count=${2:?usage: mutants_draw.sh UNIT N}
table=dv/mutants.tsv
seed=${MUTANT_SEED:-courser}

test -f "$table" || { echo "$table missing" >&2; exit 1; }
shopt -s nullglob
files=(rtl/crs_"$unit".v rtl/crs_"$unit"_*.v)
test ${#files[@]} -gt 0 || { echo "no RTL file rtl/crs_$unit*.v" >&2; exit 1; }

# every logic line with the first fault of the operator list that applies to it
candidates=$(awk -v OFS='\t' '
  function fault(text,    head, body, done) {
    head = ""; body = text
    if (match(text, /^[ \t]*(else[ \t]+)?(if[ \t]*\(.*\)[ \t]*)?([0-9A-Za-z_`'"'"']+[ \t]*:[ \t]*)?(assign[ \t]+)?[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*[ \t]*(<=|=)[ \t]*/)) {
      head = substr(text, 1, RLENGTH); body = substr(text, RLENGTH + 1)
    }
    if (sub(/==/, "!=", body)) return head body
    if (sub(/!=/, "==", body)) return head body
    if (sub(/<=/, "<", body)) return head body
    if (match(body, /[^<]<[^<=]/)) return head substr(body, 1, RSTART) "<=" substr(body, RSTART + 2)
    if (sub(/>=/, ">", body)) return head body
    if (match(body, /[^>-]>[^>=]/)) return head substr(body, 1, RSTART) ">=" substr(body, RSTART + 2)
    if (sub(/&&/, "||", body)) return head body
    if (sub(/\|\|/, "\\&\\&", body)) return head body
    if (match(body, /[^&]&[^&]/)) return head substr(body, 1, RSTART) "|" substr(body, RSTART + 2)
    if (match(body, /[^|]\|[^|]/)) return head substr(body, 1, RSTART) "&" substr(body, RSTART + 2)
    if (match(body, /[^+]\+[^+:]/)) return head substr(body, 1, RSTART) "-" substr(body, RSTART + 2)
    if (match(body, /[^-]-[^-:>]/)) return head substr(body, 1, RSTART) "+" substr(body, RSTART + 2)
    if (sub(/~/, "", body)) return head body
    if (match(body, /![^=]/)) return head substr(body, 1, RSTART - 1) substr(body, RSTART + 1)
    if (sub(/1'"'"'b0/, "1'"'"'b1", body)) return head body
    if (sub(/1'"'"'b1/, "1'"'"'b0", body)) return head body
    if (head ~ /_reg/ && match(body, /^[0-9]+'"'"'[bdh]0+;/)) { sub(/0+;/, "1;", body); return head body }
    if (match(body, /\[[^]:]+\]/)) return head substr(body, 1, RSTART + RLENGTH - 2) " + 1]" substr(body, RSTART + RLENGTH)
    return ""
  }
  FNR == 1 { in_header = 0; in_comment = 0 }
  {
    line = $0
    if (in_comment) { if (line ~ /\*\//) in_comment = 0; next }
    if (line ~ /^[ \t]*\/\*/) { if (line !~ /\*\//) in_comment = 1; next }
    sub(/[ \t]*\/\/.*$/, "", line)
    if (line ~ /^[ \t]*module[ \t]/) { in_header = 1 }
    if (in_header) { if (line ~ /\)[ \t]*;/) in_header = 0; next }
    if (line ~ /^[ \t]*$/ || line ~ /^[ \t]*`/ || line ~ /^[ \t]*\./) next
    if (line ~ /^[ \t]*(endmodule|begin|end|else|endcase|endgenerate|generate|default)([ \t:;]|$)[ \t:;]*(begin)?[ \t]*$/) next
    if (line ~ /^[ \t]*(input|output|inout|wire|reg|integer|genvar|localparam|parameter)([ \t\[]|$)/ && line !~ /=/) next
    if (line ~ /^[ \t]*\)?[ \t]*;?[ \t]*$/) next
    new = fault(line)
    if (new == "" || new == line) next
    gsub(/^[ \t]+|[ \t]+$/, "", line); gsub(/^[ \t]+|[ \t]+$/, "", new)
    print FILENAME, FNR, line, new
  }' "${files[@]}")

# lines that earlier draws took stay out
taken=$(awk -F '\t' '!/^#/ && NF >= 4 { print $3 "\t" $4 }' "$table")
if [ -n "$taken" ]; then
  candidates=$(grep -v -F -f <(printf '%s\n' "$taken" | sed 's/$/\t/') <<<"$candidates" || true)
fi
test -n "$candidates" || { echo "no line of $unit is left to draw" >&2; exit 1; }

# the stream is seeded by the unit and the rows already drawn, so every draw is repeatable
drawn=$(awk -F '\t' -v unit="$unit" '!/^#/ && $2 == unit' "$table" | wc -l)
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed-$unit-$drawn" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}
next_id=$(awk -F '\t' '!/^#/ && $1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > top) top = n } END { print top + 1 }' "$table")

shuf -n "$count" --random-source=<(random_source) <<<"$candidates" |
  awk -F '\t' -v OFS='\t' -v unit="$unit" -v id="$next_id" '{
    kind = ($3 ~ /(if|case|\?|valid|ready|state|_en\b|enable|count|ptr|full|empty|busy|done|start|last|req|ack|sel|rst)/) ? "control" : "data"
    printf "M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t-\n", id++, unit, $1, $2, kind, $3, $4
  }' | tee -a "$table"
