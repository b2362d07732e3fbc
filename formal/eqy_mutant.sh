#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# eqy_mutant.sh : equivalence check of one mutant row with eqy
# -----------------------------------------------------------------------------
# Usage: eqy_mutant.sh id
#   BUILD  build folder (default build), the run is in $BUILD/formal/eqy/<id>
#   JOBS   partitions run at once (default 2)
# The row's mutant is applied to a copy of its file, and formal/gdb_<id>.eqy
# compares the copy with the original. Any partition not proved fails. The
# copies of rtl/, formal/ and dv/macros/ give the configuration its harnesses
# and memory models.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
id=$1
table=$root/dv/mutants/mutants.tsv
work=${BUILD:-$root/build}/formal/eqy/$id
config=$root/formal/gdb_$id.eqy

IFS=$'\t' read -r _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
rm -rf "$work"
mkdir -p "$work/gate" "$work/dv"
cp -r "$root/rtl" "$work/rtl"
cp -r "$root/formal" "$work/formal"
cp -r "$root/dv/macros" "$work/dv/macros"

# Mutant on the copy, as run_mutants.sh applies it
text=$(sed -n "${line}p" "$root/$file")
indent=${text%%[! ]*}
if [ "${text#"$indent"}" != "$old" ]; then
  echo "eqy_mutant: line $line of $file no longer reads as row $id expects" >&2
  exit 1
fi
NEW="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
  "$root/$file" >"$work/gate/$(basename "$file")"

cp "$config" "$work/run.eqy"
cd "$work"
start=$(date +%s)
eqy -f -j "${JOBS:-2}" run.eqy >eqy.log 2>&1 || true
seconds=$(($(date +%s) - start))

proved=$(grep -c "Proved equivalence of partition" eqy.log || true)
open=$(grep -c "Could not prove\|encountered an error" eqy.log || true)
if [ "$proved" -eq 0 ] || [ "$open" -ne 0 ] || ! grep -q "Successfully proved designs equivalent" eqy.log; then
  echo "eqy_mutant: $id not proved equivalent ($proved partitions proved, $open open), see $work/eqy.log"
  exit 1
fi
echo "eqy_mutant: $id proved equivalent, $proved partitions, $seconds s"
