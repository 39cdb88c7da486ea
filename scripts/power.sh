#!/usr/bin/env bash
# Idle against loaded dynamic power of one router: router_level records its ports, the cj_syn_router8
# netlist replays each record in Icarus, and OpenSTA weighs the replay's activity at the typical corner
set -euo pipefail
out=${1:?usage: power.sh build-folder}
export TMPDIR=/tmp
for tool in verilator iverilog vvp sta yosys openroad python3; do
  command -v $tool > /dev/null || { echo "power: $tool not found"; exit 1; }
done
platform=${FLOW_HOME:?power: FLOW_HOME not set}/platforms/asap7
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Netlist, mapped and buffered by the synthesis flow
SYN_TOP=cj_syn_router8 SYN_FILES=syn/slices.f syn/synth.sh "$out/synth" > "$out/synth.log" 2>&1 \
  || { tail -20 "$out/synth.log"; echo "power: synthesis failed"; exit 1; }
netlist=$out/synth/cj_syn_router8.repaired.v
[ -s "$netlist" ] || { echo "power: no netlist"; exit 1; }

# Port records: one window at half load in the steady state, one with every link asleep
scripts/run_tests.sh --build "$out/rtl" dv/router/router_level/test.f
[ -f "$out/rtl/built" ] || { echo "power: router_level did not build, see $out/rtl/build.log"; exit 1; }
declare -A args=(
  [load]="+load=50 +packets=700"
  [idle]="+load=0 +packets=10"
)
for run in load idle; do
  # shellcheck disable=SC2086
  "$out/rtl/obj/sim" +verilator+rand+reset+2 +verilator+seed+1 +scenario=power +idle=16 ${args[$run]} \
    +record="$out/$run.rec" > "$out/$run.rtl.log" 2>&1 || true
  grep -q '^TEST PASSED' "$out/$run.rtl.log" || { echo "power: RTL $run run failed, see $out/$run.rtl.log"; exit 1; }
  grep '^power window' "$out/$run.rtl.log"
done

# Gate-level replay from unknown state
cfg_bits=$(sed -n 's/^ *input \[\([0-9]*\):0\] cfg_i;.*/\1/p' "$netlist" | head -1)
[ -n "$cfg_bits" ] || { echo "power: no cfg_i port in the netlist"; exit 1; }
cells=$(ls "$platform"/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
# shellcheck disable=SC2086
iverilog -g2012 -gno-specify -o "$out/replay.vvp" -DCFG_BITS=$((cfg_bits + 1)) \
  -s cj_replay_tb dv/power/cj_replay_tb.v "$netlist" $cells \
  "$platform/verilog/stdcell/empty.v" -f dv/common/macros/macros.f > "$out/replay.log" 2>&1 \
  || { tail -20 "$out/replay.log"; echo "power: replay bench did not compile"; exit 1; }
for run in load idle; do
  vvp -n "$out/replay.vvp" +record="$out/$run.rec" +vcd="$out/$run.vcd" > "$out/$run.gate.log" 2>&1 || true
  grep -q '^PASS' "$out/$run.gate.log" || { tail -12 "$out/$run.gate.log"; echo "power: $run replay failed"; exit 1; }
done

# Typical-corner Liberty, unpacked for OpenSTA
mkdir -p "$out/lib"
for source in "$platform"/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_TT_nldm_*.lib*; do
  target=$out/lib/$(basename "${source%.gz}")
  if [[ $source == *.gz ]]; then gunzip -c "$source" > "$target"; else cp "$source" "$target"; fi
done
macros=""
for macro in fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64; do
  macros="$macros $platform/lib/NLDM/$macro.lib"
done
for run in load idle; do
  POWER_LIB_DIR=$out/lib POWER_MACRO_LIBS=$macros POWER_NETLIST=$netlist POWER_VCD=$out/$run.vcd \
    sta -no_init -no_splash -exit dv/power/power.tcl > "$out/$run.power.rpt" 2>&1 \
    || { tail -20 "$out/$run.power.rpt"; echo "power: OpenSTA failed on $run"; exit 1; }
done
python3 scripts/power_summary.py "$out/load.power.rpt" "$out/idle.power.rpt"
