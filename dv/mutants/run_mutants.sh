#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# run_mutants.sh : run each mutant on a copy against its test
# -----------------------------------------------------------------------------
# Usage: run_mutants.sh [id ...]
#   TABLE    mutant table (default dv/mutants/mutants.tsv)
#   BUILD    build folder (default build), rows run in $BUILD/mutants/<id>
#   TESTS    tests whose rows run (default all), other rows are held
#   JOBS     rows run at once (default 4)
#   TIMEOUT  wall-clock limit of one build and run in seconds (default 3600)
#   RECORD   1 writes the results back into the table
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${TABLE:-$root/dv/mutants/mutants.tsv}
out=${BUILD:-$root/build}/mutants
export root out TIMEOUT=${TIMEOUT:-3600}

# Copy of the working tree without build output or history
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1/src" "$1/build"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$1/src" -xf -
}

# Runtime library objects of the test's base build. They depend only on the
# compiler flags, which a row shares with its base, so the row compiles just
# the generated model, about 20 s of CPU time less. Verilator's makefile names
# itself as their prerequisite, so make is told to take it as old.
reuse_objects() {
  local base=$out/base/$2/build
  (cd "$base" && find . -name 'verilated*.[od]' -exec cp -p --parents {} "$1/build" \;)
  find "$base" -name 'V*.mk' ! -name '*_classes.mk' -printf '-MAKEFLAGS -o -MAKEFLAGS %f '
}

# A failing test that left a simulator binary behind is a kill
run_test() {
  local dir=$1 test=$2 reuse=${3:-} rc=0
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL timeout -k 30 "$TIMEOUT" \
    make -C "$dir/src" BUILD="$dir/build" VSIM_REUSE="$reuse" "$test" >"$dir/log" 2>&1 || rc=$?
  if [ "$rc" -eq 0 ]; then
    echo survived
  elif [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    echo timeout
  elif [ -n "$(find "$dir/build" -type f -perm -u+x 2>/dev/null | head -1)" ]; then
    echo killed
  else
    echo no-build
  fi
}

# One row: id file line class old new test result note
run_row() {
  local id file line class old new test result note dir text indent
  IFS=$'\t' read -r id file line class old new test result note < <(
    awk -F'\t' -v id="$1" '$1 == id' "$table")
  dir=$out/$id
  copy_tree "$dir"
  if ! grep -qx "base-$test passed" "$out/base.txt"; then
    result=base-fail
  else
    text=$(sed -n "${line}p" "$dir/src/$file")
    indent=${text%%[! ]*}
    if [ "${text#"$indent"}" != "$old" ]; then
      result=gone
    else
      NEW="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
        "$dir/src/$file" >"$dir/mutated" && mv "$dir/mutated" "$dir/src/$file"
      result=$(run_test "$dir" "$test" "$(reuse_objects "$dir" "$test")")
    fi
  fi
  printf '%s\t%s\n' "$id" "$result" >"$dir/result"
  printf '%-4s %-10s %-9s %s:%s\n' "$id" "$result" "$test" "$file" "$line"
}

# One unmutated run of a test, so a kill means the mutant failed it
run_base() {
  local dir=$out/base/$1
  copy_tree "$dir"
  echo "base-$1 $([ "$(run_test "$dir" "$1")" = survived ] && echo passed || echo failed)"
}
export -f copy_tree reuse_objects run_test run_row run_base
export table

mkdir -p "$out"
start=$(date +%s)
rows=$(grep -v '^#' "$table" | awk -F'\t' -v ids=" $* " -v tests=" ${TESTS:-} " '
  NR > 1 && (ids == "  " || index(ids, " " $1 " ")) {
    if (tests == "  " || index(tests, " " $7 " ")) print $1 "\t" $7; else held++ }
  END { print held + 0 >"/dev/stderr" }' 2>"$out/held.txt")
held=$(cat "$out/held.txt")

printf '%s\n' "$rows" | cut -f2 | sort -u | xargs -r -P "${JOBS:-4}" -I{} bash -c 'run_base {}' |
  tee "$out/base.txt"
printf '%s\n' "$rows" | cut -f1 | xargs -r -P "${JOBS:-4}" -I{} bash -c 'run_row {}'

# Summary, and the verdict of the run
printf '%s\n' "$rows" | cut -f1 | while read -r id; do [ -z "$id" ] || cat "$out/$id/result"; done \
  >"$out/results.tsv"
echo "$(cut -f2 "$out/results.tsv" | sort | uniq -c | tr '\n' ' ')held $held," \
  "$(($(date +%s) - start)) s"
if [ "${RECORD:-0}" = 1 ]; then
  awk -F'\t' -v OFS='\t' 'NR == FNR { result[$1] = $2; next }
    !/^#/ && ($1 in result) { $8 = result[$1] } { print }' \
    "$out/results.tsv" "$table" >"$out/table.tsv" && cp "$out/table.tsv" "$table"
fi
bad=$(awk -F'\t' 'NR == FNR { if ($9 ~ /^waived:/) waived[$1] = 1; next }
  $2 != "killed" && !($2 == "survived" && $1 in waived) { print $1 }' "$table" "$out/results.tsv")
[ "$(grep -c $'\twaived:' "$table")" -le 2 ] || { echo "more than two waivers"; exit 1; }
[ -z "$bad" ] || { echo "not killed: $(echo $bad)"; exit 1; }
