#!/usr/bin/env bash
set -u

build=${1:-build/formal}
limit=${FORMAL_TIMEOUT:-900}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
proofs=("$here"/*.sby)

# TOOLS AND SOLVERS
missing=0
if [ ! -e "${proofs[0]}" ]; then
  echo "formal: no proof found in $here"
  exit 1
fi
solvers=$(awk '/^\[/ { engines = ($0 == "[engines]") } engines && $1 == "smtbmc" { print $2 }' "${proofs[@]}" | sort -u)
for tool in sby yosys yosys-smtbmc $solvers; do
  [ "$tool" = yices ] && tool=yices-smt2
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    missing=1
  fi
done
[ $missing = 0 ] || exit 1

# PROOFS
failed=0
for proof in "${proofs[@]}"; do
  name=$(basename "$proof" .sby)
  mode=$(awk '$1 == "mode" { print $2 }' "$proof")
  depth=$(awk '$1 == "depth" { print $2 }' "$proof")
  case $mode in
    bmc) method="bounded, depth $depth" ;;
    prove) method="k-induction, depth $depth" ;;
    *) method="mode $mode, depth $depth" ;;
  esac

  begin=$SECONDS
  (cd "$here" && timeout -k 10 "$limit" sby -f -d "$build/$name" "$proof") > "$build/$name.log" 2>&1
  rc=$?
  seconds=$((SECONDS - begin))

  # A proof passes only on sby's own PASS with at least one assertion in the model.
  result=$(awk 'NR == 1 { print $1 }' "$build/$name/status" 2> /dev/null)
  asserts=$(grep -c 'cell \$assert' "$build/$name/model/design_prep.il" 2> /dev/null)
  result=${result:-ERROR}
  asserts=${asserts:-0}
  [ $rc = 124 ] && result=TIMEOUT
  [ "$result" = PASS ] && [ "$asserts" = 0 ] && result=EMPTY
  [ "$result" = PASS ] && [ $rc != 0 ] && result=ERROR
  printf 'formal: %-24s %-8s %-22s %2d assertions %5d s\n' "$name" "$result" "$method" "$asserts" "$seconds"

  if [ "$result" != PASS ]; then
    failed=1
    grep -h 'Assert failed\|ERROR' "$build/$name.log" | sed -E 's/.*## +[0-9:]+ +//; s/^/    /' | sort -u | head -n 10
    echo "    log in $build/$name.log"
  fi
done

exit $failed
