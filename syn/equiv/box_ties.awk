# Writes a wrapper module for each box instance with inputs to tie, in which the box sees 0 on the
# input bits that its own netlist module does not read. Instances with the same ties share one
# wrapper, and each instance goes to RENAMES as "INSTANCE WRAPPER BOX".
# usage: RENAMES=FILE awk -f box_ties.awk UNREAD_BITS BOX_MAP BOX_PORTS > WRAPPERS

BEGIN {
  renames = ENVIRON["RENAMES"]
  printf "" > renames
}

# UNREAD INPUT BITS, BY COPY
FILENAME == ARGV[1] {
  tied[$1, $2, $3] = 1
  tied_copy[$1] = 1
  next
}

# BOX INSTANCES
FILENAME == ARGV[2] {
  if ($2 in tied_copy) {
    instance[++instance_count] = $1
    instance_copy[instance_count] = $2
    instance_box[instance_count] = $3
  }
  next
}

# BOX PORTS
/^module / {
  box = $2
  sub(/\(.*/, "", box)
  next
}
/^ *(input|output|inout) / {
  line = $0
  sub(/;.*/, "", line)
  sub(/^ */, "", line)
  words = split(line, word, " ")
  name = word[words]
  port_count[box]++
  port[box, port_count[box]] = name
  declaration[box, port_count[box]] = line ";"
  port_range[box, name] = (words == 3) ? word[2] : ""
  port_input[box, name] = (word[1] == "input")
}

END {
  for (i = 1; i <= instance_count; i++) {
    box = instance_box[i]
    copy = instance_copy[i]
    connections = ""
    for (k = 1; k <= port_count[box]; k++) {
      name = port[box, k]
      connections = connections (k > 1 ? ", " : "") "." name "(" tied_expression(box, copy, name) ")"
    }
    key = box SUBSEP connections
    if (!(key in wrapper)) {
      wrapper[key] = box "__tie" (++wrapper_count)
      print "module " wrapper[key] "(" port_list(box) ");"
      for (k = 1; k <= port_count[box]; k++) {
        print "  " declaration[box, k]
      }
      print "  " box " core (" connections ");"
      print "endmodule"
    }
    print instance[i] " " wrapper[key] " " box > renames
  }
}

function port_list(box,   k, list) {
  list = ""
  for (k = 1; k <= port_count[box]; k++) {
    list = list (k > 1 ? ", " : "") port[box, k]
  }
  return list
}

# The port itself, or a concatenation from the first bit of its range to the last with 1'b0 in
# place of each unread bit.
function tied_expression(box, copy, name,   range, bound, first, last, step, bit, list, any) {
  if (!port_input[box, name]) {
    return name
  }
  range = port_range[box, name]
  if (range == "") {
    return ((copy, name, "-") in tied) ? "1'b0" : name
  }
  split(substr(range, 2, length(range) - 2), bound, ":")
  first = bound[1] + 0
  last = bound[2] + 0
  step = (first >= last) ? -1 : 1
  list = ""
  any = 0
  for (bit = first; ; bit += step) {
    if ((copy, name, bit) in tied) {
      list = list (list == "" ? "" : ", ") "1'b0"
      any = 1
    } else {
      list = list (list == "" ? "" : ", ") name "[" bit "]"
    }
    if (bit == last) {
      break
    }
  }
  return any ? "{" list "}" : name
}
