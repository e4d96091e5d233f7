#!/bin/bash
# Equivalence of one routed netlist with its RTL

set -u

if [ $# -lt 8 ]; then
    echo "equiv.sh: usage: TOP FILELIST NETLIST STAGES WORKDIR WALL_SECONDS THREADS LIB..." >&2
    exit 5
fi
top=$1 filelist=$2 netlist=$3 stages=$4 work=$5 wall=$6 threads=$7
shift 7
libs=("$@")

# An optional reset as NAME=LEVEL (EQUIV_RESET), held for two clocks, limits the claim to
# the states after that reset. Registers that the reset leaves unset may then take any
# value after it.
reset_key="" reset_note=""
if [ -n "${EQUIV_RESET:-}" ]; then
    case "$EQUIV_RESET" in
        *=0 | *=1) ;;
        *) echo "equiv: $top: EQUIV_RESET must read NAME=0 or NAME=1, not $EQUIV_RESET"; exit 5 ;;
    esac
    reset_key="reset: {${EQUIV_RESET%=*}: ${EQUIV_RESET##*=}}
reset_cycles: 2
unset_registers: chosen_after_reset"
    reset_note=", after reset $EQUIV_RESET"
fi

for path in "$filelist" "$netlist" "${libs[@]}"; do
    [ -f "$path" ] || { echo "equiv: $top: $path is missing"; exit 5; }
done
[ -d "$stages" ] || { echo "equiv: $top: synthesis stages $stages are missing"; exit 5; }

# Lay out the working folder with the inputs one folder below, as real files
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# Write the reference from the RTL
lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done
echo "equiv: $top: reference from $filelist"
gatesyn ref --top "$top" "${lib_args[@]}" --findings "$work/in/ref.findings" \
    -o "$work/in/ref.v" -f "$filelist" > "$work/ref.log" 2>&1 \
    || { tail -5 "$work/ref.log"; echo "equiv: $top: the reference could not be written"; exit 5; }
if grep -q '^stop' "$work/in/ref.findings"; then
    echo "equiv: $top: the reference was stopped (see $work/in/ref.findings)"
    exit 5
fi

# Note the findings under which an x of the reference may take any value
dont_care=$(awk '$1 ~ /^(x|undriven|full_case|parallel_case)$/ {print $1 " " $2 " " $3 " " $4}' "$work/in/ref.findings")

# Write a job file and prove, from the working folder
prove() {
    local golden_x=$1
    local lib_list
    lib_list=$(printf "'%s', " "${libs[@]}")
    cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
$reset_key
hints: ['in/stages']
budget_wall_s: $wall
threads: $threads
report_json: report.json
log_file: eqcheck.log
JOB
    echo "equiv: $top: eqcheck on $netlist, golden_x $golden_x$reset_note, at most $wall s"
    (cd "$work" && eqcheck --config job.yaml > "run_$golden_x.log" 2>&1)
}

start=$(date +%s)
prove free
code=$?
log=run_free.log
how="every x of the reference free"

# Retry a difference with the x of the reference as don't care, where it holds one
if [ $code -eq 1 ] && [ -n "$dont_care" ]; then
    echo "equiv: $top: a difference with golden_x free; the reference holds:"
    sed 's/^/equiv:     /' <<< "$dont_care"
    prove dont_care
    code=$?
    log=run_dont_care.log
    how="x of the reference as don't care"
fi
took=$(( $(date +%s) - start ))

case $code in
    0) verdict="equivalent" ;;
    1) verdict="NOT equivalent" ;;
    2) verdict="UNDECIDED (no answer within the budget)" ;;
    3) verdict="netlist refused" ;;
    4) verdict="job, library or reference refused" ;;
    *) verdict="eqcheck could not run" ;;
esac
echo "equiv: $top: $verdict, $how$reset_note, exit $code, $took s (log $work/$log)"
tail -1 "$work/$log" | cut -c1-400 | sed 's/^/equiv:     /'
exit $code
