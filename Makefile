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
.PHONY: help lint test test-runs test-long model-test header-test scl-latency occasion occasion-ca bp-target bp-target-short bp-list bp-list-short bp-list-study bler bler-short quant quant-short elab mutants mutants-ci gate ci no-builds FORCE
.SECONDARY:

help:
	@echo "lint        Verilator and slang on each shipped build"
	@echo "model-test  self-checks of the Python model"
	@echo "header-test the register header against the specification and shared definitions"
	@echo "test        model-test, header-test, then every test run but those tagged long (SELECT=\"...\" narrows it)"
	@echo "test-long   the runs tagged long (dv/runs/README.rst), without the gate-level run"
	@echo "scl-latency SCL cycles for N = 512, K = 164, L = 8 (target 1,200), unit and top level,"
	@echo "            alone and on each engine under contention"
	@echo "occasion    48-candidate occasion cycles at the top level (target 61,440)"
	@echo "occasion-ca two 48-candidate occasions of two cells on both SCL engines (target 61,440)"
	@echo "bp-target   BP resolution share and iterations at the SCL BLER 1e-3 point"
	@echo "bp-target-short  the same with fewer codewords (run by ci)"
	@echo "bp-list     BP list mode at the SCL BLER 1e-2 point: DCIs handed to SCL, iterations,"
	@echo "            extra attempts of noise candidates, PBCH beside them"
	@echo "bp-list-short  the same with fewer codewords and stated slack (run by ci)"
	@echo "bp-list-study  ending statistics and every gate setting, each attempt run ungated"
	@echo "far         false reports of DCI candidates of noise alone, CRC tests per candidate"
	@echo "far-short   the same with fewer candidates (run by ci)"
	@echo "far-weak    false reports of weak PBCH and DCI slots without a codeword"
	@echo "bler        DCI BLER of the bit-exact list-8 decoder against the float one"
	@echo "bler-short  the same with fewer codewords (run by ci)"
	@echo "quant       adaptive LLR quantization: BLER gaps at demapper scales 2 to 16, BP target"
	@echo "quant-short the same with fewer codewords and stated slack"
	@echo "elab        synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "mutants     every mutant of dv/mutants/table.csv, status written back"
	@echo "mutants-ci  the mutants of the units in dv/mutants/ci_units.txt"
	@echo "formal      SymbiYosys proofs of dv/formal"
	@echo "coverage    line and branch coverage, fails below 90 %, and the cover points of make test"
	@echo "cover-points  the cover points of the last make test alone"
	@echo "synth       synthesis of tmg_top at the ASAP7 slow corner (synth-units: each unit)"
	@echo "pnr         layout and proof of every unit (PNR_TOP=... for one), from one configuration"
	@echo "pnr-top-check  paths between the routed units on their timing models, WC and BC"
	@echo "gate        the synthesized tmg_top from x: known outputs after reset, a short decode"
	@echo "ci          $(CI_STEPS), logs and times in $(CI_OUT)"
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

# The register header against the specification and the shared definitions
header-test:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/header

# The model's self-checks take one core for several minutes, so they run
# beside the simulations instead of ahead of them.
test:
	@$(MAKE) --no-print-directory -j 3 model-test header-test test-runs

test-runs:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --exclude-tag long --summary build/runs/summary.json $(SELECT)

test-long:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --tag long --exclude-tag gate --summary build/runs/long.json $(SELECT)

mutants:
	$(PYTHON) dv/mutants/run.py -j $(JOBS) --record

mutants-ci:
	$(PYTHON) dv/mutants/run.py -j $(JOBS) --units-file dv/mutants/ci_units.txt $(MUTANT_OPTIONS)

# ---------------------------------------------------------------------------
# SCL latency
# ---------------------------------------------------------------------------
# The unit run counts from the job offer, which follows the last LLR stored,
# to the result, and fails above 1,200 cycles. The top-level run counts from
# the job's last row written to the channel store to the SCL engine's result,
# seen on probes inside the top. Three frames with BP off are held to the
# 1,200 cycles, and one frame run again with BP on is only reported. The
# contended run measures each SCL engine while the other one loads and BP and
# UCI table builds are requested.
scl-latency:
	$(PYTHON) dv/run_tests.py scl_latency top_latency top_latency_ca
	@grep -h "SCL latency" build/runs/scl_latency/run.log | sed 's/.*SCL latency/SCL latency/'
	@grep -h "SCL latency top" build/runs/top_latency/run.log | sed 's/.*SCL latency top/SCL latency top/'
	@grep -h "SCL latency contended" build/runs/top_latency_ca/run.log | sed 's/.*SCL latency contended/SCL latency contended/'

