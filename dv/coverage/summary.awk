# ---------------------------------------------------------------------------
# summary.awk : line and branch coverage per unit from LCOV
# ---------------------------------------------------------------------------
# Variables: root (repository path with a trailing slash), target (percent),
# files (RTL files expected), compiled (files that a passing run compiled)
# and exclusions (file | line | text | reason rows). The exit status is 1
# when the total or a unit's figure is below the target, or the data or an
# exclusion is unsound.

function unit_of(path, part) {
  split(path, part, "/")
  return part[2]
}

function percent(hit, total) {
  # Rounded down, so that a figure short of 100 never prints as 100.0
  return total ? sprintf("%6.1f%%", int(1000 * hit / total) / 10) : "     -"
}

function trim(text) {
  gsub(/^[ \t]+|[ \t]+$/, "", text)
  return text
}

function fail(message) {
  problems = problems "\n  " message
}

function sort_list(list, count, i, j, swap) {
  for (i = 1; i <= count; i++)
    for (j = i + 1; j <= count; j++)
      if (list[j] < list[i]) { swap = list[i]; list[i] = list[j]; list[j] = swap }
}

# Exclusions
# A row names a source line (N), a range of lines (N-M) or a whole file (*),
# a piece of text and the reason. The text must be on the first line of the
# row, or anywhere in the file for a whole file, so a row that drifts after
# an edit fails.
function read_exclusions(row, field, bounds, count, key, source, span, text, first, last, line, found) {
  while ((getline row < exclusions) > 0) {
    if (row ~ /^[ \t]*(#|$)/) continue
    count = split(row, field, "|")
    if (count != 4) { fail("exclusion row without four fields: " row); continue }
    source = trim(field[1])
    span = trim(field[2])
    text = trim(field[3])
    key = source ":" span
    if (text == "") { fail("exclusion without the text of its line: " key); continue }
    if (trim(field[4]) == "") { fail("exclusion without a reason: " key); continue }
    if (span == "*") { first = 1; last = 0 }
    else if (span ~ /^[0-9]+$/) { first = span + 0; last = first }
    else if (span ~ /^[0-9]+-[0-9]+$/) { split(span, bounds, "-"); first = bounds[1] + 0; last = bounds[2] + 0 }
    else { fail("exclusion with an unreadable line field: " key); continue }
    found = 0
    for (count = 1; (getline line < source) > 0; count++) {
      if (index(line, text) && (span == "*" || count == first)) found = 1
    }
    close(source)
    if (!found) { fail("exclusion " key " no longer holds \"" text "\""); continue }
    excluded_count++
    excluded_key[excluded_count] = key
    excluded_file[excluded_count] = source
    excluded_first[excluded_count] = first
    excluded_last[excluded_count] = last
    if (span == "*") whole_file[source] = excluded_count
  }
  close(exclusions)
}

# Index of the exclusion row that covers a line, or 0
function exclusion_of(path, number, i) {
  for (i = 1; i <= excluded_count; i++)
    if (excluded_file[i] == path && (excluded_last[i] == 0 || (number >= excluded_first[i] && number <= excluded_last[i])))
      return i
  return 0
}

BEGIN {
  while ((getline line < files) > 0) expected[line] = 1
  while ((getline line < compiled) > 0) built[line] = 1
  read_exclusions()
}

/^SF:/ {
  path = substr($0, 4)
  file = ""
  if (index(path, root) == 1) path = substr(path, length(root) + 1)
  if (path !~ /^rtl\// || path ~ /_chk\.sv$/ || path ~ /_bind\.sv$/) next
  if (path in seen) fail(path " appears twice in the merged data")
  seen[path] = 1
  file = path
  unit = unit_of(path)
  units[unit] = 1
  next
}

file == "" { next }

/^DA:/ {
  split(substr($0, 4), field, ",")
  row = exclusion_of(file, field[1] + 0)
  if (row) { excluded_lines[unit]++; used[row] = 1; next }
  lines[unit]++
  if (field[2] + 0 > 0) lines_hit[unit]++
  next
}

# Branches
# The data also lists a "block" point for each copy of a statement block
# (one per parameter set or loop), which is no decision, so only the arms of
# if, case and the conditional operator count as branches.
/^BRDA:/ {
  split(substr($0, 6), field, ",")
  if (field[3] == "block") next
  row = exclusion_of(file, field[1] + 0)
  if (row) { excluded_branches[unit]++; used[row] = 1; next }
  branches[unit]++
  if (field[4] != "-" && field[4] + 0 > 0) branches_hit[unit]++
  next
}

/^end_of_record/ { file = ""; next }

END {
  # Per unit and total
  printf "%-12s %18s %18s %10s\n", "Unit", "Lines", "Branches", "Excluded"
  count = 0
  for (unit in units) names[++count] = unit
  sort_list(names, count)
  for (i = 1; i <= count; i++) {
    unit = names[i]
    printf "%-12s %5d/%-5d %s %5d/%-5d %s %4d/%-4d\n", unit,
      lines_hit[unit], lines[unit], percent(lines_hit[unit], lines[unit]),
      branches_hit[unit], branches[unit], percent(branches_hit[unit], branches[unit]),
      excluded_lines[unit], excluded_branches[unit]
    all_lines += lines[unit]
    all_lines_hit += lines_hit[unit]
    all_branches += branches[unit]
    all_branches_hit += branches_hit[unit]
    all_excluded_lines += excluded_lines[unit]
    all_excluded_branches += excluded_branches[unit]
  }
  printf "%-12s %5d/%-5d %s %5d/%-5d %s %4d/%-4d\n", "total",
    all_lines_hit, all_lines, percent(all_lines_hit, all_lines),
    all_branches_hit, all_branches, percent(all_branches_hit, all_branches),
    all_excluded_lines, all_excluded_branches
  print "Excluded counts are lines/branches, listed in the exclusion file with reasons."

  # Target
  lines_met = all_lines && 100 * all_lines_hit >= target * all_lines
  branches_met = all_branches && 100 * all_branches_hit >= target * all_branches
  printf "target %d%% of lines and branches: lines %s, branches %s\n", target,
    lines_met ? "met" : "not met", branches_met ? "met" : "not met"
  if (!lines_met) fail("line coverage below " target "%")
  if (!branches_met) fail("branch coverage below " target "%")

  # Each unit on its own
  for (i = 1; i <= count; i++) {
    unit = names[i]
    if (lines[unit] && 100 * lines_hit[unit] < target * lines[unit])
      fail("unit " unit " below " target "% of lines")
    if (branches[unit] && 100 * branches_hit[unit] < target * branches[unit])
      fail("unit " unit " below " target "% of branches")
  }

  # Stale exclusions
  # A file in no run is reported below, so only files with data are checked.
  # A whole-file row only stands for a file without points.
  for (i = 1; i <= excluded_count; i++)
    if (!(i in used) && (excluded_file[i] in seen))
      fail("exclusion " excluded_key[i] " matches no coverage point")
    else if ((i in used) && excluded_last[i] == 0)
      fail("exclusion " excluded_key[i] " covers a whole file that has points")

  # Files outside the figure
  count = 0
  for (path in expected) if (!(path in seen) && !(path in whole_file)) missing[++count] = path
  sort_list(missing, count)
  for (i = 1; i <= count; i++) {
    if (missing[i] in built) pointless = pointless "\n  " missing[i]
    else absent = absent "\n  " missing[i]
  }
  if (pointless != "")
    print "RTL files without a line or branch point (continuous assignments only):" pointless
  if (absent != "") {
    print "RTL files in no passing run:" absent
    fail("RTL files in no passing run, so the figure leaves them out")
  }

  if (problems != "") {
    print "figures: FAIL" problems
    exit 1
  }
  print "figures: PASS"
}
