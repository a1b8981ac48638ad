#!/usr/bin/env bash
# =============================================================================
# synth.sh : Yosys synthesis with the RAM wrappers as black boxes
# =============================================================================
# Usage: synth.sh full|reduced OUTPUT_DIR [TOP]
# PMT_PARTITION (pmt_box.core) synthesizes one layout partition of TOP
set -euo pipefail
size=$1
out=$2
top=${3:-pmt_top}
jobs=${JOBS:-$(nproc)}
rm -rf "$out"
mkdir -p "$out/units"

# Design list, checkers left out
syn/flatten_filelist.sh "rtl/pmt_$size.f" > "$out/design.f"

# ASAP7 RVT standard cells, slow corner
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
liberty=""
liberty_files=""
for group in SIMPLE_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120; do
  zcat "$nldm/asap7sc7p5t_$group.lib.gz" > "$out/$group.lib"
  liberty+=" -liberty $out/$group.lib"
  liberty_files+=" $out/$group.lib"
done
seq_lib=$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
lef="$FLOW_HOME/platforms/asap7/lef/asap7_tech_1x_201209.lef $FLOW_HOME/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef"

# A run that hangs fails instead of holding its slot
limit=${SYNTH_TIMEOUT:-3h}

# ABC maps for delay against the period less the 15 % margin, then buffers and
# sizes. Its default script is left out because it spends minutes on each wide
# SECDED decoder.
printf 'strash\nifraig\nmap -D 2125\ntopo\nbuffer -p\nupsize -D 2125\ndnsize -D 2125\n' > "$out/abc.script"
dont_use_cells="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*"
dont_use="-dont_use ${dont_use_cells// / -dont_use }"

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# The top module's connections and every array are recorded. synth_split.py
# turns the RAM wrappers that the layout places on macros into black boxes.
partition_step=""
if [ -n "${PMT_PARTITION:-}" ]; then
  partition_step="tcl syn/partition.tcl"
fi
cat > "$out/elaborate.ys" <<YS
read_slang -f $out/design.f --top $top --allow-toplevel-iface-ports --keep-hierarchy -j $jobs
hierarchy -check -top $top
$partition_step
select $top
write_json -selected $out/top.json
select -clear
memory_collect
select t:\$mem_v2
write_json -selected $out/memories.json
select -clear
write_rtlil $out/design.il
YS
timeout "$limit" yosys -q -l "$out/elaborate.log" -s "$out/elaborate.ys" > /dev/null

# -----------------------------------------------------------------------------
# Mapping
# -----------------------------------------------------------------------------
# Identical modules are mapped once, in parallel jobs of similar size. Every
# array outside the RAM wrappers becomes flops, so memory_map runs without the
# memory pass, whose write-port priority step takes about ten minutes on the
# arrays with dozens of write ports (stage-1 lanes, cluster table).
# Constants are driven by tie cells as in the layout flow, because OpenROAD
# drops a constant assignment and leaves the net undriven in the netlist it
# writes after buffering. Wires joined inside a module get a buffer cell,
# because OpenROAD also left some of those assigns out and their nets
# undriven (a port bit passed through a submodule). remove_buffers in
# timing.tcl takes the buffers out again.
python3 syn/synth_split.py "$out/design.il" "$jobs" "$out/units/job_"

for job in $(seq 0 $((jobs - 1))); do
  cat > "$out/units/job_$job.ys" <<YS
read_rtlil $out/units/job_$job.il
proc
opt_expr
opt_clean
opt -nodffe -nosdff
fsm
opt
wreduce
peepopt
opt_clean
alumacc
share
opt
opt_mem
opt_clean
opt -fast -full
memory_map
opt -full
techmap
opt -fast
dfflibmap -liberty $seq_lib $dont_use
abc -script $out/abc.script$liberty $dont_use
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
insbuf -buf BUFx2_ASAP7_75t_R A Y
tee -q -o $out/units/cells_$job.json stat -json -liberty $seq_lib$liberty
write_verilog -noattr -noexpr $out/units/netlist_$job.v
YS
done

ls "$out"/units/job_*.ys | xargs -P "$jobs" -I{} timeout "$limit" sh -c 'yosys -q -l "${1%.ys}.log" -s "$1" > /dev/null' _ {}

# -----------------------------------------------------------------------------
# Buffering and static timing
# -----------------------------------------------------------------------------
# A unit on its own is timed against the unit boundary budget
sdc=syn/constraints.sdc
if [ "$top" != pmt_top ]; then
  sdc=syn/unit.sdc
fi

PMT_LEF="$lef $out/units/job_rams.lef" PMT_LIBERTY="$seq_lib$liberty_files $out/units/job_rams.lib" \
  PMT_NETLISTS="$(ls "$out"/units/netlist_*.v)" PMT_TOP=$top PMT_SDC=$sdc PMT_DONT_USE="$dont_use_cells" \
  PMT_OUT="$out/timing_paths.txt" PMT_NETLIST="$out/netlist.v" \
  /usr/bin/time -f "RESOURCES %e s %M KB" timeout "$limit" openroad -no_init -no_splash -exit syn/timing.tcl \
  > "$out/timing.log" 2>&1 ||
  { tail -20 "$out/timing.log" >&2; exit 1; }

python3 syn/synth_report.py "$size" "$top" "$out/memories.json" "$out/units/job_alias.json" \
  "$out/timing.log" "$out"/units/cells_*.json > "$out/report.txt"
