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

"$(dirname "$0")/build_tb.sh" "$build" "$top" "$flist"
cd "$build"
exec ./obj/V"$top" +verilator+rand+reset+2 +verilator+seed+1 +verilator+error+limit+1000 "$@"
