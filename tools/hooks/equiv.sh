#!/usr/bin/env bash
# Equivalence hook: TOP WORK_DIR NETLIST STAGES_DIR FILES_F LIBS_TXT BUDGET_S [-GNAME=VALUE..] [--ignore CELL..]
# Exits with eqcheck's code, or 5 when the run cannot be set up.
set -u

if [ $# -lt 7 ]; then
  echo "usage: $0 TOP WORK_DIR NETLIST STAGES_DIR FILES_F LIBS_TXT BUDGET_S [-GNAME=VALUE..] [--ignore CELL..]" >&2
  exit 5
fi
top=$1
work=$2
netlist=$3
stages=$4
files=$5
libs=$6
budget=$7
shift 7

params=()
ignored=()
while [ $# -gt 0 ]; do
  case $1 in
    --ignore) ignored+=("$2"); shift 2;;
    -G*) params+=("$1"); shift;;
    *) echo "equiv.sh: unknown argument $1" >&2; exit 5;;
  esac
done

fail() {
  echo "equiv.sh: $*" >&2
  exit 5
}

for path in "$netlist" "$files" "$libs"; do
  [ -f "$path" ] || fail "$path not found"
done
[ -d "$stages" ] || fail "$stages not found"

# eqcheck refuses a path through a link and inputs in its own folder, so the work folder is made
# real and the inputs go one folder below it
mkdir -p "$work" || fail "cannot make $work"
work=$(cd "$work" && pwd -P)
rm -rf "$work/in" "$work/job.yaml" "$work/report.json" "$work/eqcheck.log"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v" || fail "cannot copy $netlist"
cp -rL "$stages" "$work/in/st" || fail "cannot copy $stages"

lib_args=()
lib_list=""
while read -r kind path; do
  [ "$kind" = liberty ] || continue
  lib_args+=(--lib "$path")
  lib_list+="${lib_list:+, }'$path'"
done < "$libs"
[ ${#lib_args[@]} -gt 0 ] || fail "no liberty lines in $libs"

# Reference: the RTL as word-level cells, nothing optimised
gatesyn ref --top "$top" "${params[@]}" "${lib_args[@]}" --findings "$work/in/findings.txt" \
  -o "$work/in/ref.v" -f "$files" > "$work/ref.log" 2>&1 || {
  tail -20 "$work/ref.log" >&2
  fail "gatesyn ref failed for $top"
}

# Findings that weaken or decide the check are shown; an x of the reference stays strict (golden_x free)
awk '$1 !~ /^(wire|memory|module|file|box)$/' "$work/in/findings.txt" | sed 's/^/finding: /'

ignore_line=""
if [ ${#ignored[@]} -gt 0 ]; then
  ignore_line="ignored_cells: [$(printf "'%s', " "${ignored[@]}" | sed 's/, $//')]"
fi

cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/st']
threads: 2
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
$ignore_line
EOF

cd "$work" || fail "cannot enter $work"
eqcheck --config job.yaml > run.log 2>&1
status=$?
grep -h "Verdict:" run.log | sed 's/^.*Verdict: /verdict: /'
exit $status