# ---------------------------------------------------------------------------
# Occasion and BP targets
# ---------------------------------------------------------------------------
# A 48-candidate occasion at the top level, grouped and ungrouped, over three
# seeds (target 61,440 cycles), with BP_LIST 0, with BP_LIST 3 on every BP
# candidate and with QUANT 1 on every candidate; ci runs the first seed of each
# within make test.
occasion:
	$(PYTHON) dv/run_tests.py --tag occasion_target
	@grep -h "occasion cycles" build/runs/top_occasion_target*/run.log | sed 's/.*occasion cycles/occasion cycles/'

# Two 48-candidate occasions of two cells back to back, BP on for the first
# and off for the second, on both SCL engines, over three seeds (target
# 61,440 cycles), with BP_LIST 0, with BP_LIST 3 on the first cell and with
# QUANT 1 on every candidate, and the same load with SCL1 disabled and with BP
# on for both cells without a target; ci runs the first seed of each target
# within make test.
occasion-ca:
	$(PYTHON) dv/run_tests.py --tag occasion_ca
	@grep -h "CA occasion cycles" build/runs/top_occasion_ca*/run.log | sed 's/.*CA occasion cycles/CA occasion cycles/'

# Share of DCIs that BP resolves at the SCL BLER 1e-3 point, on the bit-exact
# model (target 80 % with at most 8 iterations on average). The long run also
# measures the qualifying rules of the CRC test that the block does not use.
bp-target:
	cd dv/model && $(PYTHON) -m tmg_model.bp_target --compare --jobs $(JOBS)

bp-target-short:
	cd dv/model && $(PYTHON) -m tmg_model.bp_target --short --jobs $(JOBS)

# The BP list mode (BP_LIST = 3, list-mode registers at reset) at the SCL
# BLER 1e-2 point, on the bit-exact model: at least 30 % fewer DCIs handed to
# SCL than the single pass at E = 216 and 864, at most 8 BP iterations a
# resolved DCI counting every attempt, and at most 0.25 extra attempts a
# noise candidate at E = 108, 216 and 864. PBCH is reported without a target.
# The study runs every attempt ungated for several BP_AMP values and gives
# each gate setting's figures on the same candidates.
bp-list:
	cd dv/model && $(PYTHON) -m tmg_model.bp_list --jobs $(JOBS)

bp-list-short:
	cd dv/model && $(PYTHON) -m tmg_model.bp_list --short --jobs 2

bp-list-study:
	cd dv/model && $(PYTHON) -m tmg_model.bp_list --study --jobs $(JOBS)

# DCI candidates of noise alone through BP and list-8 SCL with four RNTIs on
# the bit-exact model at E = 108, 216 and 864: reports seen and the upper
# estimate of each engine. The same candidates go through the BP list mode
# (BP_LIST = 3) and SCL with L = 4 and 8. The run fails when the reports of an
# engine and mode exceed the 99 % Poisson bound of the count that its
# allowance gives for the run's candidates, and on an estimate above its
# target (L R 2^-24 for SCL, 2^-22 for BP, L R 2^-27 for BP in the list mode).
# The second run is the adaptive mode (QUANT 1) on bytes at 16 a nat.
FAR_OUT := $(CURDIR)/build/far

# $(call far_run,ARGUMENTS,REPORT)
far_run = cd dv/model && $(PYTHON) -m tmg_model.far $(1) > $(FAR_OUT)/$(2); status=$$?; \
          cat $(FAR_OUT)/$(2); exit $$status

.PHONY: far far-short

far:
	@mkdir -p $(FAR_OUT)
	@failed=0; \
	( $(call far_run,--jobs $(JOBS),far.txt) ) || failed=1; \
	( $(call far_run,--quant --scale 16 --jobs $(JOBS),far_quant.txt) ) || failed=1; \
	exit $$failed

far-short:
	@mkdir -p $(FAR_OUT)
	@failed=0; \
	( $(call far_run,--short --jobs 2,far_short.txt) ) || failed=1; \
	( $(call far_run,--short --quant --scale 16 --jobs 2,far_quant_short.txt) ) || failed=1; \
	exit $$failed

