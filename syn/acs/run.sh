#!/bin/sh
# Synthesize one recursion unit and time its ACS loop
set -e

top=${ACS_TOP:-ftd_siso_unit}
logmap=${ACS_LOGMAP:-1}
out=${ACS_OUT:-build/siso/acs}
platform=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/lib/NLDM

# Unpack the slow-corner RVT libraries
mkdir -p "$out/lib"
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  gunzip -c "$platform/asap7sc7p5t_$name.lib.gz" >"$out/lib/asap7sc7p5t_$name.lib"
done
cp "$platform/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$out/lib/"

# Both units hold 16 state metrics of 12 bits
metric_bits=192

echo "acs: synthesizing $top (LOGMAP=$logmap)"
export ACS_TOP="$top" ACS_LOGMAP="$logmap" ACS_OUT="$out" ACS_LIB_DIR="$out/lib" \
  ACS_METRIC_BITS="$metric_bits"
TMPDIR=/tmp yosys -q -l "$out/yosys.log" -c syn/acs/synth.tcl
grep -i "chip area\|cells$" "$out/cells.txt" | head -n 3

echo "acs: timing at 3.0 ns"
openroad -no_init -exit syn/acs/sta.tcl | tee "$out/timing.txt"
loop=$(awk '/^acs: loop_slack_ps / {print $3}' "$out/timing.txt")
unit=$(awk '/^acs: unit_slack_ps / {print $3}' "$out/timing.txt")
if [ -z "$loop" ] || [ -z "$unit" ]; then
  echo "acs: FAIL no slack reported"
  exit 1
fi
echo "acs: $top LOGMAP=$logmap ACS loop slack $loop ps, worst slack of the unit $unit ps"
case "$loop$unit" in
  *-*) echo "acs: FAIL negative slack"; exit 1 ;;
esac
echo "acs: PASS"
