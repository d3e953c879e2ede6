#!/usr/bin/env bash
# ============================================================================
# build_tb.sh : shared Verilator build of one testbench
# ============================================================================
# usage: dv/build_tb.sh BUILD_DIR TOP FILELIST
set -euo pipefail

build=$1
top=$2
flist=$3
root=$(cd "$(dirname "$0")/.." && pwd)

# Build options
# KR_COVERAGE=0 leaves out the coverage points, KR_SIM_OPT sets the C++
# optimisation level. Mutant runs use both, because they read no coverage.
coverage=${KR_COVERAGE:-1}
opt=${KR_SIM_OPT:--O1}
flags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  -O2 --x-assign unique --x-initial unique -j 2 -CFLAGS "$opt")
if [ "$coverage" = 1 ]; then
  # The setup of every coverage point lands in one C++ function, which gcc
  # takes minutes to compile for the larger testbenches unless it is split.
  flags+=(--coverage-line --coverage-user --output-split-cfuncs 2000)
fi

# Shared model folder
# One folder per testbench, file list, working folder and option set, so
# every test of a testbench runs one model. Verilator skips the build when
# no source has changed since the last one.
list=$(realpath "$flist")
key=$(printf '%s\n' "$top" "$list" "$PWD" "${flags[@]}" | sha1sum | cut -c1-12)
shared=$root/build/sim/${top}_$key
mkdir -p "$shared" "$build/obj"

(
  flock -x 9
  verilator "${flags[@]}" --top-module "$top" -Mdir "$shared/obj" \
    -f "$flist" >"$shared/build.log" 2>&1 || {
    cp "$shared/build.log" "$build/build.log"
    tail -40 "$shared/build.log"
    exit 2
  }
  cp "$shared/build.log" "$build/build.log"
) 9>"$shared.lock"

# Run wrapper
# Tests start the model from their own folder, often several times, so each
# run writes its coverage to a file of its own in the run's data folder.
wrapper=$build/obj/V$top
data_default=$root/build/coverage/dat
{
  echo '#!/bin/sh'
  if [ "$coverage" = 1 ]; then
    echo "data=\${KR_COVERAGE_DIR:-$data_default}"
    echo 'mkdir -p "$data"'
    echo "exec \"$shared/obj/V$top\" \"+verilator+coverage+file+\$data/$top.\$(date +%s%N).\$\$.dat\" \"\$@\""
  else
    echo "exec \"$shared/obj/V$top\" \"\$@\""
  fi
} >"$wrapper.tmp.$$"
chmod 755 "$wrapper.tmp.$$"
mv -f "$wrapper.tmp.$$" "$wrapper"