# PBCH and single-RNTI DCI slots that carry no codeword, weak (K or more small
# nonzero LLRs) or of AWGN far below the operating point, through BP with and
# without the list mode and through SCL with L = 4 and 8, over BP_SHIFT, seeds,
# amplitudes and gates, in mode 0 and in the adaptive mode at 16 a nat. The
# run fails on any report.
far_weak_run = cd dv/model && $(PYTHON) -m tmg_model.far_weak --short --jobs 2 $(1) \
               > $(FAR_OUT)/$(2); status=$$?; tail -30 $(FAR_OUT)/$(2); exit $$status

.PHONY: far-weak
far-weak:
	@mkdir -p $(FAR_OUT)
	@failed=0; \
	( $(call far_weak_run,,far_weak.txt) ) || failed=1; \
	( $(call far_weak_run,--quant --scale 16,far_weak_quant.txt) ) || failed=1; \
	exit $$failed

# ---------------------------------------------------------------------------
# BLER of the bit-exact model
# ---------------------------------------------------------------------------
# DCI with K = 64 on QPSK over AWGN at E = 216 and E = 864, list size 8. The
# run fails when the gap to the float decoder at BLER 1e-2 exceeds 0.25 dB.
BLER     := $(PYTHON) -m tmg_model.bler --payload 40 --list 8 --max-gap 0.25
BLER_216 := --e 216 --snr -2 -1.75 -1.5 -1.25 -1 -0.75 -0.5
BLER_864 := --e 864 --snr -8.5 -8.25 -8 -7.75 -7.5 -7.25 -7 -6.75 -6.5
BLER_OUT := $(CURDIR)/build/bler

# $(call bler_run,ARGUMENTS,REPORT)
bler_run = cd dv/model && $(BLER) $(1) > $(BLER_OUT)/$(2); status=$$?; \
           cat $(BLER_OUT)/$(2); exit $$status

# Both points run even when the first misses, and the target fails after them.
bler:
	@mkdir -p $(BLER_OUT)
	@failed=0; \
	( $(call bler_run,$(BLER_216) --codewords 4000,e216.txt) ) || failed=1; \
	( $(call bler_run,$(BLER_864) --codewords 4000,e864.txt) ) || failed=1; \
	exit $$failed

bler-short:
	@mkdir -p $(BLER_OUT)
	@failed=0; \
	( $(call bler_run,$(BLER_216) --codewords 1000,e216_short.txt) ) || failed=1; \
	( $(call bler_run,$(BLER_864) --codewords 1000,e864_short.txt) ) || failed=1; \
	exit $$failed

# ---------------------------------------------------------------------------
# Adaptive LLR quantization
# ---------------------------------------------------------------------------
# DCI with K = 64, four RNTIs, L = 8, demapper scales 2, 4, 8 and 16, rate
# recovery in mode 0 and in the adaptive mode at the reset QUANT_M, E = 108,
# 216, 864 and linked pairs at 864. The run fails when an adaptive gap at
# c = 4, 8 or 16 and E = 216 or 864 exceeds 0.25 dB, or when the BP target
# misses at c = 16. The short run has E = 216 and 864 only, 2,000 codewords a
# point, and slack of 0.15 dB, 5 % and half an iteration.
QUANT_OUT := $(CURDIR)/build/quant

.PHONY: quant quant-short
quant:
	@mkdir -p $(QUANT_OUT)
	cd dv/model && $(PYTHON) -m tmg_model.quant --jobs $(JOBS) > $(QUANT_OUT)/quant.txt; \
	  status=$$?; cat $(QUANT_OUT)/quant.txt; exit $$status

quant-short:
	@mkdir -p $(QUANT_OUT)
	cd dv/model && $(PYTHON) -m tmg_model.quant --short --jobs 2 > $(QUANT_OUT)/quant_short.txt; \
	  status=$$?; cat $(QUANT_OUT)/quant_short.txt; exit $$status

