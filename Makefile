# ---------------------------------------------------------------------------
# Makefile : lint, test, elaboration and mutant targets
# ---------------------------------------------------------------------------

include tools/tools.mk
include dv/verif.mk

PYTHON ?= python3
JOBS   ?= $(shell nproc)
SELECT ?=
LINT   := build/lint

# ---------------------------------------------------------------------------
# Shipped builds
# ---------------------------------------------------------------------------
# Each build is TOP:FILELIST. Until the top file list exists, every unit list
# rtl/<unit>/<unit>.f is a build of its own, with tmg_<unit> as top, or every
# module of the list where the unit has no module of that name. Slang also
# reads the bound checkers, from rtl/tmg_chk.f or the units' _chk.f lists.
INCDIRS      := rtl/include
TOP_BUILD    := tmg_top:rtl/tmg.f
COMMON_LIST  := $(wildcard rtl/common/common.f)
MACRO_MODELS := $(wildcard dv/macros/*.v)

unit_of    = $(notdir $(patsubst %/,%,$(dir $(1))))
unit_tops  = $(if $(wildcard $(dir $(1))tmg_$(call unit_of,$(1)).v),tmg_$(call unit_of,$(1)),\
             $(basename $(notdir $(filter %.v,$(shell cat $(1))))))
UNIT_LISTS := $(foreach dir,$(wildcard rtl/*/),$(wildcard $(dir)$(notdir $(dir:/=)).f))

ifneq ($(wildcard $(lastword $(subst :, ,$(TOP_BUILD)))),)
BUILDS := $(TOP_BUILD)
else
BUILDS := $(foreach list,$(UNIT_LISTS),$(foreach top,$(call unit_tops,$(list)),$(top):$(list)))
endif

