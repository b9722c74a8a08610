#!/usr/bin/env bash
# ASAP7 synthesis and timing

set -euo pipefail

out=$SYNTH_DIR
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
start=$SECONDS

# Gather the slow-corner libraries
if [ ! -d "$platform/lib/NLDM" ]; then
  echo "synth: FAILED, no ASAP7 platform at $platform"
  exit 1
fi
mkdir -p "$out/lib"
rm -f "$out"/lib/*.lib "$out"/netlist.v "$out"/stat.txt "$out"/memories.txt "$out"/memory_problems.txt
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  gunzip -c "$platform/lib/NLDM/asap7sc7p5t_$group.lib.gz" >"$out/lib/asap7sc7p5t_$group.lib"
done
cp "$platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/"
cp "$platform"/lib/NLDM/fakeram7_*.lib "$platform"/lib/NLDM/fakeregfile_*.lib "$out/lib/"

# List the sources with the synthesis RAM wrappers
expand() {
  local line
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      "" | "//"* | "#"*) ;;
      "-f "*) expand "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}
expand rtl/sdf.f >"$out/rtl.f"
for model in rtl/common/sdf_ram_sp.sv rtl/common/sdf_ram_1r1w.sv; do
  if ! grep -qx "$model" "$out/rtl.f"; then
    echo "synth: FAILED, $model is not in rtl/sdf.f, so the RAM models cannot be replaced"
    exit 1
  fi
done
{
  grep -vx -e rtl/common/sdf_ram_sp.sv -e rtl/common/sdf_ram_1r1w.sv "$out/rtl.f"
  expand syn/ram_asap7.f
  echo syn/sdf_top_one_branch.sv
} >"$out/sources.f"

# Synthesize at the constrained clock period
SYNTH_PERIOD_PS=$(sed -n 's/^set clock_period \([0-9.]*\)$/\1/p' syn/constraints.sdc)
export SYNTH_PERIOD_PS
echo "synth: Yosys on $SYNTH_TOP at $SYNTH_PERIOD_PS ps, log in $out/yosys.log"
yosys -q -l "$out/yosys.log" -c syn/synth.tcl
echo "synth: Yosys finished after $((SECONDS - start)) s"

# Time the netlist
echo "synth: OpenSTA at the slow corner, log in $out/sta.log"
sta -no_init -exit syn/sta.tcl 2>&1 | tee "$out/sta.log"

# Summarize
echo
echo "synth: memories"
cat "$out/memories.txt"
echo
echo "synth: cells and area"
if grep -q "=== design hierarchy ===" "$out/stat.txt"; then
  sed -n '/=== design hierarchy ===/,$p' "$out/stat.txt" | grep -E "sdf_| cells$|Chip area"
else
  grep -E " cells$|Chip area" "$out/stat.txt"
fi
if [ -s "$out/memory_problems.txt" ]; then
  echo
  echo "synth: arrays the layout flow refuses (over 4,096 bits outside the RAM wrappers)"
  cat "$out/memory_problems.txt"
fi
slack=$(sed -n 's/^worst setup slack \([-0-9.e+]*\).*/\1/p' "$out/sta.log")
echo "synth: finished after $((SECONDS - start)) s"
if [ -z "$slack" ]; then
  echo "synth: FAILED, no setup slack in the timing report"
  exit 1
fi
if awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
  echo "synth: FAILED, worst setup slack $slack ps"
  exit 1
fi
if [ -s "$out/memory_problems.txt" ]; then
  echo "synth: FAILED, $(wc -l <"$out/memory_problems.txt") memory problems, worst setup slack $slack ps"
  exit 1
fi
echo "synth: passed, worst setup slack $slack ps"