# ---------------------------------------------------------------------------
# CI
# ---------------------------------------------------------------------------
# Each step is a make call of its own, logged to build/ci/STEP.log and printed
# when it ends. Every step starts at once but elab, which follows lint. A
# kill and a cover point count only for runs that passed on the unmodified
# tree, so each mutant waits for its own run to pass in make test, and the
# cover points of make coverage wait for the end of make test. The line and
# branch runs of make coverage need no test result and start at once. The
# table at the end gives the result and wall time of every step, and ci fails
# if any step failed.
# A step of CI_KNOWN runs and prints its figures like the others. When it
# fails only by the miss that README.md lists as a known issue (its log holds
# CI_KNOWN_MISS and no error), it is reported as known instead of failing ci.
CI_OUT        := build/ci
CI_STEPS      := test coverage mutants-ci formal lint elab bler-short bp-target-short bp-list-short \
                 far-short quant-short
CI_KNOWN      := bp-list-short
CI_KNOWN_MISS := target missed: only the SCL share or the iterations

# Simulation jobs of each step, so that the steps that run together share the
# cores in about the ratio of their work, which is about 9 to 6 to 2 for
# make test, coverage and the mutants. Formal runs FORMAL_JOBS tasks, and the
# model steps one or two processes each.
CI_JOBS_test            ?= $(shell echo $$(( (3 * $(JOBS) + 3) / 4 )))
CI_JOBS_coverage        ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
CI_JOBS_mutants-ci      ?= $(shell echo $$(( ($(JOBS) + 3) / 4 )))
CI_JOBS_bp-target-short ?= 2

# Further make arguments of a step
CI_ARGS_mutants-ci := MUTANT_OPTIONS="--test-runs $(TEST_OUT) --test-end $(CI_OUT)/test.status --since $(CI_OUT)/begin"
CI_ARGS_coverage   := COV_POINTS_AFTER=$(CI_OUT)/test.status

ci:
	@rm -rf $(CI_OUT)
	@mkdir -p $(CI_OUT)
	@touch $(CI_OUT)/begin
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory -j $(words $(CI_STEPS)) $(addprefix ci-step-,$(CI_STEPS)); \
	total=$$(( $$(date +%s) - begin )); \
	failed=0; \
	{ printf '%-16s %-6s %8s\n' Step Result Seconds; \
	  for step in $(CI_STEPS); do \
	    code=missing; seconds=-; \
	    [ -f $(CI_OUT)/$$step.status ] && read code seconds < $(CI_OUT)/$$step.status; \
	    if [ "$$code" = 0 ]; then result=pass; \
	    elif echo " $(CI_KNOWN) " | grep -q " $$step " && [ "$$code" != missing ] && \
	      grep -q "$(CI_KNOWN_MISS)" $(CI_OUT)/$$step.log && \
	      ! grep -q "Traceback\|not measured" $(CI_OUT)/$$step.log; then result=known; \
	    else result=FAIL; failed=1; fi; \
	    printf '%-16s %-6s %8s\n' $$step $$result $$seconds; \
	  done; \
	  printf '%-16s %-6s %8s\n' "make ci" $$([ $$failed -eq 0 ] && echo pass || echo FAIL) $$total; \
	} > $(CI_OUT)/times.txt; \
	cat $(CI_OUT)/times.txt; \
	[ $$failed -eq 0 ] || { echo "ci: at least one step failed (logs in $(CI_OUT))" >&2; exit 1; }

# Lint and elaboration write the same flattened lists, so they run in turn.
ci-step-elab: ci-step-lint

# The step's own status is kept in its status file, so that a failed step
# never stops the others.
ci-step-%:
	@echo "ci: $* started at $$(date +%T)"
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory $* $(if $(CI_JOBS_$*),JOBS=$(CI_JOBS_$*)) $(CI_ARGS_$*) > $(CI_OUT)/$*.log 2>&1; \
	code=$$?; \
	echo "$$code $$(( $$(date +%s) - begin ))" > $(CI_OUT)/$*.status; \
	flock $(CI_OUT)/print.lock sh -c 'echo "==== $* ($$1, $$2 s) ===="; cat $(CI_OUT)/$*.log' sh \
	  $$([ $$code -eq 0 ] && echo passed || echo FAILED) $$(( $$(date +%s) - begin ))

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

# Unit builds of the layout configuration: defines and parameters of the
# reduced builds, extra source lists and the layout order. A unit is
# synthesized with its defines wherever it is built alone.
include syn/units.mk
syn_defines     = $(addprefix +define+,$(UNIT_DEFINES_$(1)))
syn_parameters  = $(UNIT_PARAMETERS_$(1))

