# ---------------------------------------------------------------------------
# verif.mk : formal proofs and line and branch coverage
# ---------------------------------------------------------------------------

.PHONY: formal coverage

# ---------------------------------------------------------------------------
# Formal proofs
# ---------------------------------------------------------------------------
# Every folder of dv/formal holds one SymbiYosys job, <folder>/<folder>.sby.
# Each task of it runs in build/formal/<folder>/<task>, and a job without
# tasks runs as the task "default". A task passes only
# when SymbiYosys exits 0 and its status file starts with PASS, so a failed,
# undecided, errored or timed-out task fails the target, as does a folder
# without its job file.
FORMAL_OUT     := build/formal
FORMAL_TIMEOUT ?= 900
FORMAL_NAMES    = $(notdir $(patsubst %/,%,$(wildcard dv/formal/*/)))

# One task of one job, with name and task set by the caller. The shell code
# prints the task line and ends in the task's pass or fail status.
formal_task = \
  work=$(CURDIR)/$(FORMAL_OUT)/$$name/$$task; \
  selected=$$task; [ "$$task" = default ] && selected=; \
  config=$$(cd dv/formal/$$name && sby --dumpcfg $$name.sby $$selected 2>/dev/null); \
  mode=$$(printf '%s\n' "$$config" | awk '/^\[/ { section = $$0 } section == "[options]" && $$1 == "mode" { print $$2 }'); \
  depth=$$(printf '%s\n' "$$config" | awk '/^\[/ { section = $$0 } section == "[options]" && $$1 == "depth" { print $$2 }'); \
  engine=$$(printf '%s\n' "$$config" | awk '/^\[/ { section = $$0; next } section == "[engines]" && NF { print; exit }'); \
  mkdir -p $(FORMAL_OUT)/$$name; \
  begin=$$(date +%s); \
  (cd dv/formal/$$name && timeout $(FORMAL_TIMEOUT) sby -f -d $$work $$name.sby $$selected) \
    > $(FORMAL_OUT)/$$name/$$task.log 2>&1; \
  code=$$?; \
  seconds=$$(( $$(date +%s) - begin )); \
  result=$$(awk 'NR == 1 { print $$1 }' $$work/status 2>/dev/null); \
  [ $$code -eq 124 ] && result=TIMEOUT; \
  [ -n "$$result" ] || result=ERROR; \
  case "$$mode" in \
    bmc)   scope="bounded, depth $${depth:-20}" ;; \
    cover) scope="cover, depth $${depth:-20}" ;; \
    prove) case "$$engine" in \
             smtbmc*) scope="k-induction, depth $${depth:-20}" ;; \
             *)       scope="unbounded ($$engine)" ;; \
           esac ;; \
    *)     scope="mode $${mode:-unknown}" ;; \
  esac; \
  printf 'formal  %-12s %-8s %-8s %-28s %6d s\n' $$name $$task $$result "$$scope" $$seconds; \
  [ $$code -eq 0 ] && [ "$$result" = PASS ]

formal:
	@command -v sby > /dev/null || { echo "error: sby is not installed" >&2; exit 1; }
	@command -v yosys > /dev/null || { echo "error: yosys is not installed" >&2; exit 1; }
	@[ -n "$(FORMAL_NAMES)" ] || { echo "error: no proof folder under dv/formal" >&2; exit 1; }
	@failed=0; \
	for name in $(FORMAL_NAMES); do \
	  if [ ! -f dv/formal/$$name/$$name.sby ]; then \
	    printf 'formal  %-12s %-8s %-8s %s\n' $$name - MISSING "no $$name.sby"; failed=1; continue; \
	  fi; \
	  tasks=$$(cd dv/formal/$$name && sby --dumptasks $$name.sby) || { \
	    printf 'formal  %-12s %-8s %-8s %s\n' $$name - ERROR "task list unreadable"; failed=1; continue; }; \
	  for task in $${tasks:-default}; do \
	    ( $(formal_task) ) || failed=1; \
	  done; \
	done; \
	[ $$failed -eq 0 ] || { echo "formal: at least one task did not pass (logs in $(FORMAL_OUT))" >&2; exit 1; }

# ---------------------------------------------------------------------------
# Coverage
# ---------------------------------------------------------------------------
# The runs of COV_SELECT run on the coverage hook, COV_JOBS at a time, and the
# data of the passing ones is merged. Line and branch figures are given for
# the RTL under rtl/, without the bound checkers and their binds, per unit
# folder and in total, less the points of dv/coverage/exclusions.txt, each
# of which carries its reason. The target fails when a run fails, when lines
# or branches are below COV_TARGET, when an exclusion no longer matches its
# line, or when an RTL file is in no passing run.
COV_OUT        := build/coverage
COV_TARGET     := 90
COV_SELECT     ?= --group unit --exclude-tag long
COV_JOBS       ?= $(JOBS)
COV_EXCLUSIONS := dv/coverage/exclusions.txt

coverage:
	@command -v verilator_coverage > /dev/null || { echo "error: verilator_coverage is not installed" >&2; exit 1; }
	@[ -f $(COV_EXCLUSIONS) ] || { echo "error: no exclusion file $(COV_EXCLUSIONS)" >&2; exit 1; }
	@rm -rf $(COV_OUT)
	@mkdir -p $(COV_OUT)
	@begin=$$(date +%s); \
	$(PYTHON) dv/run_tests.py --coverage -j $(COV_JOBS) $(COV_SELECT) \
	  --out $(COV_OUT)/runs --summary $(COV_OUT)/summary.json; \
	echo $$? > $(COV_OUT)/runs.status; \
	echo "coverage runs took $$(( $$(date +%s) - begin )) s with $(COV_JOBS) jobs"
	@[ -s $(COV_OUT)/summary.json ] || { echo "error: the runner wrote no summary" >&2; exit 1; }
	@$(PYTHON) -c 'import json, sys; \
	  runs = json.load(open(sys.argv[1])); \
	  [print(run["name"]) for run in runs if run["status"] == "passed"]' \
	  $(COV_OUT)/summary.json > $(COV_OUT)/passed.txt
	@$(PYTHON) -c 'import json, sys; \
	  runs = json.load(open(sys.argv[1])); \
	  [print("run", run["name"], "not merged:", run["status"], run["detail"], \
	         "(known issue)" if run["known_issue"] else "") \
	   for run in runs if run["status"] != "passed"]' \
	  $(COV_OUT)/summary.json > $(COV_OUT)/not_merged.txt
	@missing=0; for run in $$(cat $(COV_OUT)/passed.txt); do \
	  [ -s $(COV_OUT)/runs/$$run/coverage.dat ] || { echo "error: run $$run wrote no coverage data" >&2; missing=1; }; \
	done; [ $$missing -eq 0 ]
	@[ -s $(COV_OUT)/passed.txt ] || { echo "error: no run passed, so there is no coverage data" >&2; exit 1; }
	@verilator_coverage --write $(COV_OUT)/merged.dat \
	  $$(sed 's|.*|$(COV_OUT)/runs/&/coverage.dat|' $(COV_OUT)/passed.txt)
	@verilator_coverage --write-info $(COV_OUT)/merged.info $(COV_OUT)/merged.dat
	@verilator_coverage --annotate $(COV_OUT)/annotated --annotate-all $(COV_OUT)/merged.dat \
	  > $(COV_OUT)/annotate.log
	@find rtl -name '*.v' | sort > $(COV_OUT)/rtl_files.txt
	@for run in $$(cat $(COV_OUT)/passed.txt); do grep -v '^+' $(COV_OUT)/runs/$$run/sources.f; done \
	  | sed 's|^$(CURDIR)/||' | sort -u > $(COV_OUT)/compiled.txt
	@awk -v root="$(CURDIR)/" -v target=$(COV_TARGET) -v files=$(COV_OUT)/rtl_files.txt \
	  -v compiled=$(COV_OUT)/compiled.txt -v exclusions=$(COV_EXCLUSIONS) \
	  -f dv/coverage/summary.awk $(COV_OUT)/merged.info > $(COV_OUT)/summary.txt; \
	echo $$? > $(COV_OUT)/figures.status
	@cat $(COV_OUT)/not_merged.txt >> $(COV_OUT)/summary.txt
	@cat $(COV_OUT)/summary.txt
	@echo "annotated sources in $(COV_OUT)/annotated"
	@runs=$$(cat $(COV_OUT)/runs.status); figures=$$(cat $(COV_OUT)/figures.status); \
	[ "$$runs" -eq 0 ] || echo "coverage: at least one run failed on the coverage hook" >&2; \
	[ "$$figures" -eq 0 ] || echo "coverage: the figures fail (see above)" >&2; \
	[ "$$runs" -eq 0 ] && [ "$$figures" -eq 0 ]
