# Copies module NET_TOP of a netlist as TOP, with the modules below it but without the box
# modules. The layout names each further copy of a module after the module and its instance
# (elk_mac_lane_g_lane_1_u_lane, or \elk_mac_lane_g_lane[1].u_lane escaped), so an instance of
# such a copy of a box is named as the box again. Each box instance of NET_TOP goes to BOX_MAP
# as "INSTANCE COPY BOX".
# usage: NET_TOP=.. TOP=.. BOX_LIST="BOX.." BOX_MAP=FILE awk -f netlist_copy.awk NETLIST NETLIST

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
  box_map = ENVIRON["BOX_MAP"]
  box_count = split(ENVIRON["BOX_LIST"], box, " ")
  printf "" > box_map
}

# MODULES BELOW THE TOP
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

/^module / {
  current = $2
  sub(/\(.*/, "", current)
}
!listed {
  if (current != "") {
    defined[current] = 1
    if (NF >= 3 && $3 ~ /^\(/ && $1 != "module") {
      uses[current, $1] = 1
    }
  }
}

# COPY
listed && (current in kept) {
  line = $0
  if ($1 == "module" && current == net_top) {
    line = "module " top substr(line, length("module " net_top) + 1)
  } else if (NF >= 3 && $3 ~ /^\(/ && (box_name = box_of($1)) != "") {
    if (current == net_top) {
      copy = $1
      sub(/^\\/, "", copy)
      print $2 " " copy " " box_name > box_map
    }
    position = index(line, $1)
    line = substr(line, 1, position - 1) box_name substr(line, position + length($1))
  }
  print line
}

/^endmodule/ { current = "" }