# The inner stages of synthesis guide the equivalence proof of a unit. The
# whole top is proved unit by unit, so its build writes none.
syn_stages      = $(if $(filter $(firstword $(subst :, ,$(TOP_BUILD))),$(1)),,$(abspath $(SYN)/$(1)/stages))

.PHONY: synth synth-units pnr pnr-units syn-libraries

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
	@$(call flatten,$(SYN)/$*/sources.f,$(call syn_list_of,$*) $(UNIT_LISTS_$*) $(COMMON_LIST))
	@for define in $(call syn_defines,$*); do echo $$define >> $(SYN)/$*/sources.f; done
	@echo "synthesis of $* into $(SYN)/$* $(if $(UNIT_DEFINES_$*),($(UNIT_DEFINES_$*)))"
	@SYNTH_STAGES=$(call syn_stages,$*) SYNTH_PARAMETERS="$(call syn_parameters,$*)" \
	  $(call SYNTH_CMD,$*,$(SYN)/$*/sources.f,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS),$(SYN_SDC),$(SYN)/$*) \
	  > $(SYN)/$*/synth.log 2>&1 || \
	  { grep -i 'error\|negative\|missing' $(SYN)/$*/synth.log >&2; \
	    cat $(SYN)/$*/$*.summary.txt 2>/dev/null; exit 1; }
	@cat $(SYN)/$*/$*.summary.txt

# ---------------------------------------------------------------------------
# Layout and equivalence
# ---------------------------------------------------------------------------
# make pnr lays out every unit of syn/units.mk in turn and then checks the
# paths between them (make pnr-units), or lays out the one top named by
# PNR_TOP. Each layout runs the flow scripts of FLOW_HOME with
# the router of tools/, checks the figures of syn/signoff.tcl at both
# corners, and proves the routed netlist equal to the RTL of the same build.
# A unit whose synthesis misses its estimate is still laid out, because the
# routed timing decides. Every figure goes into summary.txt of the layout
# folder, and make pnr-units collects them in build/syn/pnr/summary.rst.
PNR_TOP     ?=
PNR_ROOT    := $(SYN)/pnr
PNR_CORNERS := WC BC
PNR_CHECKED := $(foreach corner,$(PNR_CORNERS),setup_slack_$(corner) hold_slack_$(corner)) \
               unrouted_nets router_violations
pnr_signoff  = $(PNR_ROOT)/$(1)/reports/asap7/$(1)/base/signoff.txt
pnr_routed   = $(PNR_ROOT)/$(1)/results/asap7/$(1)/base/6_final.v
pnr_build    = $(if $(UNIT_DEFINES_$(1))$(UNIT_PARAMETERS_$(1)),reduced ($(strip $(UNIT_DEFINES_$(1)) $(UNIT_PARAMETERS_$(1)))),whole)
pnr_proof    = EQUIV_PARAMETERS="$(call syn_parameters,$(1))" \
               $(call EQUIV_CMD,$(1),$(SYN)/$(1)/sources.f,$(call pnr_routed,$(1)),$(SYN)/$(1)/stages,\
                 $(PNR_ROOT)/$(1)/equiv,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)) > $(PNR_ROOT)/$(1)/equiv.out 2>&1
pnr_flow     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(1) \
               NETLIST=$(abspath $(SYN)/$(1)/$(1).v) \
               WORK_HOME=$(abspath $(PNR_ROOT)/$(1)) OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(JOBS)

pnr: $(if $(PNR_TOP),pnr-$(PNR_TOP),pnr-units)

pnr-units:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory pnr-top-check || failed="$$failed pnr-top-check"; \
	$(PYTHON) syn/pnr_summary.py $(PNR_ROOT) $(PNR_UNITS) > $(PNR_ROOT)/summary.rst; \
	cat $(PNR_ROOT)/summary.rst; \
	if [ -n "$$failed" ]; then echo "error: layout or proof failed for$$failed" >&2; exit 1; fi

