# Prints "MODULE NAME BIT" (BIT is - for a scalar) for each port bit of the given direction that
# no line of the module's body names. An output so listed has no driver, an input no reader.
# usage: awk -v direction=input|output -v modules="NAME.." -f port_bits.awk NETLIST

BEGIN {
  count = split(modules, wanted, " ")
  for (i = 1; i <= count; i++) {
    selected[wanted[i]] = 1
  }
}

# MODULE HEADER
/^module / {
  current = $2
  sub(/\(.*/, "", current)
  sub(/^\\/, "", current)
  keep = (current in selected)
  in_header = 1
}
!keep { next }
in_header {
  if ($0 ~ /\);/) {
    in_header = 0
  }
  next
}
/^endmodule/ {
  report()
  keep = 0
  next
}

# PORTS
/^ *(input|output|inout) / {
  line = $0
  sub(/;.*/, "", line)
  words = split(line, word, " ")
  if (word[1] != direction) {
    next
  }
  name = word[words]
  low = 0
  high = 0
  vector = 0
  if (words == 3 && match(word[2], /^\[[0-9]+:[0-9]+\]$/)) {
    split(substr(word[2], 2, length(word[2]) - 2), bound, ":")
    high = bound[1] + 0
    low = bound[2] + 0
    vector = 1
  }
  if (low > high) {
    swap = low
    low = high
    high = swap
  }
  port_vector[name] = vector
  port_low[name] = low
  port_high[name] = high
  order[++port_count] = name
  next
}
/^ *wire / { next }

# BODY
# A name without a bit select, or with a part select, counts as naming every bit.
{
  line = $0
  gsub(/\\[^ ]+ /, " ", line)
  while (match(line, /[A-Za-z_][A-Za-z0-9_$]*(\[[0-9]+\])?/)) {
    token = substr(line, RSTART, RLENGTH)
    line = substr(line, RSTART + RLENGTH)
    if (index(token, "[")) {
      named_bit[token] = 1
    } else {
      named[token] = 1
    }
  }
}

function report(   k, name, bit) {
  for (k = 1; k <= port_count; k++) {
    name = order[k]
    if (name in named) {
      continue
    }
    if (!port_vector[name]) {
      print current " " name " -"
      continue
    }
    for (bit = port_low[name]; bit <= port_high[name]; bit++) {
      if (!((name "[" bit "]") in named_bit)) {
        print current " " name " " bit
      }
    }
  }
  delete named
  delete named_bit
  delete order
  delete port_vector
  delete port_low
  delete port_high
  port_count = 0
}
