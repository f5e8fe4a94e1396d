#!/usr/bin/env bash
# Proves a unit's routed netlist equal to its RTL with eqcheck:
# pnr_eq.sh UNIT SYNTH_DIR ROUTED_NETLIST RUN_DIR WALL_SECONDS THREADS
set -uo pipefail
unit=$1
synth=$(realpath "$2")
netlist=$(realpath "$3")
run=$4
wall=$5
threads=$6

lib_dir=$(realpath "$FLOW_HOME/platforms/asap7/lib/NLDM")

# eqcheck refuses inputs in its working folder, so they go one folder below
rm -rf "$run"
mkdir -p "$run/in"
run=$(realpath "$run")
cp "$synth/reference.v" "$synth/reference.v.boxes" "$run/in/"
cp "$netlist" "$run/in/$unit.v"
cp -r "$synth/stages" "$run/in/stages"

libs=""
for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  "$lib_dir"/fakeram*.lib "$lib_dir"/fakeregfile*.lib; do
  libs+="${libs:+, }'$lib'"
done

# An x of the RTL may take any value where the reference names one
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$synth/reference.found"; then
  golden_x=dont_care
fi

cat > "$run/job.yaml" <<JOB
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/$unit.v', 'in/reference.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: $threads
budget_wall_s: $wall
report_json: 'report.json'
JOB

cd "$run"
start=$(date +%s)
eqcheck --config job.yaml > eqcheck.log 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

# Only exit 0 is a proof; 1 is a difference and 2 no answer
case $status in
  0) result=proved ;;
  1) result=different ;;
  2) result="no answer" ;;
  *) result="not run (exit $status)" ;;
esac
printf 'equivalence: %s\nexit: %d\nseconds: %d\n' "$result" "$status" "$seconds" > "$run/equivalence.rpt"
tail -n 5 eqcheck.log
exit $(( status != 0 ))
