# Writes a module TOP that holds the design as TOP__core and gives 0 on each listed output bit
# and the core's value on every other.
# usage: awk -v top=TOP -f output_ties.awk OPEN_BITS REFERENCE > WRAPPER

NR == FNR {
  if ($3 == "-") {
    scalar[$2] = 1
  } else {
    open_bit[$2, $3] = 1
  }
  wrapped[$2] = 1
  next
}

/^module / {
  name = $2
  sub(/\(.*/, "", name)
  inside = (name == top)
}
/^endmodule/ { inside = 0 }
inside && /^ *(input|output) / {
  line = $0
  sub(/;.*/, "", line)
  sub(/^ */, "", line)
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
  for (i = 1; i <= port_count; i++) {
    printf "%s%s", ports[i], (i < port_count ? ", " : "")
  }
  print ");"
  for (i = 1; i <= port_count; i++) {
    print "  " declaration[ports[i]]
  }
  for (name in range) {
    print "  wire " range[name] " " name "__core;"
  }
  printf "  %s__core core (", top
  for (i = 1; i <= port_count; i++) {
    name = ports[i]
    printf ".%s(%s%s)%s", name, name, ((name in range) ? "__core" : ""), (i < port_count ? ", " : "")
  }
  print ");"

  # TIES
  for (name in range) {
    if (name in scalar) {
      print "  assign " name " = 1'b0;"
      continue
    }
    split(substr(range[name], 2, length(range[name]) - 2), bound, ":")
    low = bound[2] + 0
    high = bound[1] + 0
    if (low > high) {
      swap = low
      low = high
      high = swap
    }
    for (bit = low; bit <= high; bit++) {
      if ((name, bit) in open_bit) {
        print "  assign " name "[" bit "] = 1'b0;"
      } else {
        print "  assign " name "[" bit "] = " name "__core[" bit "];"
      }
    }
  }
  print "endmodule"
}
