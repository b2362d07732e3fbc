#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# run_mutants.sh : run each mutant on a copy against its test
# -----------------------------------------------------------------------------
# Usage: run_mutants.sh [id ...]
#   TABLE    mutant table (default dv/mutants/mutants.tsv)
#   BUILD    build folder (default build), tests run in $BUILD/mutants/<test>
#   TESTS    tests whose rows run (default all), other rows are held
#   JOBS     tests run at once (default 4), the rows of one test in turn
#   TIMEOUT  wall-clock limit of one build and run in seconds (default 3600)
#   RECORD   1 writes the results back into the table
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${TABLE:-$root/dv/mutants/mutants.tsv}
out=${BUILD:-$root/build}/mutants
export root out table TIMEOUT=${TIMEOUT:-3600}

# Object cache of the run, shared by every test
# Each row of a test is built in the folder of its base run, so the generated
# C++ carries the same source paths, and only the files that the mutated line
# changes miss the cache. Without ccache every row compiles its whole model.
if command -v ccache >/dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$out/ccache} CCACHE_BASEDIR=$out
else
  echo "ccache not found, every row compiles its whole model"
fi

# Memory cells as classes of their own
# Inlined, every macro instance of a RAM gets code of its own. A row that
# widens a RAM (m23 makes the delay lines of gdb_fft_a 512 times deeper) then
# generated 278 MB of C++ that compiled for about 15 minutes, and 25 MB with
# the cells kept out of line. Every build of the run, base runs included,
# takes the same configuration, so a kill never comes from a build change.
mkdir -p "$out"
printf '%s\n' '`verilator_config' 'no_inline -module "gdb_ram_rf_cell"' \
  'no_inline -module "gdb_ram_sp_cell"' >"$out/cells.vlt"
export BUILD_EXTRA="$out/cells.vlt"

# Copy of the working tree without build output or history
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1/src" "$1/build"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$1/src" -xf -
}

# Lines by which a testbench gives its failure verdict: an assertion or
# $error (RTL or testbench), a $fatal such as a cycle watchdog, the FAIL line
# of a unit or top-level testbench and the summary line of the command
# testbench. The size check of a build also prints FAIL, followed by a path.
VERDICT='%(Error|Fatal): .*Assertion failed|^FAIL$|^FAIL tb_gdb_|^FAIL: [^ /]+ (with|watchdog)|^0 passed, 1 failed'
export VERDICT

# A kill is a failing run whose log holds a testbench verdict. A build error
# (no simulator binary left) and a wall-clock timeout are no kill, and any
# other failure, such as a crash of the simulator, is reported as crash. The
# binaries of the run before are removed first, so a row whose build fails
# leaves none.
run_test() {
  local dir=$1 test=$2 log=$3 reuse rc=0
  find "$dir/build" -type f -perm -u+x -delete
  # Verilator writes its makefile again, which would rebuild the runtime
  # library, so make takes it as old
  reuse=$(find "$dir/build" -name 'V*.mk' ! -name '*_classes.mk' -printf '-MAKEFLAGS -o -MAKEFLAGS %f ')
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL timeout -k 30 "$TIMEOUT" \
    make -C "$dir/src" BUILD="$dir/build" VSIM_REUSE="$reuse" VSIM_EXTRA="$BUILD_EXTRA" \
    ${CCACHE_DIR:+OBJCACHE_DIR=$CCACHE_DIR} "$test" >"$log" 2>&1 || rc=$?
  if [ "$rc" -eq 0 ]; then
    echo survived
  elif [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    echo timeout
  elif [ -z "$(find "$dir/build" -type f -perm -u+x 2>/dev/null | head -1)" ]; then
    echo no-build
  elif grep -Eq "$VERDICT" "$log"; then
    echo killed
  else
    echo crash
  fi
}

# One row on the copy of its test: id file line class old new test result note
run_row() {
  local id=$1 dir=$2 passed=$3 file line class old new test result note text indent start
  start=$(date +%s)
  IFS=$'\t' read -r id file line class old new test result note < <(
    awk -F'\t' -v id="$id" '$1 == id' "$table")
  mkdir -p "$out/$id"
  if [ "$passed" != 1 ]; then
    result=base-fail
  else
    text=$(sed -n "${line}p" "$dir/src/$file")
    indent=${text%%[! ]*}
    if [ "${text#"$indent"}" != "$old" ]; then
      result=gone
    else
      cp -p "$dir/src/$file" "$out/$id/original"
      NEW="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
        "$out/$id/original" >"$dir/src/$file"
      result=$(run_test "$dir" "$test" "$out/$id/log")
      cp "$out/$id/original" "$dir/src/$file"
    fi
  fi
  printf '%s\t%s\n' "$id" "$result" >"$out/$id/result"
  printf '%-4s %-10s %-9s %s:%s, %d s\n' "$id" "$result" "$test" "$file" "$line" \
    $(($(date +%s) - start))
}

# One unmutated run of a test, so a kill means the mutant failed it, then
# its rows in turn on the same copy. The base run is kept although make test
# runs the same test. It checks the test in the build configuration of the
# rows, and its objects serve every row whose mutated line leaves the model's
# class header alone.
run_group() {
  local test=$1 dir=$out/$1 passed=0 id start=$(date +%s)
  copy_tree "$dir"
  [ "$(run_test "$dir" "$test" "$dir/base.log")" = survived ] && passed=1
  echo "base-$test $([ "$passed" = 1 ] && echo passed || echo failed)," \
    "$(($(date +%s) - start)) s" | tee "$dir/base.txt"
  for id in $(awk -F'\t' -v t="$test" '$2 == t { print $1 }' "$out/rows.tsv"); do
    run_row "$id" "$dir" "$passed"
  done
}
export -f copy_tree run_test run_row run_group

mkdir -p "$out"
start=$(date +%s)
grep -v '^#' "$table" | awk -F'\t' -v ids=" $* " -v tests=" ${TESTS:-} " '
  NR > 1 && (ids == "  " || index(ids, " " $1 " ")) {
    if (tests == "  " || index(tests, " " $7 " ")) print $1 "\t" $7; else held++ }
  END { print held + 0 >"/dev/stderr" }' >"$out/rows.tsv" 2>"$out/held.txt"
held=$(cat "$out/held.txt")

# Tests with the most rows start first, because their rows run in turn
tests=$(cut -f2 "$out/rows.tsv" | sort | uniq -c | sort -k1,1nr -k2 | awk '{ print $2 }')
printf '%s\n' $tests | xargs -r -P "${JOBS:-4}" -I{} bash -c 'run_group {}'
for test in $tests; do cat "$out/$test/base.txt"; done >"$out/base.txt"

# Summary, and the verdict of the run
cut -f1 "$out/rows.tsv" | while read -r id; do [ -z "$id" ] || cat "$out/$id/result"; done \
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
