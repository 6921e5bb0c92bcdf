#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# equiv.sh : eqcheck proof of a netlist against its RTL
# ---------------------------------------------------------------------------
# equiv.sh TOP FILELIST NETLIST STAGES WORK_DIR LIBERTY..
# EQUIV_PARAMETERS holds NAME=VALUE overrides of the top and EQUIV_BUDGET_S
# the wall budget in seconds. The exit code is eqcheck's, 0 only on a proof.
set -euo pipefail

if [ $# -lt 6 ]; then
  echo "equiv.sh: TOP FILELIST NETLIST STAGES WORK_DIR LIBERTY.. expected" >&2
  exit 5
fi
top=$1
file_list=$(realpath "$2")
netlist=$(realpath "$3")
stages=$4
work_dir=$5
shift 5
budget=${EQUIV_BUDGET_S:-1800}

# Inputs
# eqcheck refuses inputs in its working folder and paths through links, so
# every input is copied one folder below a real working folder.
mkdir -p "$work_dir"
work_dir=$(realpath "$work_dir")
rm -rf "$work_dir/in" "$work_dir"/*.yaml "$work_dir"/*.log "$work_dir/report.json" "$work_dir/result.txt"
mkdir -p "$work_dir/in/lib"
cp "$netlist" "$work_dir/in/net.v"
hints=""
if [ -d "$stages" ]; then
  cp -r "$stages" "$work_dir/in/stages"
  hints="hints: ['in/stages']"
fi

libraries=()
for library in "$@"; do
  if [ ! -f "$library" ]; then
    echo "equiv.sh: no Liberty file $library" >&2
    exit 5
  fi
  name=$(basename "$library" .gz)
  case $library in
    *.gz) gzip -dc "$library" >"$work_dir/in/lib/$name" ;;
    *) cp "$library" "$work_dir/in/lib/$name" ;;
  esac
  libraries+=("in/lib/$name")
done

# Reference
# The reference is the RTL as written, with the same defines and parameters
# as the synthesis of the netlist. The cell and macro libraries make the
# macros black boxes, compared at their pins.
reference_options=(--top "$top" --ignore-assertions -o "$work_dir/in/ref.v"
  --findings "$work_dir/in/ref.findings")
for library in "${libraries[@]}"; do
  reference_options+=(--lib "$work_dir/$library")
done
for setting in ${EQUIV_PARAMETERS:-}; do
  reference_options+=(-G "$setting")
done
if ! gatesyn ref "${reference_options[@]}" -f "$file_list" >"$work_dir/ref.log" 2>&1; then
  tail -n 20 "$work_dir/ref.log" >&2
  echo "equiv.sh: $top: no reference" >&2
  exit 4
fi

# Job
library_list=$(printf "'%s', " "${libraries[@]}")
write_job() {
  cat >"$work_dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${library_list%, }]
mode: replace
golden_x: $1
coarse_cells: true
clock: ['clk']
${hints}
budget_wall_s: $budget
report_json: 'report.json'
EOF
}

# Proof
# The netlist must first agree whatever an x of the reference holds. Only
# where that fails and the findings name an x (case defaults that no value
# reaches, for example) is the proof run again with the x as a free choice
# of the netlist, and result.txt records which setting proved it.
cd "$work_dir"
golden_x=free
write_job $golden_x
set +e
eqcheck --config job.yaml >eqcheck.log 2>&1
status=$?
if [ $status -ne 0 ] && grep -q -E '^(x|undriven|full_case|parallel_case) ' in/ref.findings; then
  mv eqcheck.log eqcheck_free.log
  golden_x=dont_care
  write_job $golden_x
  eqcheck --config job.yaml >eqcheck.log 2>&1
  status=$?
fi
set -e
case $status in
  0) verdict=equivalent ;;
  1) verdict=different ;;
  2) verdict=undecided ;;
  *) verdict="not run (exit $status)" ;;
esac
echo "equivalence $verdict golden_x=$golden_x" >result.txt
tail -n 5 eqcheck.log
cat result.txt
exit $status
