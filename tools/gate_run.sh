#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# gate_run.sh : one cocotb test run of a netlist on Poppy
# ---------------------------------------------------------------------------
set -euo pipefail

: "${RUN_DIR:?}" "${RUN_FILELIST:?}" "${RUN_TOPLEVEL:?}"
tools_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)

# A netlist run starts every register at x, so a random start state is refused.
if [ "${RUN_RANDOM_INIT:-0}" = 1 ]; then
  echo "gate_run.sh: a netlist run starts from x, random_init is not taken" >&2
  exit 2
fi

# Cell models
# GATE_CELL_MODELS names the kit's Verilog models of the cells in the
# netlist. By default they are the RVT models of the ASAP7 platform.
if [ -n "${GATE_CELL_MODELS:-}" ]; then
  read -r -a cell_models <<<"$GATE_CELL_MODELS"
else
  cell_dir=${FLOW_HOME:?FLOW_HOME or GATE_CELL_MODELS must be set}/platforms/asap7/verilog/stdcell
  cell_models=("$cell_dir"/asap7sc7p5t_*_RVT_*.v "$cell_dir"/empty.v)
fi
for model in "${cell_models[@]}"; do
  if [ ! -f "$model" ]; then
    echo "gate_run.sh: no cell model $model" >&2
    exit 2
  fi
done

# A netlist is built at fixed parameters.
if [ -n "${RUN_PARAMETERS:-}" ]; then
  echo "gate_run.sh: a netlist takes no parameters" >&2
  exit 2
fi

# Port shell
# cocotb's bus classes look up each signal in a sorted list of every child of
# the top, which for a flat netlist holds millions of nets. The top is
# therefore simulated inside a shell that has its ports and nothing else.
netlist_top=$RUN_TOPLEVEL
shell_top=${netlist_top}_gate_shell
"${RUN_PYTHON:-python3}" - "$RUN_FILELIST" "$netlist_top" "$shell_top" \
  >"$RUN_DIR/gate_shell.v" <<'PYTHON'
import re
import sys

file_list, top, shell = sys.argv[1:]
sources = [line.strip() for line in open(file_list)
           if line.strip() and not line.startswith(("+", "-"))]
declarations = []
for source in sources:
    inside = False
    for line in open(source, errors="replace"):
        if not inside:
            inside = re.match(rf"\s*module\s+{re.escape(top)}\b", line) is not None
            continue
        if re.match(r"\s*(input|output|inout)\b", line):
            declarations.append(line.strip())
        elif line.lstrip().startswith("endmodule") or (declarations and line.strip()):
            break
    if declarations:
        break
if not declarations:
    sys.exit(f"gate_run.sh: no port of module {top} in the file list")

ports = []
for declaration in declarations:
    names = re.sub(r"^(input|output|inout)\s*(wire\s*)?(\[[^]]*\])?", "", declaration)
    ports += [name.strip() for name in names.rstrip(";").split(",")]
print(f"module {shell} ({', '.join(ports)});")
for declaration in declarations:
    print(f"  {declaration}")
print(f"  {top} u_netlist (")
print(",\n".join(f"      .{port}({port})" for port in ports))
print("  );")
print("endmodule")
PYTHON

# File list
# The cell models are library files, so only the cells that the netlist
# instantiates are built.
gate_filelist=$RUN_DIR/gate_sources.f
{
  for model in "${cell_models[@]}"; do
    echo "-v $model"
  done
  cat "$RUN_FILELIST"
  echo "$RUN_DIR/gate_shell.v"
} >"$gate_filelist"

# The models' specify blocks hold zero delays and timing checks, and a
# synthesized netlist has ideal clocks, so the cells run in their functional
# mode.
export RUN_FILELIST=$gate_filelist RUN_TOPLEVEL=$shell_top
export SIM_OPTIONS="-nospecify ${SIM_OPTIONS:-}"
exec "$tools_dir/sim_run.sh"
