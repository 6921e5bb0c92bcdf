# ---------------------------------------------------------------------------
# tools.mk : tool commands and options of the flow
# ---------------------------------------------------------------------------

TOOLS_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))

# ---------------------------------------------------------------------------
# Simulation
# ---------------------------------------------------------------------------
# The test runner starts one of these hooks for each test run. SIM_RUN is the
# regression simulator and COV_RUN builds the same run with line and branch
# coverage.
SIM_RUN := $(TOOLS_DIR)/sim_run.sh
COV_RUN := $(TOOLS_DIR)/cov_run.sh
export SIM_RUN COV_RUN

# The netlist hook runs a synthesized or routed netlist with the kit's cell
# models.
GATE_RUN := $(TOOLS_DIR)/gate_run.sh
export GATE_RUN

# ---------------------------------------------------------------------------
# Elaboration check
# ---------------------------------------------------------------------------
# $(call ELAB_CMD,TOP,FILELIST,MACRO_MODELS)
# Without --rules and --no-latches the check passes latches, loops and
# undriven or multiply driven nets, so both must stay.
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches \
           $(foreach model,$(3),--ours $(model)) -f $(2)

# ---------------------------------------------------------------------------
# Synthesis
# ---------------------------------------------------------------------------
# $(call SYNTH_CMD,TOP,FILELIST,LIBERTY_FILES,SDC,OUT_DIR)
# Writes OUT_DIR/TOP.v with its area, timing and estimate reports and a
# summary, and fails on negative setup slack or a missing report section.
# The first Liberty file sets the time unit, so macro libraries go last.
# The script keeps every register in its written sense for equivalence.
SYNTH_THREADS  ?= $(shell nproc)
# Builds are made 10 % long: at 5 % the slack between registers of the top ended
# within a few ps of zero, on either side, from one build to the next.
SYNTH_LATE_DERATE ?= 1.10
export SYNTH_LATE_DERATE
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_CMD = gatesyn $(TOOLS_DIR)/synth.tcl $(1) $(2) $(4) $(5) $(SYNTH_THREADS) \
            '$(SYNTH_DONT_USE)' $(3)

# ---------------------------------------------------------------------------
# Layout and equivalence
# ---------------------------------------------------------------------------
# The router takes the flow's OpenROAD scripts as they are.
LAYOUT_EXE := $(shell command -v laypnr)

# $(call TIMING_CMD,SCRIPT) runs an OpenROAD timing script on the router's
# timer and exits with it.
TIMING_CMD = $(LAYOUT_EXE) -exit $(1)

# $(call EQUIV_CMD,TOP,FILELIST,NETLIST,STAGES,WORK_DIR,LIBERTY_FILES)
# Proves NETLIST equal to the RTL of FILELIST (defines included), guided by
# the synthesis stages, and writes WORK_DIR/result.txt. EQUIV_PARAMETERS
# holds NAME=VALUE overrides of the top. Only exit 0 is a proof; 2 is no
# answer within EQUIV_BUDGET_S seconds.
EQUIV_BUDGET_S ?= 1800
export EQUIV_BUDGET_S
EQUIV_CMD = $(TOOLS_DIR)/equiv.sh $(1) $(2) $(3) $(4) $(5) $(6)
