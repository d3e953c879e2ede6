#!/usr/bin/env bash
# ============================================================================
# build_tb.sh : shared Verilator build of one testbench
# ============================================================================
# usage: dv/build_tb.sh BUILD_DIR TOP FILELIST [VERILATOR_OPTION...]
set -euo pipefail

# The body is one block, so bash reads all of it before it runs, and an edit
# of this file never breaks a build in progress
{
build=$1
top=$2
flist=$3
shift 3
extra=("$@")
root=$(cd "$(dirname "$0")/.." && pwd)

# Build options
# Most unit simulations run for seconds after a build of minutes, so their
# C++ is compiled without optimisation. Testbenches whose runs outweigh their
# build keep -O1 for the code that runs every cycle. The code that runs once
# (construction, coverage setup, initial blocks) is about half of the C++ and
# is always compiled at -O0. KR_SIM_OPT overrides the level of the per-cycle
# code, and KR_COVERAGE=0 leaves out the coverage points.
case $top in
  tb_kr_rsp | tb_kr_dfft | tb_jac | tb_kr_refine | tb_kr_cube | tb_kr_cfar | tb_kr_ingress | \
    tb_kr_fe | tb_kr_rfft | tb_kr_fft_sdf) opt=-O1 ;;
  *) opt=-O0 ;;
esac
opt=${KR_SIM_OPT:-$opt}
coverage=${KR_COVERAGE:-1}

# Gate-level run
# make gls_test sets KR_GLS_SOURCES to a list of a netlist and its macro
# models, which replace the RTL of the file list. Coverage points are left
# out, because a netlist has no lines of the RTL to count.
if [ -n "${KR_GLS_SOURCES:-}" ]; then
  mkdir -p "$build"
  python3 "$root/dv/gls/gls_filelist.py" "$flist" "$KR_GLS_SOURCES" >"$build/gls.f"
  flist=$build/gls.f
  coverage=0
fi

# C++ file split
# Each C++ file costs a compiler start, a read of the precompiled header and
# its own copy of the inline runtime code, which outweigh the compile of a
# small model. Unsplit, Verilator compiles the model as one unit, so -O0
# models are not split. Optimised models are split every 100,000 statements,
# so that the run-once code of a large model stays at -O0, and a model below
# that size is one unit at the optimised level.
if [ "$opt" = -O0 ]; then split=0; else split=100000; fi

flags=(--main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style
  -O2 --x-assign unique --x-initial unique --output-split "$split" "${extra[@]}")
make_flags=(-j 2 "OPT_FAST=$opt" OPT_SLOW=-O0 "OPT_GLOBAL=$opt")
if [ "$coverage" = 1 ]; then
  # The setup of every coverage point lands in one C++ function, which gcc
  # takes minutes to compile for the larger testbenches unless it is split.
  flags+=(--coverage-line --coverage-user --output-split-cfuncs 2000
    "$root/dv/coverage/testbench.vlt")
fi

# Shared model folder
# One folder per testbench, file list, working folder and option set, so
# every test of a testbench runs one model. Verilator skips the build when
# no source has changed since the last one.
list=$(realpath "$flist")
key=$(printf '%s\n' "$top" "$list" "$PWD" "${flags[@]}" "${make_flags[@]}" | sha1sum |
  cut -c1-12)
shared=$root/build/sim/${top}_$key
mkdir -p "$shared" "$build/obj"

# Verilator runtime
# Every model compiles the same runtime library (verilated.cpp and the files
# beside it, about 25 s of CPU) with the same flags. The objects of the first
# build of each option set are kept, and a model whose C++ was just written
# gets fresh copies of them before make runs, so make finds them up to date.
# KR_RUNTIME_DIR lets mutant copies of the tree share the objects of the tree
# that started them.
runtime_key=$(printf '%s\n' "$(verilator --version)" "$coverage" "${extra[@]}" \
  "${make_flags[@]}" | sha1sum | cut -c1-12)
runtime=${KR_RUNTIME_DIR:-$root/build/sim}/runtime_$runtime_key

# Verilator writes the C++ and make compiles it, in two steps so that the
# runtime objects can be put in between. The shared folder keeps the log of
# the last build that did work. Its last line gives the wall and CPU seconds
# of that build.
build_model() {
  verilator "${flags[@]}" --top-module "$top" -Mdir "$shared/obj" -f "$flist" || return
  if [ -d "$runtime" ] && [ ! "$shared/obj/verilated.o" -nt "$shared/obj/V$top.mk" ]; then
    cp "$runtime"/verilated* "$shared/obj/"
  fi
  make -C "$shared/obj" -f "V$top.mk" "${make_flags[@]}"
}
(
  flock -x 9
  rm -f "$shared/build.failed"
  TIMEFORMAT="%R %U %S"
  { time build_model >"$build/build.log" 2>&1; } 2>"$build/build.time" || {
    cp "$build/build.log" "$shared/build.failed"
    tail -40 "$build/build.log"
    exit 2
  }
  if ! grep -q "Built from 0.000 MB sources in 0 modules" "$build/build.log"; then
    awk -v top="$top" '{ printf "build of %s: %.1f s wall, %.1f s CPU\n", top, $1, $2 + $3 }' \
      "$build/build.time" >>"$build/build.log"
    cp "$build/build.log" "$shared/build.log"
  fi
  if [ ! -d "$runtime" ]; then
    mkdir -p "$runtime.$$"
    cp "$shared"/obj/verilated*.o "$shared"/obj/verilated*.d "$runtime.$$/"
    mv -T "$runtime.$$" "$runtime" 2>/dev/null || rm -rf "$runtime.$$"
  fi
) 9>"$shared.lock"

# Run wrapper
# Tests start the model from their own folder, often several times, so each
# run writes its coverage to a file of its own in the run's data folder,
# named after the test that dv/run.py passes in KR_TEST.
wrapper=$build/obj/V$top
data_default=$root/build/coverage/dat
{
  echo '#!/bin/sh'
  if [ "$coverage" = 1 ]; then
    echo "data=\${KR_COVERAGE_DIR:-$data_default}"
    echo 'mkdir -p "$data"'
    echo "exec \"$shared/obj/V$top\" \"+verilator+coverage+file+\$data/\${KR_TEST:-$top}.\$(date +%s%N).\$\$.dat\" \"\$@\""
  else
    echo "exec \"$shared/obj/V$top\" \"\$@\""
  fi
} >"$wrapper.tmp.$$"
chmod 755 "$wrapper.tmp.$$"
mv -f "$wrapper.tmp.$$" "$wrapper"
exit 0
}
