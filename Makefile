# ---------------------------------------------------------------------------
# Makefile : lint, test, elaboration and mutant targets
# ---------------------------------------------------------------------------

include tools/tools.mk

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
.PHONY: help lint test model-test elab mutants mutants-ci ci no-builds FORCE
.SECONDARY:

help:
	@echo "lint        Verilator and slang on each shipped build"
	@echo "model-test  self-checks of the Python model"
	@echo "test        model-test, then every test run but those tagged long (SELECT=\"...\" narrows it)"
	@echo "elab        synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "mutants     every mutant of dv/mutants/table.csv, status written back"
	@echo "mutants-ci  the mutants of the units in dv/mutants/ci_units.txt"
	@echo "ci          lint test elab mutants-ci"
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

ci: lint test elab mutants-ci
