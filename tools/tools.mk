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
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_CMD = gatesyn $(TOOLS_DIR)/synth.tcl $(1) $(2) $(4) $(5) $(SYNTH_THREADS) \
            '$(SYNTH_DONT_USE)' $(3)

# ---------------------------------------------------------------------------
# Layout and equivalence
# ---------------------------------------------------------------------------
# The router takes the flow's OpenROAD scripts as they are.
LAYOUT_EXE := $(shell command -v laypnr)

# $(call EQUIV_CMD,JOB_FILE)
EQUIV_CMD = eqcheck --config $(1)
