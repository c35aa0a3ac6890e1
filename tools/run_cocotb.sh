#!/usr/bin/env bash
# ============================================================================
# run_cocotb.sh : one cocotb test module on the simulator
# ============================================================================
# usage: run_cocotb.sh OUTDIR TOPLEVEL TEST_DIR TEST_MODULE FILELIST [ARGS...]
set -euo pipefail

outdir=$1
toplevel=$2
test_dir=$3
test_module=$4
filelist=$5
shift 5

root=$(pwd)

# Paths may be given from the repository or whole
whole() {
  case $1 in
    /*) echo "$1" ;;
    *) echo "$root/$1" ;;
  esac
}
outdir=$(whole "$outdir")
test_dir=$(whole "$test_dir")
filelist=$(whole "$filelist")

mkdir -p "$outdir"
rm -f "$outdir/results.xml"

export PYGPI_PYTHON_BIN=$(cocotb-config --python-bin)
export GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
export COCOTB_TEST_MODULES=$test_module
export COCOTB_TOPLEVEL=$toplevel
export COCOTB_RESULTS_FILE=$outdir/results.xml
export PYTHONPATH=$test_dir:$root/dv/lib:${PYTHONPATH:-}
export DMSN_ROOT=$root
seed=${SEED:-1}
export COCOTB_RANDOM_SEED=$seed

# A gate netlist starts from X (START=unknown), which is also far faster
# there than the random two-state start
start_options=(--two-state=random:"$seed" --two-state-module "$toplevel")
if [ "${START:-random}" = unknown ]; then
  start_options=()
fi

cd "$outdir"
poppy sim --timescale 1ns/1ps \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" \
  "${start_options[@]}" \
  -F "$filelist" "$@" --top "$toplevel" > sim.log 2>&1 || true
tail -n 40 sim.log
