#!/usr/bin/env bash
# One unit through gatesyn, the stock flow under laypnr, eqcheck of the
# routed netlist, and the sign-off check.
# Words: unit name, top module, file list, output folder, NAME=VALUE parameters.
set -uo pipefail
unit=$1 top=$2 list=$3 out=$4
shift 4
params=("$@")
root=$(pwd)
threads=${SYNTH_THREADS:-$(nproc)}
cores=${NUM_CORES:-$(nproc)}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out"
rm -f "$out/result.txt"
# The constraints add the unit's own port delays
export ALB_UNIT=$unit ALB_ROOT=$root
summary=$out/summary.txt
: > "$summary"

fail() {
  echo "pnr $unit: FAIL, $1 (see $2)" | tee "$out/result.txt"
  exit 1
}

# Synthesis, with the inner stages kept for the equivalence check
rm -rf "$out/eq"
mkdir -p "$out/eq/in"
SYNTH_STAGES=$out/eq/in/stages SYNTH_THREADS=$threads TMPDIR=/tmp \
  gatesyn tools/synth.tcl "$top" "$list" syn/pnr/constraint.sdc "$out/synth" "${params[@]}" \
  > "$out/synth.log" 2>&1 || fail "synthesis failed" "$out/synth.log"
netlist=$out/synth/$top.v
cells=$(grep -h '^Note: \[FLOW-040\]' "$out/synth.log" | sed 's/^Note: \[FLOW-040\] //')
echo "synthesis $cells" >> "$summary"
count=$(sed -n 's/^\([0-9]*\) cells.*/\1/p' <<< "$cells")
[ -n "$count" ] || fail "no cell count in the synthesis log" "$out/synth.log"
if [ "$count" -gt "${PNR_MAX_CELLS:-40000}" ]; then
  fail "$count cells, past the limit of ${PNR_MAX_CELLS:-40000} for one layout" "$out/synth.log"
fi
macros=$(grep -oE '^ *fake[a-z0-9_]+ ' "$netlist" | tr -d ' ' | sort -u | tr '\n' ' ')

# Layout. A unit may bound the skew of its clock tree (ps), which laypnr's
# tree builder otherwise spends on timing.
rm -rf "$out/flow"
cts_args=()
if [ -n "${PNR_CLOCK_SKEW:-}" ]; then
  cts_args=(CTS_ARGS="-sink_clustering_enable -repair_clock_nets -max_skew $PNR_CLOCK_SKEW")
fi
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" WORK_HOME="$out/flow" \
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" "${cts_args[@]}" \
  ALB_ROOT="$root" ALB_UNIT="$unit" ALB_TOP="$top" ALB_NETLIST="$netlist" ALB_MACROS="$macros" \
  finish > "$out/flow.log" 2>&1 || fail "layout failed" "$out/flow.log"
results=$out/flow/results/asap7/$unit/base
reports=$out/flow/reports/asap7/$unit/base
logs=$out/flow/logs/asap7/$unit/base

# Equivalence of the routed netlist with the RTL
files=()
while read -r f; do files+=("$f"); done < <(awk 'function rd(p,  l){while((getline l < p)>0){gsub(/^[ \t]+|[ \t]+$/,"",l); if(l==""||l~/^(#|\/\/|\+define\+)/)continue; if(l~/^-f /){rd(substr(l,4))}else print l}} BEGIN{rd(ARGV[1])}' "$list")
libs=()
for l in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*.lib*; do
  base=$(basename "$l" .gz)
  if [[ $l == *.gz ]]; then gunzip -c "$l" > "$out/eq/in/$base"; else cp "$l" "$out/eq/in/$base"; fi
  libs+=("in/$base")
done
for m in $macros; do
  cp "$lib_dir/$m.lib" "$out/eq/in/$m.lib"
  libs+=("in/$m.lib")
done
gparams=()
for p in "${params[@]}"; do gparams+=(-G "$p"); done
TMPDIR=/tmp gatesyn ref --top "$top" -D ALB_ASAP7_MACROS "${gparams[@]}" --findings "$out/ref_findings.txt" \
  $(printf -- '--lib %s ' "${libs[@]/#/$out/eq/}") -o "$out/eq/in/ref.v" "${files[@]}" \
  > "$out/eq/ref.log" 2>&1 || fail "reference failed" "$out/eq/ref.log"
cp "$results/6_final.v" "$out/eq/in/routed.v"
liblist=$(printf "'%s', " "${libs[@]}")
# A unit without a clock port (the order update) names no clock
clocks="['i_clk']"
grep -qE 'input[^;]*\bi_clk\b' "$out/eq/in/routed.v" || clocks="[]"
# A unit may let the values that its RTL leaves open (x) take any value
golden_x=free
[ -n "${PNR_X_DONT_CARE:-}" ] && golden_x=dont_care
cat > "$out/eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${liblist%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: $clocks
hints: ['in/stages']
budget_wall_s: 3600
threads: $cores
JOB
(cd "$out/eq" && eqcheck --config job.yaml > eq.log 2>&1)
echo "equivalence_exit $?" >> "$summary"

# Sign-off figures
python3 syn/pnr/check_signoff.py "$unit" "$reports/signoff.rpt" "$reports/5_route_drc.rpt" "$summary" \
  | tee "$out/result.txt"
exit "${PIPESTATUS[0]}"
