#!/usr/bin/env bash
# Usage: dv/scripts/prove_mutant.sh ID COPY   (proves the mutated file in COPY equivalent to its source with eqy)
set -euo pipefail

id=$1
copy=$2
template=dv/mutants/equiv/$id.eqy
reduce=dv/mutants/equiv/$id.sed
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
[ -f "$template" ] || { echo "prove_mutant: no proof set up for $id"; exit 2; }
command -v eqy > /dev/null || { echo "prove_mutant: eqy not found"; exit 1; }

file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$table")
[ -n "$file" ] && [ -f "$file" ] || { echo "prove_mutant: no file for $id in $table"; exit 1; }

# The product list of the row's block: the controller's for a file under rtl/mcc/, else the slice's
case $file in
    rtl/mcc/*) product=rtl/coo_mcc.f ;;
    *) product=rtl/coo_llc.f ;;
esac
[ -f "$product" ] || { echo "prove_mutant: $product is missing"; exit 1; }

# The template names the module of the row's file and the rest of the product, so a row
# whose line moves to another module or file needs only its file column updated.
top=
if grep -q @TOP@ "$template"; then
    top=$(sed -nE 's/^module[[:space:]]+([A-Za-z_][A-Za-z0-9_]*).*/\1/p' "$file" | sed -n 1p)
    [ -n "$top" ] || { echo "prove_mutant: no module found in $file"; exit 1; }
fi
sources=
if grep -q @SOURCES@ "$template"; then
    listed=$(sed -E -e 's|//.*||' -e 's/^[[:space:]]+|[[:space:]]+$//g' -e '/^(#|$)/d' "$product")
    grep -qxF "$file" <<< "$listed" || { echo "prove_mutant: $file is not in $product"; exit 1; }
    sources=$(grep -vxF "$file" <<< "$listed" | tr '\n' ' ')
fi

work=build/mutants/$id.equiv
rm -rf "$work" && mkdir -p "$work"
cp "$file" "$work/gold.sv"
cp "$copy/$file" "$work/gate.sv"
base=$(pwd)

# A reduced configuration: ID.sed is applied to copies of the sources and of both sides, and
# must change at least one source, so a stale edit cannot silently prove the full size.
if [ -f "$reduce" ]; then
    mkdir -p "$work/src"
    cp -r rtl "$work/src/"
    find "$work/src" -name '*.sv' -exec sed -i -f "$reduce" {} +
    sed -i -f "$reduce" "$work/gold.sv" "$work/gate.sv"
    diff -rq rtl "$work/src/rtl" > /dev/null && { echo "prove_mutant: $reduce changes no source"; exit 1; }
    base=$(cd "$work/src" && pwd)
fi
sources=$(for source in $sources; do printf '%s/%s ' "$base" "$source"; done)
sed -e "s|@RTL@|$base/rtl|g" -e "s|@TOP@|$top|g" -e "s|@SOURCES@|$sources|g" "$template" > "$work/$id.eqy"
cd "$work"
timeout -k 30 "${PROOF_TIMEOUT:-1500}" eqy -f "$id.eqy" > eqy.log 2>&1
grep -q "DONE (PASS" eqy.log
