# ---------------------------------------------------------------------------
# verif.mk : formal proofs and line and branch coverage
# ---------------------------------------------------------------------------

.PHONY: formal coverage cover-points

# ---------------------------------------------------------------------------
# Formal proofs
# ---------------------------------------------------------------------------
# Every folder of dv/formal holds one SymbiYosys job, <folder>/<folder>.sby.
# Each default task of it runs in build/formal/<folder>/<task>, FORMAL_JOBS
# tasks at a time, and a job without tasks runs as the task "default". A task
# left out of the defaults runs only by name. A task passes only
# when SymbiYosys exits 0 and its status file starts with PASS, so a failed,
# undecided, errored or timed-out task fails the target, as does a folder
# without its job file or with an unreadable task list. A bounded task proves
# nothing past its depth, so one among the defaults fails the target too
# (BOUNDED).
# The shipped-size completion-order proof and the three-slot scheduler proof
# take 200 to 750 s alone, but 1,764 s and more than 1,800 s beside the other
# steps of make ci on 8 cores, so a task has 3,600 s and those two start first.
FORMAL_OUT     := build/formal
FORMAL_TIMEOUT ?= 3600
FORMAL_JOBS    ?= 3
FORMAL_NAMES    = $(notdir $(patsubst %/,%,$(wildcard dv/formal/*/)))
# The longest tasks start first, so that the last ones to end are short
FORMAL_FIRST   ?= rob_order/prove_shipped bsched_jobs/prove_slots3 cmd_order/cover bsched_jobs/cover

.PHONY: formal-tasks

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
  [ "$$mode" = bmc ] && [ "$$result" = PASS ] && result=BOUNDED; \
  case "$$mode" in \
    bmc)   scope="bounded, depth $${depth:-20}" ;; \
    cover) scope="cover, depth $${depth:-20}" ;; \
    prove) case "$$engine" in \
             smtbmc*) scope="k-induction, depth $${depth:-20}" ;; \
             *)       scope="unbounded ($$engine)" ;; \
           esac ;; \
    *)     scope="mode $${mode:-unknown}" ;; \
  esac; \
  printf 'formal  %-12s %-12s %-8s %-28s %6d s\n' $$name $$task $$result "$$scope" $$seconds \
    | tee $(FORMAL_OUT)/$$name/$$task.result; \
  [ $$code -eq 0 ] && [ "$$result" = PASS ]

formal:
	@command -v sby > /dev/null || { echo "error: sby is not installed" >&2; exit 1; }
	@command -v yosys > /dev/null || { echo "error: yosys is not installed" >&2; exit 1; }
	@[ -n "$(FORMAL_NAMES)" ] || { echo "error: no proof folder under dv/formal" >&2; exit 1; }
	@rm -rf $(FORMAL_OUT)
	@mkdir -p $(FORMAL_OUT)
	@begin=$$(date +%s); failed=0; pairs=; \
	for name in $(FORMAL_NAMES); do \
	  if [ ! -f dv/formal/$$name/$$name.sby ]; then \
	    printf 'formal  %-12s %-12s %-8s %s\n' $$name - MISSING "no $$name.sby"; failed=1; continue; \
	  fi; \
	  tasks=$$(cd dv/formal/$$name && sby --dumpdefaults $$name.sby) || { \
	    printf 'formal  %-12s %-12s %-8s %s\n' $$name - ERROR "task list unreadable"; failed=1; continue; }; \
	  for task in $${tasks:-default}; do \
	    case " $(FORMAL_FIRST) " in \
	      *" $$name/$$task "*) pairs="formal-task/$$name/$$task $$pairs" ;; \
	      *) pairs="$$pairs formal-task/$$name/$$task" ;; \
	    esac; \
	  done; \
	done; \
	$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) formal-tasks FORMAL_PAIRS="$$pairs" || failed=1; \
	echo "formal: $$(( $$(date +%s) - begin )) s with $(FORMAL_JOBS) jobs"; \
	[ $$failed -eq 0 ] || { echo "formal: at least one task did not pass (logs in $(FORMAL_OUT))" >&2; exit 1; }

formal-tasks: $(FORMAL_PAIRS)

formal-task/%:
	@name=$(word 1,$(subst /, ,$*)); task=$(word 2,$(subst /, ,$*)); $(formal_task)

# ---------------------------------------------------------------------------
# Coverage
# ---------------------------------------------------------------------------
# The unit runs of COV_SELECT and the top-level runs of COV_TOP_RUNS run on the
# coverage hook, COV_JOBS at a time, and the data of the passing ones is
# merged. Runs with the same top, file list and parameters share one model.
# The instance path is taken out of every point before the merge, so that a
# unit's point counts once whether its unit run or a top-level run took it.
# So is the parameter suffix that the coverage simulator adds to the module
# name of a parameterized copy (tmg_cmd_admit__D10), because without it each
# parameter set of a module counted its branches again.
# Line and branch figures are given for the RTL under rtl/, without the bound
# checkers and their binds, per unit folder and in total, less the points of
# dv/coverage/exclusions.txt, each of which carries its reason. The cover
# points are merged from the top-level runs of the last make test, every run
# of group top not tagged long. The target fails when a run fails, when lines
# or branches are below COV_TARGET, when an exclusion no longer matches its
# line, when an RTL file is in no passing run, or when a cover point run, its
# file or the merge script is missing or a point not excluded is unhit.
# With COV_POINTS_AFTER set, the cover points wait until that file exists, so
# that ci can start the runs beside make test and merge the points after it.
COV_OUT        := build/coverage
COV_TARGET     := 90
COV_SELECT     ?= --group unit --exclude-tag long
COV_TOP_RUNS   ?= top_random_s1 top_occasion top_uci top_ring_stop top_stop_withdraw
COV_JOBS       ?= $(JOBS)
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_POINTS     := dv/coverage/cover_points.py
TEST_OUT       := build/runs

coverage:
	@command -v verilator_coverage > /dev/null || { echo "error: verilator_coverage is not installed" >&2; exit 1; }
	@[ -f $(COV_EXCLUSIONS) ] || { echo "error: no exclusion file $(COV_EXCLUSIONS)" >&2; exit 1; }
	@rm -rf $(COV_OUT)
	@mkdir -p $(COV_OUT)
	@$(PYTHON) dv/run_tests.py --list $(COV_SELECT) > $(COV_OUT)/selected.txt
	@begin=$$(date +%s); \
	$(PYTHON) dv/run_tests.py --coverage -j $(COV_JOBS) \
	  $$(awk '{ print $$1 }' $(COV_OUT)/selected.txt) $(COV_TOP_RUNS) \
	  --out $(COV_OUT)/runs --models $(COV_OUT)/models --summary $(COV_OUT)/summary.json; \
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
	         "(known issue)" if run.get("known") else "") \
	   for run in runs if run["status"] != "passed"]' \
	  $(COV_OUT)/summary.json > $(COV_OUT)/not_merged.txt
	@missing=0; for run in $$(cat $(COV_OUT)/passed.txt); do \
	  [ -s $(COV_OUT)/runs/$$run/coverage.dat ] || { echo "error: run $$run wrote no coverage data" >&2; missing=1; }; \
	done; [ $$missing -eq 0 ]
	@[ -s $(COV_OUT)/passed.txt ] || { echo "error: no run passed, so there is no coverage data" >&2; exit 1; }
	@mkdir -p $(COV_OUT)/points
	@for run in $$(cat $(COV_OUT)/passed.txt); do \
	  sed 's/\x01h\x02[^\x01\x27]*//; s/\(\x01page\x02[^\x01\x27]*\)__[^\x01\x27]*/\1/' \
	    $(COV_OUT)/runs/$$run/coverage.dat > $(COV_OUT)/points/$$run.dat; \
	done
	@verilator_coverage --write $(COV_OUT)/merged.dat \
	  $$(sed 's|.*|$(COV_OUT)/points/&.dat|' $(COV_OUT)/passed.txt)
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
	@$(if $(COV_POINTS_AFTER),until [ -f $(COV_POINTS_AFTER) ]; do sleep 5; done;) \
	( $(cover_points) ); echo $$? > $(COV_OUT)/points.status
	@runs=$$(cat $(COV_OUT)/runs.status); figures=$$(cat $(COV_OUT)/figures.status); \
	points=$$(cat $(COV_OUT)/points.status); \
	[ "$$runs" -eq 0 ] || echo "coverage: at least one run failed on the coverage hook" >&2; \
	[ "$$figures" -eq 0 ] || echo "coverage: the figures fail (see above)" >&2; \
	[ "$$points" -eq 0 ] || echo "coverage: the cover points fail (see above)" >&2; \
	[ "$$runs" -eq 0 ] && [ "$$figures" -eq 0 ] && [ "$$points" -eq 0 ]

cover-points:
	@mkdir -p $(COV_OUT)
	@$(cover_points)

# Cover points
# Every top-level run of make test must have passed there, as listed in its
# summary, and have its folder. A known issue that failed is left out and
# printed. The merge script fails on a missing or unreadable point file and
# on a point that is neither hit nor excluded.
cover_points = \
  status=0; \
  [ -f $(COV_POINTS) ] || { echo "error: no cover point script $(COV_POINTS)" >&2; exit 1; }; \
  [ -s $(TEST_OUT)/summary.json ] || { echo "error: no summary $(TEST_OUT)/summary.json, run make test" >&2; exit 1; }; \
  $(PYTHON) dv/run_tests.py --list --group top --exclude-tag long | awk '{ print $$1 }' \
    > $(COV_OUT)/point_runs.txt || exit 1; \
  [ -s $(COV_OUT)/point_runs.txt ] || { echo "error: no top-level run" >&2; exit 1; }; \
  $(PYTHON) -c 'import json, sys; \
    last = {run["name"]: run for run in json.load(open(sys.argv[1]))}; \
    names = open(sys.argv[2]).read().split(); \
    state = {name: last[name]["status"] if name in last else "absent" for name in names}; \
    known = {name for name in names if state[name] not in ("passed", "absent") and last[name].get("known")}; \
    problems = [name + " is not in the last make test" for name in names if state[name] == "absent"]; \
    problems += [name + " did not pass in the last make test" for name in names \
                 if state[name] not in ("passed", "absent") and name not in known]; \
    [print("cover points: run", name, "left out, a known issue that failed", file=sys.stderr) for name in sorted(known)]; \
    [print("error: cover point run", text, file=sys.stderr) for text in problems]; \
    [print(name) for name in names if name not in known]; \
    sys.exit(1 if problems else 0)' $(TEST_OUT)/summary.json $(COV_OUT)/point_runs.txt \
    > $(COV_OUT)/point_merged.txt || status=1; \
  folders=; \
  for run in $$(cat $(COV_OUT)/point_merged.txt); do \
    if [ -d $(TEST_OUT)/$$run ]; then folders="$$folders $(TEST_OUT)/$$run"; \
    else echo "error: no run folder $(TEST_OUT)/$$run" >&2; status=1; fi; \
  done; \
  if [ -n "$$folders" ]; then \
    $(PYTHON) $(COV_POINTS) --report $(COV_OUT)/cover_points.txt $$folders || status=1; \
    echo "cover point report in $(COV_OUT)/cover_points.txt"; \
  else status=1; fi; \
  exit $$status
