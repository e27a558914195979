#!/usr/bin/env bash
# Usage: dv/scripts/run_mutants.sh [ID...]   (all rows of the table when no ID is named)
set -euo pipefail

root=$(pwd)
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=dv/mutants/waivers.txt
known=dv/known_issues.txt
out=build/mutants
venv=$(realpath -m "${VENV:-build/venv}")
jobs=${JOBS:-$(nproc)}

row_ids() { awk -F'\t' '!/^#/ && $1 != "id" && NF { print $1 }' "$table"; }
row_file() { awk -F'\t' -v id="$1" '$1 == id { print $3 }' "$table"; }
# A row belongs to the controller when its file is under rtl/mcc/, and to the slice otherwise.
block_of() { case $1 in rtl/mcc/*) echo mcc ;; *) echo llc ;; esac; }

# ONE MUTANT
run_one() {
    local id=$1 copy=$out/$1 unit file line class old new suite filter verdict
    IFS=$'\t' read -r _ unit file line class old new suite filter < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
    rm -rf "$copy" && mkdir -p "$copy"
    tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

    if ! python3 dv/scripts/mutants.py patch "$copy/$file" "$line" "$old" "$new" > "$out/$id.log" 2>&1; then
        verdict=not-applied
    else
        make -C "$copy" --no-print-directory "test-$suite" VENV="$venv" ${filter:+TEST_FILTER="$filter"} \
            >> "$out/$id.log" 2>&1 || true
        case $(head -n 1 "$copy/build/test/$suite/outcome.txt" 2>/dev/null || echo none) in
            fail) verdict=killed ;;
            pass)
                verdict=survived
                # A survivor with a proof set up is checked for equivalence with its source.
                if [ -f "dv/mutants/equiv/$id.eqy" ]; then
                    if dv/scripts/prove_mutant.sh "$id" "$copy" >> "$out/$id.log" 2>&1; then
                        verdict=equivalent
                    else
                        verdict=survived
                    fi
                fi
                ;;
            timeout) verdict=timeout ;;
            build-error) verdict=build-error ;;
            *) verdict=error ;;
        esac
    fi
    printf '%s\t%s\t%s\t%s:%s\t%s\n' "$id" "$verdict" "$suite" "$file" "$line" "$class" > "$out/$id.result"
    echo "$id $verdict ($suite, $file:$line)"
    # Survivors keep their copy for inspection.
    [ "$verdict" = survived ] || rm -rf "$copy"
}

if [ "${1:-}" = --one ]; then
    run_one "$2"
    exit 0
fi

# CHECKS BEFORE ANY RUN
[ -f "$table" ] || { echo "mutants: $table is missing"; exit 1; }
ids=$(if [ $# -gt 0 ]; then printf '%s\n' "$@"; else row_ids; fi)
[ -n "$ids" ] || { echo "mutants: $table has no rows, so no mutant can run"; exit 1; }
waived=$(awk '!/^#/ && NF { print $1 }' "$waivers" 2> /dev/null || true)
waived_blocks=
for id in $waived; do
    file=$(row_file "$id")
    [ -n "$file" ] || { echo "mutants: waiver $id in $waivers names no row of $table"; exit 1; }
    waived_blocks+="$(block_of "$file")"$'\n'
done
for block in llc mcc; do
    count=$(grep -cx "$block" <<< "$waived_blocks" || true)
    [ "$count" -le 2 ] || { echo "mutants: $count waivers of the $block block in $waivers, at most two per block"; exit 1; }
done
awk '!/^#/ && NF && NF < 2 { bad = 1 } END { exit bad }' "$waivers" 2> /dev/null \
    || { echo "mutants: every waiver in $waivers needs a reason"; exit 1; }
[ -d "$venv" ] || { echo "mutants: no Python environment in $venv, run make venv"; exit 1; }

# RUN IN PARALLEL
mkdir -p "$out"
rm -f "$out"/*.result
echo "$ids" | xargs -P "$jobs" -I{} "$0" --one {}

# SUMMARY
status=0
for id in $ids; do
    result=$out/$id.result
    if [ ! -f "$result" ]; then
        echo "$id: no result"
        status=1
        continue
    fi
    verdict=$(cut -f2 "$result")
    case $verdict in
        killed) ;;
        equivalent) echo "$id: survived, proved equivalent to its source (see $out/$id.equiv/eqy.log)" ;;
        survived | timeout)
            if grep -qw "^$id" <<< "$waived"; then
                echo "$id: survived, waived ($(awk -v id="$id" '$1 == id { $1 = ""; print substr($0, 2) }' "$waivers"))"
            elif grep -q "^mutants::$id[[:space:]]" "$known" 2> /dev/null; then
                echo "$id: $verdict, KNOWN ISSUE ($(awk -v key="mutants::$id" '$1 == key { $1 = ""; print substr($0, 2) }' "$known"))"
            else
                echo "$id: $verdict, see $out/$id"
                status=1
            fi
            ;;
        *)
            echo "$id: $verdict, not a kill, see $out/$id.log"
            status=1
            ;;
    esac
done
cut -f2 "$out"/*.result | sort | uniq -c | awk '{ printf "%s %s\n", $1, $2 }'
exit $status
