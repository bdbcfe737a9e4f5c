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
# come from the reference's list of boxes. The layout names each further copy of a module after
# the module and its instance (elk_mac_lane_u_lane, or \elk_mac_lane_g_lane[1].u_lane escaped),
# so an instance of such a copy of a box is named as the box again.
NET_TOP=$net_top TOP=$top BOX_LIST="${boxes[*]}" awk '
  function box_of(type,   i, name) {
    sub(/^\\/, "", type)
    for (i = 1; i <= box_count; i++) {
      name = box[i]
      if (type == name || index(type, name "_") == 1) {
        return name
      }
    }
    return ""
  }
  BEGIN {
    net_top = ENVIRON["NET_TOP"]
    top = ENVIRON["TOP"]
    box_count = split(ENVIRON["BOX_LIST"], box, " ")
  }
  FNR == 1 && NR > 1 && !listed {
    listed = 1
    queue[1] = net_top
    queued = 1
    kept[net_top] = 1
    for (head = 1; head <= queued; head++) {
      parent = queue[head]
      for (pair in uses) {
        split(pair, part, SUBSEP)
        if (part[1] == parent && (part[2] in defined) && !(part[2] in kept) && box_of(part[2]) == "") {
          kept[part[2]] = 1
          queue[++queued] = part[2]
        }
      }
    }
  }
  /^module / { name = $2; sub(/\(.*/, "", name); current = name }
  !listed {
    if (current != "") {
      defined[current] = 1
      if (NF >= 3 && $3 ~ /^\(/ && $1 != "module") {
        uses[current, $1] = 1
      }
    }
  }
  listed && (current in kept) {
    line = $0
    if ($1 == "module" && current == net_top) {
      line = "module " top substr(line, length("module " net_top) + 1)
    } else if (NF >= 3 && $3 ~ /^\(/ && (box_name = box_of($1)) != "") {
      position = index(line, $1)
      line = substr(line, 1, position - 1) box_name substr(line, position + length($1))
    }
    print line
  }
  /^endmodule/ { current = "" }
' "$netlist" "$netlist" > "$out_dir/in/net.v"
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

# OUTPUTS THAT THE ROUTER LEFT UNDRIVEN
# The router removes the logic of output bits that the parent leaves open, and eqcheck refuses
# an undriven output that it compares. Both designs are then wrapped, and the wrapper ties those
# bits to 0 in both, so that every other bit is still compared. Whether the parent reads them is
# left to the proof of the parent, with this module as a box.
awk -f "$(dirname "$0")/undriven_outputs.awk" "$out_dir/in/net.v" > "$out_dir/undriven.txt"
if [ -s "$out_dir/undriven.txt" ]; then
  echo "outputs without a driver in the netlist, tied to 0 in both designs:"
  awk '{ print $1 }' "$out_dir/undriven.txt" | uniq -c
  awk -v top="$top" -v zero="1'b0" '
    NR == FNR { if ($2 == "-") { scalar[$1] = 1 } else { open_bit[$1, $2] = 1 }; wrapped[$1] = 1; next }
    /^ *(input|output) / {
      line = $0
      sub(/;.*/, "", line)
      count = split(line, word, " ")
      name = word[count]
      ports[++port_count] = name
      declaration[name] = line ";"
      if (word[1] == "output" && (name in wrapped)) {
        range[name] = (count == 3) ? word[2] : ""
      }
    }
    END {
      printf "module %s(", top
      for (i = 1; i <= port_count; i++) printf "%s%s", ports[i], (i < port_count ? ", " : "")
      print ");"
      for (i = 1; i <= port_count; i++) print "  " declaration[ports[i]]
      for (name in range) print "  wire " range[name] " " name "__core;"
      printf "  %s__core core (", top
      for (i = 1; i <= port_count; i++) {
        name = ports[i]
        printf ".%s(%s%s)%s", name, name, ((name in range) ? "__core" : ""), (i < port_count ? ", " : "")
      }
      print ");"
      for (name in range) {
        if (name in scalar) { print "  assign " name " = " zero ";"; continue }
        split(substr(range[name], 2, length(range[name]) - 2), bound, ":")
        low = bound[2] + 0; high = bound[1] + 0
        if (low > high) { swap = low; low = high; high = swap }
        for (bit = low; bit <= high; bit++) {
          if ((name, bit) in open_bit) print "  assign " name "[" bit "] = " zero ";"
          else print "  assign " name "[" bit "] = " name "__core[" bit "];"
        }
      }
      print "endmodule"
    }
  ' "$out_dir/undriven.txt" "$out_dir/in/ref.v" > "$out_dir/in/wrapper.v"
  sed -i "s/^module $top\([ (]\)/module ${top}__core\1/" "$out_dir/in/ref.v" "$out_dir/in/net.v"
  cat "$out_dir/in/wrapper.v" >> "$out_dir/in/ref.v"
  cat "$out_dir/in/wrapper.v" >> "$out_dir/in/net.v"
fi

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
