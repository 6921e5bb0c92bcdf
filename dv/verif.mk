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
FORMAL_TIMEOUT ?= 1800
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
# The unit runs, less those tagged long, run on the coverage hook, and their
# data is merged. Line and branch figures are given for the RTL under rtl/,
# without the bound checkers and their binds, per unit folder and in total.
# The 90% target is printed but not yet enforced, because the top-level runs
# are not part of this target. RTL files that no run compiles are listed.
COV_OUT    := build/coverage
COV_TARGET := 90

coverage:
	@command -v verilator_coverage > /dev/null || { echo "error: verilator_coverage is not installed" >&2; exit 1; }
	@rm -rf $(COV_OUT)
	@mkdir -p $(COV_OUT)
	@$(PYTHON) dv/run_tests.py --coverage -j $(JOBS) --group unit --exclude-tag long \
	  --out $(COV_OUT)/runs --summary $(COV_OUT)/summary.json; \
	echo $$? > $(COV_OUT)/runs.status
	@$(PYTHON) -c 'import json, sys; \
	  runs = json.load(open(sys.argv[1])); \
	  [print(run["name"]) for run in runs if run["status"] == "passed"]' \
	  $(COV_OUT)/summary.json > $(COV_OUT)/passed.txt
	@$(PYTHON) -c 'import json, sys; \
	  runs = json.load(open(sys.argv[1])); \
	  [print("run", run["name"], "not merged:", run["status"]) for run in runs if run["status"] != "passed"]' \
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
	  -v compiled_list=$(COV_OUT)/compiled.txt ' \
	  function unit_of(path) { split(path, part, "/"); return part[2] } \
	  function percent(hit, total) { return total ? sprintf("%6.1f%%", 100 * hit / total) : "     -" } \
	  BEGIN { while ((getline line < files) > 0) expected[line] = 1; \
	          while ((getline line < compiled_list) > 0) compiled[line] = 1 } \
	  /^SF:/ { \
	    path = substr($$0, 4); file = ""; \
	    if (index(path, root) == 1) path = substr(path, length(root) + 1); \
	    if (path !~ /^rtl\// || path ~ /_chk\.sv$$/ || path ~ /_bind\.sv$$/) next; \
	    if (path in seen) { print "error: " path " appears twice in the merged data" > "/dev/stderr"; bad = 1 } \
	    seen[path] = 1; file = path; unit = unit_of(path); units[unit] = 1; next } \
	  file == "" { next } \
	  /^DA:/ { split(substr($$0, 4), field, ","); lines[unit]++; if (field[2] + 0 > 0) lines_hit[unit]++; next } \
	  /^BRDA:/ { split(substr($$0, 6), field, ","); branches[unit]++; if (field[4] != "-" && field[4] + 0 > 0) branches_hit[unit]++; next } \
	  /^end_of_record/ { file = ""; next } \
	  END { \
	    if (bad) exit 1; \
	    printf "%-12s %18s %18s\n", "Unit", "Lines", "Branches"; \
	    count = 0; for (unit in units) names[++count] = unit; \
	    for (i = 1; i <= count; i++) for (j = i + 1; j <= count; j++) \
	      if (names[j] < names[i]) { swap = names[i]; names[i] = names[j]; names[j] = swap } \
	    for (i = 1; i <= count; i++) { \
	      unit = names[i]; \
	      printf "%-12s %5d/%-5d %s %5d/%-5d %s\n", unit, lines_hit[unit], lines[unit], percent(lines_hit[unit], lines[unit]), \
	        branches_hit[unit], branches[unit], percent(branches_hit[unit], branches[unit]); \
	      all_lines += lines[unit]; all_lines_hit += lines_hit[unit]; \
	      all_branches += branches[unit]; all_branches_hit += branches_hit[unit] } \
	    printf "%-12s %5d/%-5d %s %5d/%-5d %s\n", "total", all_lines_hit, all_lines, percent(all_lines_hit, all_lines), \
	      all_branches_hit, all_branches, percent(all_branches_hit, all_branches); \
	    printf "target %d%% of lines and branches, not enforced yet, over the files above: lines %s, branches %s\n", target, \
	      (all_lines && 100 * all_lines_hit >= target * all_lines) ? "met" : "not met", \
	      (all_branches && 100 * all_branches_hit >= target * all_branches) ? "met" : "not met"; \
	    count = 0; for (path in expected) if (!(path in seen)) missing[++count] = path; \
	    for (i = 1; i <= count; i++) for (j = i + 1; j <= count; j++) \
	      if (missing[j] < missing[i]) { swap = missing[i]; missing[i] = missing[j]; missing[j] = swap } \
	    for (i = 1; i <= count; i++) if (!(missing[i] in compiled)) absent = absent "\n  " missing[i]; \
	    for (i = 1; i <= count; i++) if (missing[i] in compiled) pointless = pointless "\n  " missing[i]; \
	    if (absent != "") print "RTL files in no passing unit run, not counted above:" absent; \
	    if (pointless != "") print "RTL files without a line or branch point (continuous assignments only):" pointless }' \
	  $(COV_OUT)/merged.info > $(COV_OUT)/summary.txt || { cat $(COV_OUT)/summary.txt; exit 1; }
	@cat $(COV_OUT)/not_merged.txt >> $(COV_OUT)/summary.txt
	@cat $(COV_OUT)/summary.txt
	@echo "annotated sources in $(COV_OUT)/annotated"
	@status=$$(cat $(COV_OUT)/runs.status); \
	[ "$$status" -eq 0 ] || { echo "coverage: at least one run failed on the coverage hook" >&2; exit 1; }
