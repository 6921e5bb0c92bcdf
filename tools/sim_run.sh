#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# sim_run.sh : one cocotb test run on Poppy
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
vpi_library=$(cocotb_config --lib-name-path vpi icarus)

# Simulator options
# The first $error or failed assertion ends the simulation, so cocotb marks the
# running test as failed. Without it the test passes and only the exit code
# tells.
options=(--top "$RUN_TOPLEVEL" --seed "$RUN_SEED" --timescale 1ns/1ps --stop-after-errors 1)
while IFS= read -r parameter; do
  [ -n "$parameter" ] && options+=(-G "$parameter")
done <<<"${RUN_PARAMETERS:-}"
while IFS= read -r plusarg; do
  [ -n "$plusarg" ] && options+=("$plusarg")
done <<<"${RUN_PLUSARGS:-}"
if [ "${RUN_RANDOM_INIT:-0}" = 1 ]; then
  options+=("--two-state=random:$RUN_SEED" --two-state-module "$RUN_TOPLEVEL")
fi

# Options of a calling hook, such as gate_run.sh
read -r -a hook_options <<<"${SIM_OPTIONS:-}"
options+=("${hook_options[@]}")

exec poppy sim -f "$RUN_FILELIST" "${options[@]}" -vpi "$vpi_library"