# Synthesis, layout, figures and proof run in that order, and every step is
# recorded before a failure ends the target.
pnr-%: syn-libraries FORCE
	@rm -rf $(PNR_ROOT)/$*
	@mkdir -p $(PNR_ROOT)/$*
	@date +%s > $(PNR_ROOT)/$*/start.txt
	@$(MAKE) --no-print-directory synth-$* > $(PNR_ROOT)/$*/synth.out 2>&1; \
	  echo "synthesis_exit $$?" > $(PNR_ROOT)/$*/summary.txt
	@grep -q "^missing *$$" $(SYN)/$*/$*.summary.txt 2>/dev/null || \
	  { cat $(PNR_ROOT)/$*/synth.out >&2; echo "error: no netlist of $*" >&2; exit 1; }
	@echo "layout of $* into $(PNR_ROOT)/$*"
	@$(call pnr_flow,$*) finish > $(PNR_ROOT)/$*/flow.log 2>&1; \
	  echo "flow_exit $$?" >> $(PNR_ROOT)/$*/summary.txt
	@cat $(call pnr_signoff,$*) >> $(PNR_ROOT)/$*/summary.txt 2>/dev/null || true
	@echo "proof of $* against its RTL"
	@test -f $(call pnr_routed,$*) || { echo "error: no routed netlist of $*" >&2; false; } && \
	  $(call pnr_proof,$*); \
	  echo "equivalence_exit $$?" >> $(PNR_ROOT)/$*/summary.txt
	@echo "wall_s $$(( $$(date +%s) - $$(cat $(PNR_ROOT)/$*/start.txt) ))" >> $(PNR_ROOT)/$*/summary.txt
	@echo "build $(call pnr_build,$*)" >> $(PNR_ROOT)/$*/summary.txt
	@cat $(PNR_ROOT)/$*/summary.txt
	@awk -v needed="flow_exit $(PNR_CHECKED) equivalence_exit" \
	  'BEGIN { count = split(needed, names, " ") } \
	   { value[$$1] = $$2 } \
	   END { for (item = 1; item <= count; item++) { \
	           name = names[item]; \
	           if (!(name in value)) { print "error: no figure " name > "/dev/stderr"; failed = 1 } \
	           else if (name ~ /slack/ && value[name] < 0) { print "error: " name " is negative" > "/dev/stderr"; failed = 1 } \
	           else if (name !~ /slack/ && value[name] != 0) { print "error: " name " is not zero" > "/dev/stderr"; failed = 1 } } \
	         exit failed }' $(PNR_ROOT)/$*/summary.txt

# The proof alone of a finished layout, which replaces its figure in
# summary.txt and leaves the layout as it is.
equiv-%: syn-libraries FORCE
	@test -f $(call pnr_routed,$*) -a -f $(PNR_ROOT)/$*/summary.txt || \
	  { echo "error: no finished layout of $*, run make pnr PNR_TOP=$*" >&2; exit 1; }
	@echo "proof of $* against its RTL"
	@$(call pnr_proof,$*); \
	  code=$$?; \
	  sed -i '/^equivalence_exit /d' $(PNR_ROOT)/$*/summary.txt; \
	  echo "equivalence_exit $$code" >> $(PNR_ROOT)/$*/summary.txt; \
	  cat $(PNR_ROOT)/$*/equiv/result.txt; \
	  exit $$code

# ---------------------------------------------------------------------------
# Paths between units
# ---------------------------------------------------------------------------
# The top is not laid out, so make pnr-top-check times the logic of tmg_top
# between the routed units, each unit as the timing model that its layout
# wrote at WC and at BC. The top is built with every define of the reduced
# layouts at once, which gives the unit ports of the laid-out builds, and
# the units are empty boxes in its netlist. The check fails on a missing
# layout or model, an untimed endpoint, or negative setup or hold slack at
# either corner. Its figures and worst paths go into build/syn/pnr/top_check.
PNR_CHECK_DIR      := $(PNR_ROOT)/top_check
PNR_CHECK_TOP      := $(firstword $(subst :, ,$(TOP_BUILD)))
PNR_CHECK_DEFINES  := $(sort $(foreach unit,$(PNR_UNITS),$(UNIT_DEFINES_$(unit))))
PNR_CHECK_MODULES  := $(sort $(foreach pair,$(PNR_INSTANCES),$(lastword $(subst :, ,$(pair)))))
PNR_CHECK_BC_LIBS   = $(subst _SS_,_FF_,$(SYN_CELL_LIBS))
pnr_model           = $(PNR_ROOT)/$(1)/results/asap7/$(1)/base/$(1)_$(2).lib
PNR_CHECK_NEEDED   := $(foreach corner,$(PNR_CORNERS),setup_slack_$(corner) hold_slack_$(corner)) \
                      untimed_endpoints

