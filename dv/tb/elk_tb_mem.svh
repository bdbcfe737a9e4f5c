class elk_mem;
  bit [511:0] lines[longint unsigned];

  function bit [7:0] read_byte(longint unsigned addr);
    longint unsigned key = addr >> 6;
    if (!lines.exists(key)) return 8'h0;
    return lines[key][8*(addr&63)+:8];
  endfunction

  function void write_byte(longint unsigned addr, bit [7:0] value);
    longint unsigned key = addr >> 6;
    bit [511:0] line;
    line = lines.exists(key) ? lines[key] : '0;
    line[8*(addr&63)+:8] = value;
    lines[key] = line;
  endfunction

  function void read_bytes(longint unsigned addr, int count, ref bit [7:0] data[]);
    data = new[count];
    for (int i = 0; i < count; i++) data[i] = read_byte(addr + i);
  endfunction

  function void write_bytes(longint unsigned addr, bit [7:0] data[]);
    foreach (data[i]) write_byte(addr + i, data[i]);
  endfunction

  function bit [31:0] read_word(longint unsigned addr);
    return {read_byte(addr + 3), read_byte(addr + 2), read_byte(addr + 1), read_byte(addr)};
  endfunction

  function void write_word(longint unsigned addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) write_byte(addr + i, value[8*i+:8]);
  endfunction

  function bit [63:0] read_dword(longint unsigned addr);
    return {read_word(addr + 4), read_word(addr)};
  endfunction

  function void write_dword(longint unsigned addr, bit [63:0] value);
    write_word(addr, value[31:0]);
    write_word(addr + 4, value[63:32]);
  endfunction

  function elk_mem copy();
    elk_mem other = new();
    other.lines = lines;
    return other;
  endfunction

  // Compares two images over every line either holds; returns the mismatching bytes.
  function int compare(elk_mem expected, string label,
                       ref longint unsigned writer[longint unsigned], input int max_report = 8);
    int errors = 0;
    longint unsigned keys[$];
    foreach (lines[key]) keys.push_back(key);
    foreach (expected.lines[key]) if (!lines.exists(key)) keys.push_back(key);
    foreach (keys[i]) begin
      for (int b = 0; b < 64; b++) begin
        longint unsigned addr = (keys[i] << 6) + b;
        bit [7:0] seen = read_byte(addr);
        bit [7:0] want = expected.read_byte(addr);
        if (seen != want) begin
          if (errors < max_report) begin
            string source = "not written by the program";
            if (writer.exists(addr))
              source = $sformatf(
                  "last written by ctx %0d instruction %0d",
                  writer[addr] >> 32,
                  writer[addr] & 32'hffff_ffff
              );
            $display("%s: memory 0x%010h expected %02h seen %02h, %s", label, addr, want, seen,
                     source);
          end
          errors++;
        end
      end
    end
    return errors;
  endfunction
endclass
