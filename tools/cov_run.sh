#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# cov_run.sh : one cocotb test run on Verilator with coverage
# ---------------------------------------------------------------------------
set -euo pipefail

: "${RUN_DIR:?}" "${RUN_FILELIST:?}" "${RUN_TOPLEVEL:?}" "${RUN_TEST_MODULES:?}" "${RUN_SEED:?}"
python_bin=${RUN_PYTHON:-python3}
cd "$RUN_DIR"

# cocotb set-up
cocotb_config() { "$python_bin" -m cocotb_tools.config "$@"; }
export COCOTB_TEST_MODULES=$RUN_TEST_MODULES
export COCOTB_TOPLEVEL=$RUN_TOPLEVEL
export COCOTB_RANDOM_SEED=$RUN_SEED
export COCOTB_RESULTS_FILE=$RUN_DIR/results.xml
export PYGPI_PYTHON_BIN=$(cocotb_config --python-bin)
export GPI_USERS="$(cocotb_config --libpython);$(cocotb_config --pygpi-entry-point)"
library_dir=$(cocotb_config --lib-dir)
harness=$(cocotb_config --share)/lib/verilator/verilator.cpp

# Model build
# Lint is a separate step, so warnings do not stop the coverage build.
options=(--cc --exe -Mdir model --top-module "$RUN_TOPLEVEL" --prefix Vtop -o Vtop
  --timescale 1ns/1ps --vpi --public-flat-rw --assert
  --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique)
while IFS= read -r parameter; do
  [ -n "$parameter" ] && options+=("-G$parameter")
done <<<"${RUN_PARAMETERS:-}"
verilator "${options[@]}" -f "$RUN_FILELIST" "$harness" \
  -LDFLAGS "-Wl,-rpath,$library_dir -L$library_dir -lcocotbvpi_verilator"
make -s -C model -f Vtop.mk -j "${RUN_BUILD_JOBS:-2}"

# Run
# Registers start from random values because this model has no x.
plusargs=("+verilator+seed+$RUN_SEED" +verilator+rand+reset+2)
while IFS= read -r plusarg; do
  [ -n "$plusarg" ] && plusargs+=("$plusarg")
done <<<"${RUN_PLUSARGS:-}"
exec ./model/Vtop "${plusargs[@]}"
