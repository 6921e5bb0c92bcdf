#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# cov_run.sh : one cocotb test run on Verilator with coverage
# ---------------------------------------------------------------------------
set -euo pipefail

mode=${1:-all}
case "$mode" in
  build | run | all) ;;
  *)
    echo "cov_run.sh: unknown step $mode (build, run or all)" >&2
    exit 2
    ;;
esac
python_bin=${RUN_PYTHON:-python3}
cocotb_config() { "$python_bin" -m cocotb_tools.config "$@"; }

# Model build
# Lint is a separate step, so warnings do not stop the coverage build. The
# evaluation code is compiled at -Og and the set-up code at -O0. At -O1 the
# top's model (about 110 MB of C++) compiled five to ten times slower, and at
# -O0 throughout it ran several times slower. Splitting the C++ into small
# files lets the compile use RUN_BUILD_JOBS cores.
build_model() {
  local model_dir=$1
  : "${RUN_FILELIST:?}" "${RUN_TOPLEVEL:?}"
  local library_dir harness jobs
  library_dir=$(cocotb_config --lib-dir)
  harness=$(cocotb_config --share)/lib/verilator/verilator.cpp
  jobs=${RUN_BUILD_JOBS:-2}
  local options=(--cc --exe -Mdir "$model_dir" --top-module "$RUN_TOPLEVEL" --prefix Vtop -o Vtop
    --timescale 1ns/1ps --vpi --public-flat-rw --assert
    --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style
    --x-assign unique --x-initial unique
    --output-split 20000 --output-split-cfuncs 2000)
  while IFS= read -r parameter; do
    [ -n "$parameter" ] && options+=("-G$parameter")
  done <<<"${RUN_PARAMETERS:-}"
  verilator "${options[@]}" -f "$RUN_FILELIST" "$harness" \
    -LDFLAGS "-Wl,-rpath,$library_dir -L$library_dir -lcocotbvpi_verilator"
  local build=(make -s --no-print-directory -C "$model_dir" -f Vtop.mk -j "$jobs"
    OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og)
  if [ -n "${RUN_RUNTIME_DIR:-}" ]; then
    "${build[@]}" Vtop__ALL.a verilator.o
    share_runtime "$model_dir" "${build[@]}"
  fi
  "${build[@]}"
}

# Shared run-time library
# Verilator's run-time objects do not depend on the design, and compiling
# them took about half of a unit model's build. The first model built with a
# given set of compile commands puts them in RUN_RUNTIME_DIR, and the other
# models copy them from there. The copies are newer than Vtop.mk, so make
# keeps them.
share_runtime() {
  local model_dir=$1
  shift
  local build=("$@") objects key store lock
  objects=$("${build[@]}" --eval 'runtime-objects: ; @echo $(VK_GLOBAL_OBJS)' runtime-objects)
  [ -n "$objects" ] || return 0
  key=$("${build[@]}" -j 1 -B -n $objects | sort | sha1sum | cut -c1-16)
  store=$RUN_RUNTIME_DIR/$key
  mkdir -p "$RUN_RUNTIME_DIR"
  exec {lock}>"$store.lock"
  flock "$lock"
  if [ ! -f "$store/complete" ]; then
    "${build[@]}" $objects
    rm -rf "$store"
    mkdir -p "$store"
    (cd "$model_dir" && cp $objects "$store/")
    touch "$store/complete"
  else
    (cd "$store" && cp $objects "$model_dir/")
  fi
  flock -u "$lock"
  exec {lock}>&-
}

# Run
# Registers start from random values because this model has no x. The model
# writes coverage.dat into the run folder.
run_model() {
  local model_dir=$1
  : "${RUN_DIR:?}" "${RUN_TOPLEVEL:?}" "${RUN_TEST_MODULES:?}" "${RUN_SEED:?}"
  cd "$RUN_DIR"
  export COCOTB_TEST_MODULES=$RUN_TEST_MODULES
  export COCOTB_TOPLEVEL=$RUN_TOPLEVEL
  export COCOTB_RANDOM_SEED=$RUN_SEED
  export COCOTB_RESULTS_FILE=$RUN_DIR/results.xml
  PYGPI_PYTHON_BIN=$(cocotb_config --python-bin)
  GPI_USERS="$(cocotb_config --libpython);$(cocotb_config --pygpi-entry-point)"
  export PYGPI_PYTHON_BIN GPI_USERS
  local plusargs=("+verilator+seed+$RUN_SEED" +verilator+rand+reset+2)
  while IFS= read -r plusarg; do
    [ -n "$plusarg" ] && plusargs+=("$plusarg")
  done <<<"${RUN_PLUSARGS:-}"
  exec "$model_dir/Vtop" "${plusargs[@]}"
}

# Steps
# The runner builds a model once with "build" in RUN_MODEL_DIR and starts
# each run on it with "run". Without a step the hook builds into the run
# folder and runs there.
case "$mode" in
  build)
    build_model "${RUN_MODEL_DIR:?}"
    ;;
  run)
    [ -x "${RUN_MODEL_DIR:?}/Vtop" ] || { echo "cov_run.sh: no model in $RUN_MODEL_DIR" >&2; exit 2; }
    run_model "$RUN_MODEL_DIR"
    ;;
  all)
    : "${RUN_DIR:?}"
    build_model "$RUN_DIR/model"
    run_model "$RUN_DIR/model"
    ;;
esac
