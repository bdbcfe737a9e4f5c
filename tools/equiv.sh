#!/usr/bin/env bash
set -euo pipefail
file_list=$1
netlist=$2
stages=$3
out_dir=$4
top=${5:-elk_vpu}
boxes=("${@:6}")
net_top=${top#*=}
top=${top%%=*}
platform=$FLOW_HOME/platforms/asap7
prepare=$(realpath "$(dirname "$0")/../syn/equiv")

for input in "$file_list" "$netlist" "$stages"; do
  if [ ! -e "$input" ]; then
    echo "FAIL: $input is missing" >&2
    exit 1
  fi
done

# INPUTS
# eqcheck refuses inputs in its working folder and paths through symbolic links, so the inputs
# are copied one folder below a real working folder.
rm -rf "$out_dir"
mkdir -p "$out_dir/in/lib"
out_dir=$(realpath "$out_dir")
cp -r "$stages" "$out_dir/in/stages"
for lib in "$platform"/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz; do
  gunzip -c "$lib" > "$out_dir/in/lib/$(basename "$lib" .gz)"
done
cp "$platform"/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib "$out_dir/in/lib/"
for macro in fakeregfile_64x64 fakeregfile_128x64 fakeram7_256x256; do
  cp "$platform/lib/NLDM/$macro.lib" "$out_dir/in/lib/"
done

NET_TOP=$net_top TOP=$top BOX_LIST="${boxes[*]}" BOX_MAP=$out_dir/box_map.txt \
  awk -f "$prepare/netlist_copy.awk" "$netlist" "$netlist" > "$out_dir/in/net.v"
if ! grep -q "^module $top[ (]" "$out_dir/in/net.v"; then
  echo "FAIL: $(basename "$netlist") has no module $net_top" >&2
  exit 1
fi
echo "netlist modules: $(grep -c '^module ' "$out_dir/in/net.v")"

# REFERENCE
# The RTL is read as synthesis reads it, with the macros, the clock gate cell and the box modules
# as boxes.
lib_options=()
for lib in "$out_dir"/in/lib/*.lib; do
  lib_options+=(--lib "$lib")
done
box_options=()
for box in "${boxes[@]}"; do
  box_options+=(--blackbox "$box")
done
gatesyn ref --top "$top" -o "$out_dir/in/ref.v" --findings "$out_dir/findings.txt" \
  "${lib_options[@]}" "${box_options[@]}" -D ELK_ASAP7_MACROS -D ELK_ASAP7_CELLS -f "$file_list"

"$prepare/tie.sh" "$top" "$netlist" "$out_dir/box_map.txt" "$out_dir/in/ref.v.boxes" \
  "$out_dir/in/ref.v" "$out_dir/in/net.v"

# UNKNOWN VALUES
# A read past the end of an array whose size is not a power of two is x in the reference (gatesyn's
# SV-276), and the netlist may give any value there. Such an x is taken as a don't-care, and the
# findings that name one are printed with the result.
golden_x=free
if grep -q '^x ' "$out_dir/findings.txt"; then
  golden_x=dont_care
  echo "golden_x: dont_care, for these unknown values of the reference:"
  grep '^x ' "$out_dir/findings.txt"
fi

# JOB
libs=$(cd "$out_dir" && ls in/lib/*.lib | sed "s/.*/'&'/" | paste -sd, -)
cat > "$out_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: ${EQUIV_WALL_S:-5400}
budget_rss_gb: ${EQUIV_RSS_GB:-12}
threads: ${EQUIV_THREADS:-4}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
if [ -n "${EQUIV_RESET:-}" ]; then
  printf 'reset: {%s: 0}\nreset_cycles: 2\n' "$EQUIV_RESET" >> "$out_dir/job.yaml"
fi
if [ "${EQUIV_CONTROL_RULE:-on}" = off ]; then
  echo 'control_rule: off' >> "$out_dir/job.yaml"
fi

# CHECK
# The wall time and peak resident memory of the check go to usage.txt. A pass needs exit 0 and a
# report whose verdict and exit code agree with it.
cd "$out_dir"
status=0
${EQUIV_GUARD:-} /usr/bin/time -o usage.txt -f 'wall_s %e peak_kb %M' eqcheck --config job.yaml || status=$?
if [ "$status" -ne 0 ]; then
  echo "FAIL: eqcheck exit $status (0 equal, 1 not equal, 2 no answer, 3 to 5 refused or not run)" >&2
  exit 1
fi
verdict=$(grep -o '"verdict": *"[A-Z_ ]*"' report.json 2>/dev/null | cut -d'"' -f4 || true)
report_exit=$(grep -o '"exit_code": *[0-9]*' report.json 2>/dev/null | grep -o '[0-9]*$' || true)
if [ "$verdict" != EQUIVALENT ] || [ "$report_exit" != 0 ]; then
  echo "FAIL: eqcheck exit 0, but report.json gives verdict '${verdict}' and exit code '${report_exit}'" >&2
  exit 1
fi
echo "PASS: $net_top of $(basename "$netlist") is equal to the RTL of $top"
