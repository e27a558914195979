#!/usr/bin/env bash
# Usage: dv/scripts/draw_mutants.sh [-n COUNT] [-r SEED] [-c CLASS] [-s UNIT=SUITE]... RTL_FILES...
set -euo pipefail

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
helper="python3 dv/scripts/mutants.py"
count=30
seed=cooma
only=
declare -A suite_of=()

while getopts "n:r:c:s:" option; do
    case $option in
        n) count=$OPTARG ;;
        r) seed=$OPTARG ;;
        c) only=$OPTARG ;;
        s) suite_of[${OPTARG%%=*}]=${OPTARG#*=} ;;
        *) exit 2 ;;
    esac
done
shift $((OPTIND - 1))
case $only in "" | control | data) ;; *) echo "draw_mutants: the class is control or data" >&2; exit 2 ;; esac
[ $# -gt 0 ] || { echo "draw_mutants: name the RTL files to draw from" >&2; exit 2; }
for file in "$@"; do
    [ -f "$file" ] || { echo "draw_mutants: no file $file" >&2; exit 1; }
done
[ -f "$table" ] || { echo "draw_mutants: $table is missing" >&2; exit 1; }

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Fixed byte stream, so shuf draws the same lines every time
source_of() { yes "$seed:$1" | head -c 1048576; }

# CANDIDATES NOT YET IN THE TABLE
# A line is taken by its file and text, because edits move line numbers.
awk -F'\t' '!/^#/ && $1 != "id" { print $3 "\t" $6 }' "$table" | sort > "$work/taken"
$helper candidates --text "$@" | awk -F'\t' 'FILENAME == ARGV[1] { taken[$0] = 1; next } !(($1 "\t" $5) in taken)' \
    "$work/taken" - | cut -f1-4 > "$work/candidates"

# DRAW LINES PER UNIT AND CLASS
# A row that left the table is replaced by a draw of its own class (-c), so that half stay control.
class_only() {
    awk -F'\t' -v only="$only" 'BEGIN { OFS = FS }
        only == "control" { $2 += $3; $3 = 0 } only == "data" { $3 += $2; $2 = 0 } { print }'
}

: > "$work/drawn"
while IFS=$'\t' read -r unit control data; do
    short=0
    for class in control data; do
        want=${!class}
        [ "$class" = data ] && want=$((want + short))
        awk -F'\t' -v u="$unit" -v c="$class" '$3 == u && $4 == c' "$work/candidates" \
            | shuf --random-source=<(source_of "$unit:$class") -n "$want" >> "$work/drawn" || true
        got=$(awk -F'\t' -v u="$unit" -v c="$class" '$3 == u && $4 == c' "$work/drawn" | wc -l)
        short=$((want - got))
    done
    [ "$short" -le 0 ] || echo "draw_mutants: unit $unit has $short lines too few" >&2
done < <($helper plan "$count" "$@" | paste - - | cut -f1,3,6 | class_only)

# PICK ONE FAULT PER LINE AND APPEND
last=$(awk -F'\t' '!/^#/ && $1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
while IFS=$'\t' read -r file line unit class; do
    pick=$($helper faults "$file" "$line" | shuf --random-source=<(source_of "$file:$line") -n 1)
    IFS=$'\t' read -r _ old new <<< "$pick"
    last=$((last + 1))
    printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$last" "$unit" "$file" "$line" "$class" "$old" "$new" \
        "${suite_of[$unit]:-$unit}" >> "$table"
done < "$work/drawn"
echo "draw_mutants: $(wc -l < "$work/drawn") rows appended to $table"
