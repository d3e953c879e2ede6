#!/usr/bin/env bash
# ============================================================================
# sim.sh : build a Verilator testbench and run it
# ============================================================================
# usage: dv/sim.sh BUILD_DIR TOP FILELIST [PLUSARGS...]
set -euo pipefail

build=$1
top=$2
flist=$3
shift 3

mkdir -p "$build"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -O2 --x-assign unique --x-initial unique -j 2 \
  -CFLAGS -O1 --top-module "$top" -Mdir "$build/obj" \
  -f "$flist" >"$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  exit 2
}
cd "$build"
exec ./obj/V"$top" +verilator+rand+reset+2 +verilator+seed+1 +verilator+error+limit+1000 "$@"
