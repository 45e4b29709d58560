#!/bin/sh
# =============================================================================
# eq.sh : eqcheck of a routed unit netlist against its RTL
# =============================================================================

set -u
top=$1
work=$2
netlist=$3
stages=$4
libs=$5
include=$6
shift 6

# eqcheck refuses inputs in its working folder and paths through links
rm -rf "$work"
mkdir -p "$work/in"
work=$(readlink -f "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# Golden reference, macros left as boxes at their pins
lib_args=""
lib_list=""
for lib in $libs; do
    lib_args="$lib_args --lib $lib"
    lib_list="$lib_list${lib_list:+, }'$lib'"
done
gatesyn ref --top "$top" $lib_args -I "$include" -o "$work/in/ref.v" \
    --findings "$work/in/ref.findings" "$@" > "$work/ref.log" 2>&1 || {
    tail -20 "$work/ref.log"
    echo 5 > "$work/exit"
    exit 1
}

# lv_bpd took up to 40 minutes on two threads, its folded histories last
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
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eq.log'
budget_wall_s: ${EQ_WALL:-4800}
threads: ${EQ_THREADS:-4}
EOF

# With EQ_RESET set, both designs start from rst_n held low for two cycles
if [ -n "${EQ_RESET:-}" ]; then
    printf "reset: {rst_n: 0}\nreset_cycles: 2\n" >> "$work/job.yaml"
fi

cd "$work" && eqcheck --config job.yaml > run.log 2>&1
status=$?
echo $status > "$work/exit"
tail -5 run.log
exit $status