.PHONY: pnr-top-check

pnr-top-check: syn-libraries
	@for unit in $(PNR_CHECK_MODULES); do \
	  for corner in $(PNR_CORNERS); do \
	    model=$(PNR_ROOT)/$$unit/results/asap7/$$unit/base/$${unit}_$$corner.lib; \
	    test -f $$model || { echo "error: no timing model $$model, run make pnr PNR_TOP=$$unit" >&2; exit 1; }; \
	  done; \
	done
	@rm -rf $(PNR_CHECK_DIR)
	@mkdir -p $(PNR_CHECK_DIR)/glue
	@$(call flatten,$(PNR_CHECK_DIR)/sources.f,$(call syn_list_of,$(PNR_CHECK_TOP)) $(COMMON_LIST))
	@for define in $(PNR_CHECK_DEFINES); do echo +define+$$define >> $(PNR_CHECK_DIR)/sources.f; done
	@echo "logic of $(PNR_CHECK_TOP) between the units ($(PNR_CHECK_DEFINES))"
	@SYNTH_BLACKBOXES="$(PNR_CHECK_MODULES)" \
	  $(call SYNTH_CMD,$(PNR_CHECK_TOP),$(PNR_CHECK_DIR)/sources.f,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS),$(SYN_SDC),$(PNR_CHECK_DIR)/glue) \
	  > $(PNR_CHECK_DIR)/glue/synth.log 2>&1 || \
	  { grep -i 'error\|negative\|missing' $(PNR_CHECK_DIR)/glue/synth.log >&2; exit 1; }
	@echo "timing of the paths between units at $(PNR_CORNERS)"
	@CHECK_NETLIST=$(abspath $(PNR_CHECK_DIR)/glue/$(PNR_CHECK_TOP).v) CHECK_SDC=$(abspath $(SYN_SDC)) \
	  CHECK_WC_LIBS="$(SYN_CELL_LIBS) $(foreach unit,$(PNR_CHECK_MODULES),$(abspath $(call pnr_model,$(unit),WC)))" \
	  CHECK_BC_LIBS="$(PNR_CHECK_BC_LIBS) $(foreach unit,$(PNR_CHECK_MODULES),$(abspath $(call pnr_model,$(unit),BC)))" \
	  CHECK_UNITS="$(subst :, ,$(PNR_INSTANCES))" CHECK_DIR=$(abspath $(PNR_CHECK_DIR)) \
	  $(call TIMING_CMD,syn/top_check.tcl) > $(PNR_CHECK_DIR)/timing.log 2>&1; \
	  echo "timing_exit $$?" >> $(PNR_CHECK_DIR)/check.txt
	@cat $(PNR_CHECK_DIR)/check.txt
	@awk -v needed="timing_exit $(PNR_CHECK_NEEDED)" \
	  'BEGIN { count = split(needed, names, " ") } \
	   /^missing / { if (NF > 1) { print "error: " $$0 > "/dev/stderr"; failed = 1 } next } \
	   { value[$$1] = $$2 } \
	   END { for (item = 1; item <= count; item++) { \
	           name = names[item]; \
	           if (!(name in value)) { print "error: no figure " name > "/dev/stderr"; failed = 1 } \
	           else if (name ~ /slack/ && value[name] < 0) { print "error: " name " is negative" > "/dev/stderr"; failed = 1 } \
	           else if (name !~ /slack/ && value[name] != 0) { print "error: " name " is not zero" > "/dev/stderr"; failed = 1 } } \
	         exit failed }' $(PNR_CHECK_DIR)/check.txt

# ---------------------------------------------------------------------------
# Gate-level run
# ---------------------------------------------------------------------------
# The netlist of make synth runs from x on the netlist hook. It is not rebuilt
# here, because a full synthesis takes about 20 minutes.
GATE_NETLIST := build/syn/tmg_top/tmg_top.v

gate:
	@test -f $(GATE_NETLIST) || { echo "error: no netlist $(GATE_NETLIST), run make synth" >&2; exit 1; }
	SIM_RUN=$(GATE_RUN) $(PYTHON) dv/run_tests.py --summary build/runs/gate.json top_gate
