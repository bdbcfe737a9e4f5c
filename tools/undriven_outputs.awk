/^ *output / {
  line = $0
  sub(/;.*/, "", line)
  count = split(line, word, " ")
  name = word[count]
  low = 0; high = 0; vector = 0
  if (count == 3 && match(word[2], /^\[[0-9]+:[0-9]+\]$/)) {
    split(substr(word[2], 2, length(word[2]) - 2), range, ":")
    high = range[1] + 0; low = range[2] + 0; vector = 1
  }
  if (low > high) { swap = low; low = high; high = swap }
  outputs[name] = vector
  output_low[name] = low
  output_high[name] = high
  order[++output_count] = name
  next
}
/^ *(input|wire|inout) / { next }
/^module / { in_header = 1 }
in_header { if ($0 ~ /\);/) in_header = 0; next }
{
  line = $0
  gsub(/\\[^ ]+ /, " ", line)
  while (match(line, /[A-Za-z_][A-Za-z0-9_$]*(\[[0-9]+\])?/)) {
    token = substr(line, RSTART, RLENGTH)
    line = substr(line, RSTART + RLENGTH)
    if (index(token, "[")) {
      used[token] = 1
    } else {
      whole[token] = 1
    }
  }
}
END {
  for (k = 1; k <= output_count; k++) {
    name = order[k]
    if (name in whole) continue
    if (!outputs[name]) { print name " -"; continue }
    for (bit = output_low[name]; bit <= output_high[name]; bit++) {
      if (!((name "[" bit "]") in used)) print name " " bit
    }
  }
}
