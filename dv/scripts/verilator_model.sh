#!/usr/bin/env bash
# Usage: dv/scripts/verilator_model.sh CACHE TOP SOURCES_F "OPTIONS" LOG -- BUILD COMMAND...
# Builds the Verilator model of TOP once for its sources and options, and prints its folder.
set -euo pipefail

cache=$1 top=$2 sources=$3 options=$4 log=$5
shift 6

# MODEL KEY
# Every source file and every file of an include folder goes into the key, so an edit gives a new model.
files=$(grep -v -e '^[-+]' -e '^[[:space:]]*$' "$sources" || true)
include_dirs=$(sed -n 's/^+incdir+//p' "$sources")
key=$({
    echo "$top $options"
    cat "$sources"
    for file in $files; do cat "$file"; done
    for dir in $include_dirs; do find "$dir" -maxdepth 1 -type f | sort | xargs -r cat; done
} | sha1sum | cut -c1-16)
model=$cache/$top-$key

# BUILD UNDER A LOCK
# A second suite of the same model waits here and then finds it built.
mkdir -p "$cache"
exec 9> "$model.lock"
flock 9
if [ -x "$model/Vtop" ]; then
    echo "model $model reused" >> "$log"
else
    rm -rf "$model" && mkdir -p "$model"
    cp "$sources" "$model/sources.f"
    # The options go through the environment, because cocotb's makefile appends its own to them.
    if ! COMPILE_ARGS="-f $model/sources.f $options" "$@" SIM_BUILD="$model" "$model/Vtop" > "$model/build.log" 2>&1; then
        cat "$model/build.log" >> "$log"
        rm -f "$model/Vtop"
        exit 1
    fi
    cat "$model/build.log" >> "$log"
    echo "model $model built" >> "$log"
fi
echo "$model"
