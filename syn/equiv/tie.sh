#!/usr/bin/env bash
# Ties open box inputs and open outputs to 0 in both designs of an equivalence check.
# usage: syn/equiv/tie.sh TOP NETLIST BOX_MAP BOX_PORTS REFERENCE NETLIST_COPY
set -euo pipefail
top=$1
netlist=$2
box_map=$3
box_ports=$4
reference=$5
netlist_copy=$6
here=$(dirname "$0")
work=$(dirname "$netlist_copy")

# BOX INPUTS THAT THE BOX DOES NOT READ
# The router removes the driver of a box input that the box's own netlist module does not read,
# and the checker refuses the undriven net. Each box instance of TOP therefore sees 0 in both
# designs on the input bits that its own module of NETLIST names nowhere. An undriven input that
# the box reads stays as it is, so the checker refuses it.
copies=$(awk '{ print $2 }' "$box_map" | sort -u | tr '\n' ' ')
awk -v direction=input -v modules="$copies" -f "$here/port_bits.awk" "$netlist" > "$work/unread.txt"
RENAMES=$work/box_ties.txt awk -f "$here/box_ties.awk" "$work/unread.txt" "$box_map" "$box_ports" \
  > "$work/box_ties.v"
if [ -s "$work/box_ties.txt" ]; then
  echo "box inputs that the box's own netlist does not read, tied to 0 in both designs:"
  awk '{ print $1, $2 }' "$work/unread.txt" | uniq -c
  awk '{ print "  " $1 " as " $2 }' "$work/box_ties.txt"
  for design in "$reference" "$netlist_copy"; do
    awk -v top="$top" '
      NR == FNR { wrapper[$1] = $2; next }
      /^module / { name = $2; sub(/\(.*/, "", name); inside = (name == top) }
      inside && NF >= 3 && $3 ~ /^\(/ && ($2 in wrapper) {
        position = index($0, $1)
        $0 = substr($0, 1, position - 1) wrapper[$2] substr($0, position + length($1))
      }
      { print }
    ' "$work/box_ties.txt" "$design" > "$design.tied"
    cat "$work/box_ties.v" >> "$design.tied"
    mv "$design.tied" "$design"
  done
fi

# OUTPUTS WITHOUT A DRIVER
# The router removes the logic of output bits that the parent leaves open, and the checker
# refuses an undriven output that it compares. Both designs are then wrapped, and the wrapper
# ties those bits to 0 in both, so that every other bit is still compared. Whether the parent
# reads them is left to the proof of the parent, with this module as a box.
awk -v direction=output -v modules="$top" -f "$here/port_bits.awk" "$netlist_copy" > "$work/undriven.txt"
if [ -s "$work/undriven.txt" ]; then
  echo "outputs without a driver in the netlist, tied to 0 in both designs:"
  awk '{ print $2 }' "$work/undriven.txt" | uniq -c
  awk -v top="$top" -f "$here/output_ties.awk" "$work/undriven.txt" "$reference" > "$work/output_ties.v"
  sed -i "s/^module $top\([ (]\)/module ${top}__core\1/" "$reference" "$netlist_copy"
  cat "$work/output_ties.v" >> "$reference"
  cat "$work/output_ties.v" >> "$netlist_copy"
fi
