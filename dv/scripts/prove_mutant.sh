#!/usr/bin/env bash
# Usage: dv/scripts/prove_mutant.sh ID COPY   (proves the mutated file in COPY equivalent to its source with eqy)
set -euo pipefail

id=$1
copy=$2
template=dv/mutants/equiv/$id.eqy
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
[ -f "$template" ] || { echo "prove_mutant: no proof set up for $id"; exit 2; }
command -v eqy > /dev/null || { echo "prove_mutant: eqy not found"; exit 1; }

file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$table")
work=build/mutants/$id.equiv
rm -rf "$work" && mkdir -p "$work"
cp "$file" "$work/gold.sv"
cp "$copy/$file" "$work/gate.sv"
sed -e "s|@RTL@|$(pwd)/rtl|g" "$template" > "$work/$id.eqy"
cd "$work"
timeout -k 30 "${PROOF_TIMEOUT:-1500}" eqy -f "$id.eqy" > eqy.log 2>&1
grep -q "DONE (PASS" eqy.log
