#!/usr/bin/env bash
# usage: tools/equiv.sh FILE_LIST NETLIST STAGES_DIR OUT_DIR [TOP[=NETLIST_MODULE] [BOX_MODULE..]]
# EQUIV_RSS_GB, EQUIV_THREADS and EQUIV_WALL_S bound the check, and EQUIV_GUARD is a command
# that the check runs under. EQUIV_RESET names an active-low reset input that both designs
# start under, and EQUIV_CONTROL_RULE=off lets off eqcheck's rule on pulses at clocks and clears. Proves module TOP of NETLIST (or NETLIST_MODULE, a copy of it) equal
# to the RTL of FILE_LIST with eqcheck, the box modules compared at their ports. Only its exit 0
# passes.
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

# NETLIST
# The netlist copy holds TOP and the modules below it, but not the box modules, whose ports
# come from the reference's list of boxes. The layout gives each further copy of a module a
# suffix (_1, _2 ..), so such copies of a box module are named as the box again.
mkdir -p "$out_dir/in/modules"
awk -v dir="$out_dir/in/modules" '
  /^module / { name = $2; sub(/\(.*/, "", name); file = dir "/" name ".v" }
  file != "" { print > file }
  /^endmodule/ { close(file); file = "" }
' "$netlist"
if [ ! -f "$out_dir/in/modules/$net_top.v" ]; then
  echo "FAIL: $(basename "$netlist") has no module $net_top" >&2
  exit 1
fi
box_copies=()
for box in "${boxes[@]}"; do
  rm -f "$out_dir/in/modules/$box.v" "$out_dir/in/modules/$box"_[0-9]*.v
  box_copies+=(-e "s/^\\([[:space:]]*\\)${box}_[0-9][0-9]* /\\1$box /")
done
pending=("$net_top")
kept=()
while [ ${#pending[@]} -gt 0 ]; do
  module=${pending[0]}
  pending=("${pending[@]:1}")
  if [[ " ${kept[*]} " == *" $module "* ]]; then
    continue
  fi
  kept+=("$module")
  for child in $(awk 'NF >= 2 { print $1 }' "$out_dir/in/modules/$module.v" | sort -u); do
    if [ -f "$out_dir/in/modules/$child.v" ]; then
      pending+=("$child")
    fi
  done
done
for module in "${kept[@]}"; do
  cat "$out_dir/in/modules/$module.v"
done | sed -e "s/^module $net_top\\([ (]\\)/module $top\\1/" "${box_copies[@]}" > "$out_dir/in/net.v"
rm -rf "$out_dir/in/modules"
echo "netlist modules: ${kept[*]}"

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
# The wall time and peak resident memory of the check go to usage.txt.
cd "$out_dir"
status=0
${EQUIV_GUARD:-} /usr/bin/time -o usage.txt -f 'wall_s %e peak_kb %M' eqcheck --config job.yaml || status=$?
if [ "$status" -ne 0 ]; then
  echo "FAIL: eqcheck exit $status (0 equal, 1 not equal, 2 no answer, 3 to 5 refused or not run)" >&2
  exit 1
fi
echo "PASS: $net_top of $(basename "$netlist") is equal to the RTL of $top"