TOPS      := $(foreach build,$(BUILDS),$(firstword $(subst :, ,$(build))))
list_of    = $(lastword $(subst :, ,$(filter $(1):%,$(BUILDS))))
checks_of  = $(if $(filter $(TOP_BUILD),$(BUILDS)),$(or $(wildcard rtl/tmg_chk.f),$(wildcard rtl/*/*_chk.f)),\
             $(wildcard $(patsubst %.f,%_chk.f,$(call list_of,$(1)) $(COMMON_LIST))))

# ---------------------------------------------------------------------------
# Targets
# ---------------------------------------------------------------------------
.PHONY: help lint test model-test scl-latency occasion bp-target bp-target-short bler bler-short elab mutants mutants-ci gate ci no-builds FORCE
.SECONDARY:

help:
	@echo "lint        Verilator and slang on each shipped build"
	@echo "model-test  self-checks of the Python model"
	@echo "test        model-test, then every test run but those tagged long (SELECT=\"...\" narrows it)"
	@echo "scl-latency SCL cycles for N = 512, K = 164, L = 8 (target 1,200), unit and top level"
	@echo "occasion    48-candidate occasion cycles at the top level (target 61,440)"
	@echo "bp-target   BP resolution share and iterations at the SCL BLER 1e-3 point"
	@echo "bp-target-short  the same with fewer codewords (run by ci)"
	@echo "bler        DCI BLER of the bit-exact list-8 decoder against the float one"
	@echo "bler-short  the same with fewer codewords (run by ci)"
	@echo "elab        synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "mutants     every mutant of dv/mutants/table.csv, status written back"
	@echo "mutants-ci  the mutants of the units in dv/mutants/ci_units.txt"
	@echo "formal      SymbiYosys proofs of dv/formal"
	@echo "coverage    line and branch coverage of the unit runs, fails below 90 %"
	@echo "synth       synthesis of tmg_top at the ASAP7 slow corner (synth-units: each unit)"
	@echo "pnr         layout of one top (PNR_TOP=...) from one configuration"
	@echo "gate        the synthesized tmg_top from x: known outputs after reset, a short decode"
	@echo "ci          lint test elab mutants-ci bler-short bp-target-short formal coverage"
	@echo "Shipped builds: $(or $(BUILDS),none)"

no-builds:
	@echo "error: no RTL file list, neither rtl/tmg.f nor rtl/<unit>/<unit>.f" >&2
	@false

# Flattened lists: TOP.f for synthesis lint, TOP_lint.f adds the macro models
# and TOP_chk.f the bound checkers.
flatten = $(PYTHON) dv/run_tests.py --filelist $(1) $(addprefix --incdir ,$(INCDIRS)) $(2)

$(LINT)/%.f: FORCE
	@$(call flatten,$@,$(call list_of,$*) $(COMMON_LIST))
	@$(call flatten,$(LINT)/$*_lint.f,$(call list_of,$*) $(COMMON_LIST) $(MACRO_MODELS))
	@$(call flatten,$(LINT)/$*_chk.f,$(call list_of,$*) $(COMMON_LIST) $(MACRO_MODELS) $(call checks_of,$*))

lint: $(if $(TOPS),$(addprefix lint-,$(TOPS)),no-builds)

lint-%: $(LINT)/%.f
	verilator --lint-only --quiet -Wall +1364-2005ext+v --top-module $* -f $(LINT)/$*_lint.f dv/lint/waivers.vlt
	slang --top $* --map-keyword-version '1364-2005+.../*.v,.../*.vh' -Wextra -Werror -q -f dv/lint/slang.f -f $(LINT)/$*_chk.f

elab: $(if $(TOPS),$(addprefix elab-,$(TOPS)),no-builds)

elab-%: $(LINT)/%.f
	$(call ELAB_CMD,$*,$<,$(MACRO_MODELS))

model-test:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests

test: model-test
	$(PYTHON) dv/run_tests.py -j $(JOBS) --exclude-tag long --summary build/runs/summary.json $(SELECT)

mutants:
	$(PYTHON) dv/mutants/run.py -j $(JOBS) --record

mutants-ci:
	$(PYTHON) dv/mutants/run.py -j $(JOBS) --units-file dv/mutants/ci_units.txt

# ---------------------------------------------------------------------------
# SCL latency
# ---------------------------------------------------------------------------
# The unit run counts from the job offer, which follows the last LLR stored,
# to the result, and fails above 1,200 cycles. The top-level run counts from
# the last read beat of the job's LLR buffer to the address of its record,
# with BP off and then with BP on.
scl-latency:
	$(PYTHON) dv/run_tests.py scl_latency top_latency
	@grep -h "SCL latency" build/runs/scl_latency/run.log | sed 's/.*SCL latency/SCL latency/'
	@grep -h "SCL latency top" build/runs/top_latency/run.log | sed 's/.*SCL latency top/SCL latency top/'

# ---------------------------------------------------------------------------
# Occasion and BP targets
# ---------------------------------------------------------------------------
# A 48-candidate occasion at the top level, grouped and ungrouped, over three
# seeds (target 61,440 cycles); ci runs the first seed within make test.
occasion:
	$(PYTHON) dv/run_tests.py --tag occasion_target
	@grep -h "occasion cycles" build/runs/top_occasion_target*/run.log | sed 's/.*occasion cycles/occasion cycles/'

# Share of DCIs that BP resolves at the SCL BLER 1e-3 point, on the bit-exact
# model (target 80 % with at most 8 iterations on average).
bp-target:
	cd dv/model && $(PYTHON) -m tmg_model.bp_target

bp-target-short:
	cd dv/model && $(PYTHON) -m tmg_model.bp_target --short

# ---------------------------------------------------------------------------
# BLER of the bit-exact model
# ---------------------------------------------------------------------------
# DCI with K = 64 on QPSK over AWGN at E = 216 and E = 864, list size 8. The
# run fails when the gap to the float decoder at BLER 1e-2 exceeds 0.25 dB.
BLER     := $(PYTHON) -m tmg_model.bler --payload 40 --list 8 --max-gap 0.25
BLER_216 := --e 216 --snr -2 -1.75 -1.5 -1.25 -1 -0.75 -0.5
BLER_864 := --e 864 --snr -8.5 -8.25 -8 -7.75 -7.5 -7.25 -7
BLER_OUT := $(CURDIR)/build/bler

# $(call bler_run,ARGUMENTS,REPORT)
bler_run = cd dv/model && $(BLER) $(1) > $(BLER_OUT)/$(2); status=$$?; \
           cat $(BLER_OUT)/$(2); exit $$status

bler:
	@mkdir -p $(BLER_OUT)
	$(call bler_run,$(BLER_216) --codewords 4000,e216.txt)
	$(call bler_run,$(BLER_864) --codewords 4000,e864.txt)

bler-short:
	@mkdir -p $(BLER_OUT)
	$(call bler_run,$(BLER_216) --codewords 1000,e216_short.txt)
	$(call bler_run,$(BLER_864) --codewords 1000,e864_short.txt)

ci: lint test elab mutants-ci bler-short bp-target-short formal coverage

# ---------------------------------------------------------------------------
# Synthesis and layout
# ---------------------------------------------------------------------------
# Synthesis runs at the ASAP7 slow corner (SS, 0.63 V, 100 C) with the RVT
# cells, and the fakeram libraries give the macros their timing. FLOW_HOME is
# the flow folder of the OpenROAD flow scripts, which holds the platform.
SYN            := build/syn
SYN_SDC        := syn/tmg.sdc
ASAP7_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELL_LIBS   = $(addprefix $(ASAP7_LIB_DIR)/,\
                    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS  = $(addprefix $(ASAP7_LIB_DIR)/,\
                    fakeram_256x128.lib \
                    fakeram7_64x256.lib \
                    fakeregfile_128x64.lib)

# Every unit list is a build of its own, as for lint before the top exists.
SYN_UNIT_BUILDS := $(foreach list,$(UNIT_LISTS),$(foreach top,$(call unit_tops,$(list)),$(top):$(list)))
SYN_UNIT_TOPS   := $(foreach build,$(SYN_UNIT_BUILDS),$(firstword $(subst :, ,$(build))))
SYN_BUILDS      := $(TOP_BUILD) $(SYN_UNIT_BUILDS)
syn_list_of      = $(lastword $(subst :, ,$(filter $(1):%,$(SYN_BUILDS))))

.PHONY: synth synth-units pnr syn-libraries

synth: synth-$(firstword $(subst :, ,$(TOP_BUILD)))

synth-units: $(addprefix synth-,$(SYN_UNIT_TOPS))

syn-libraries:
	@for library in $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS); do \
	  test -f $$library || { echo "error: no Liberty file $$library (FLOW_HOME not set?)" >&2; exit 1; }; \
	done

# Each build writes TOP.v, TOP.area.rpt, TOP.timing.rpt, TOP.estimate.rpt,
# TOP.summary.txt and synth.log into build/syn/TOP/.
synth-%: syn-libraries FORCE
	@test -n "$(call syn_list_of,$*)" -a -f "$(call syn_list_of,$*)" || \
	  { echo "error: no file list for $*" >&2; exit 1; }
	@mkdir -p $(SYN)/$*
	@$(call flatten,$(SYN)/$*/sources.f,$(call syn_list_of,$*) $(COMMON_LIST))
	@echo "synthesis of $* into $(SYN)/$*"
	@$(call SYNTH_CMD,$*,$(SYN)/$*/sources.f,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS),$(SYN_SDC),$(SYN)/$*) \
	  > $(SYN)/$*/synth.log 2>&1 || \
	  { grep -i 'error\|negative\|missing' $(SYN)/$*/synth.log >&2; \
	    cat $(SYN)/$*/$*.summary.txt 2>/dev/null; exit 1; }
	@cat $(SYN)/$*/$*.summary.txt

# ---------------------------------------------------------------------------
# Gate-level run
# ---------------------------------------------------------------------------
# The netlist of make synth runs from x on the netlist hook. It is not rebuilt
# here, because a full synthesis takes about 20 minutes.
GATE_NETLIST := build/syn/tmg_top/tmg_top.v

gate:
	@test -f $(GATE_NETLIST) || { echo "error: no netlist $(GATE_NETLIST), run make synth" >&2; exit 1; }
	SIM_RUN=$(GATE_RUN) $(PYTHON) dv/run_tests.py --summary build/runs/gate.json top_gate

# Layout of one top (PNR_TOP, tmg_top by default) from its synthesized
# netlist, with the flow scripts of FLOW_HOME and the router of tools/.
PNR_TOP     ?= tmg_top
PNR_DIR      = $(SYN)/pnr/$(PNR_TOP)
PNR_CORNERS := WC BC
PNR_SIGNOFF  = $(PNR_DIR)/reports/asap7/$(PNR_TOP)/base/signoff.txt
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(PNR_TOP) \
           NETLIST=$(abspath $(SYN)/$(PNR_TOP)/$(PNR_TOP).v) \
           WORK_HOME=$(abspath $(PNR_DIR)) OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(JOBS)

pnr: synth-$(PNR_TOP)
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	@echo "layout of $(PNR_TOP) into $(PNR_DIR)"
	@$(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 || { tail -n 30 $(PNR_DIR)/flow.log >&2; exit 1; }
	@cat $(PNR_SIGNOFF)
	@awk -v needed="$(foreach corner,$(PNR_CORNERS),setup_slack_$(corner) hold_slack_$(corner)) unrouted_nets router_violations" \
	  'BEGIN { count = split(needed, names, " ") } \
	   { value[$$1] = $$2 } \
	   END { for (item = 1; item <= count; item++) { \
	           name = names[item]; \
	           if (!(name in value)) { print "error: no figure " name > "/dev/stderr"; failed = 1 } \
	           else if (name ~ /slack/ && value[name] < 0) { print "error: " name " is negative" > "/dev/stderr"; failed = 1 } \
	           else if (name !~ /slack/ && value[name] != 0) { print "error: " name " is not zero" > "/dev/stderr"; failed = 1 } } \
	         exit failed }' $(PNR_SIGNOFF)
