// STORE HISTORY ON THE WRITE CHANNELS
// Holds, for every byte, the values the stores of its context gave it in program order, and
// checks each strobed byte on W against them. A byte may take the value of the store it
// last showed or of a younger one, never an older one.
class elk_write_history;
  virtual elk_tb_if vif;
  longint unsigned cycle;
  bit [7:0] values[longint unsigned][$];
  int shown[longint unsigned];  // index of the store whose value the byte last took on the bus
  longint unsigned lines[$];  // AW addresses waiting for their beats
  int beats[$];
  bit [AXI_DATA_W-1:0] w_data[$];
  bit [AXI_STRB_W-1:0] w_strb[$];
  longint unsigned bytes_checked;
  int reported;
  elk_env env;

  function new(elk_env env);
    this.env = env;
    vif = env.vif;
  endfunction

  // The push is done here, in the class, because Verilator's C++ reaches a queue inside an
  // associative array of another object only for reading.
  function void record(longint unsigned addr, bit [7:0] value);
    values[addr].push_back(value);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) continue;
      if (vif.awvalid && vif.awready) begin
        lines.push_back(vif.awaddr);
        beats.push_back(vif.awlen + 1);
      end
      if (vif.wvalid && vif.wready) begin
        w_data.push_back(vif.wdata);
        w_strb.push_back(vif.wstrb);
      end
      while (lines.size() != 0 && w_data.size() >= beats[0]) begin
        longint unsigned line = lines.pop_front();
        int count = beats.pop_front();
        for (int beat = 0; beat < count; beat++) begin
          bit [AXI_DATA_W-1:0] data = w_data.pop_front();
          bit [AXI_STRB_W-1:0] strb = w_strb.pop_front();
          for (int b = 0; b < AXI_STRB_W; b++)
          if (strb[b]) check_byte(line + beat * AXI_STRB_W + b, data[8*b+:8]);
        end
      end
    end
  endtask

  function void check_byte(longint unsigned addr, bit [7:0] value);
    int from;
    int found = -1;
    bytes_checked++;
    if (!values.exists(addr)) begin
      report($sformatf("byte 0x%010h written with %02h, but no store covers it", addr, value));
      return;
    end
    from = shown.exists(addr) ? shown[addr] : 0;
    for (int j = from; j < values[addr].size(); j++)
    if (values[addr][j] == value) begin
      found = j;
      break;
    end
    if (found < 0) begin
      report($sformatf(
             "byte 0x%010h written with %02h after it showed store %0d of %0d (%02h); stores: %p",
             addr,
             value,
             from,
             values[addr].size(),
             values[addr][from],
             values[addr]
             ));
      return;
    end
    shown[addr] = found;
  endfunction

  function void report(string text);
    if (reported++ < 8) env.fail($sformatf("write history: bus cycle %0d: %s", cycle, text));
    else env.errors++;
  endfunction
endclass

// TWO RINGS OF ONE CONTEXT OVER THE SAME BYTES
class elk_test_two_ring_order extends elk_test;
  elk_write_history history;
  longint unsigned source[NUM_CTX];  // random bytes behind v0 to v31

  function new(elk_env env);
    super.new(env, "two_ring_order");
    history = new(env);
  endfunction

  function void issue_store(int c, bit [63:0] word);
    int ring = word[35:34];
    int count = (word[63:58] == OP_QSCATTER) ? env.model.ctx[c].vl :
        (env.model.ctx[c].vl << word[33:32]);
    longint unsigned base = env.model.ctx[c].ring_base[ring];
    int size = env.model.ctx[c].ring_size[ring];
    int wptr = env.model.ctx[c].ring_wptr[ring];
    if (env.issue(c, word) != TRAP_NONE) begin
      env.fail($sformatf("%s: store %016h of ctx %0d trapped in the model", name, word, c));
      return;
    end
    for (int k = 0; k < count; k++) begin
      longint unsigned addr = base + (wptr + k) % size;
      history.record(addr, env.model.mem.read_byte(addr));
    end
  endfunction

  function void issue_words(int c, bit [63:0] words[$]);
    foreach (words[i])
    if (words[i][63:58] inside {OP_SCATTER, OP_QSCATTER}) issue_store(c, words[i]);
    else if (env.issue(c, words[i]) != TRAP_NONE)
      env.fail($sformatf("%s: word %016h of ctx %0d trapped in the model", name, words[i], c));
  endfunction

  // Memory takes the model's image after each check, so that a byte left wrong is reported once
  // and later stores are judged on their own.
  task check_and_align();
    finish();
    foreach (env.model.mem.lines[key]) env.mem.lines[key] = env.model.mem.lines[key];
  endtask

  // Registers are undefined after reset, so every context loads all of them from random bytes.
  function void load_registers(int c);
    bit [63:0] words[$];
    for (int r = 0; r < NUM_AREGS; r += 4) words.push_back(enc_load(r, 4, source[c] + r * REG_BYTES));
    words.push_back(encode(OP_FENCE));
    issue_words(c, words);
  endfunction

  // DIRECTED CASE
  // S1 and S3 on ring 2 fall into one line, with S2 on ring 1 between them.
  task directed();
    longint unsigned base = 40'h10_0014_0240;
    bit [63:0] words[$];
    words.push_back(enc_cfg_rbase(1, base));
    words.push_back(enc_cfg_rbase(2, base));
    words.push_back(enc_cfg_vl(12, KV_BF16));
    words.push_back(enc_cfg_rsize(2, 4096, 'h30));
    words.push_back(enc_scatter(4, 2, 2));
    words.push_back(enc_cfg_rsize(1, 4096, 'h34));
    words.push_back(enc_scatter(12, 1, 2));
    words.push_back(enc_scatter(20, 2, 2));
    words.push_back(encode(OP_FENCE));
    issue_words(0, words);
    check_and_align();
    $display("%s: directed case done at cycle %0d, %0d bytes checked on W", name, history.cycle,
             history.bytes_checked);
  endtask

  // RANDOM PART
  // Each context writes a window of its own through two to four rings whose ranges overlap.
  // The model runs as the words are built, so ring state is read back from it.
  function void random_program(int c, longint unsigned window);
    int rings = $urandom_range(NUM_RINGS, 2);
    int stores = $urandom_range(24, 8);
    bit [63:0] words[$];
    for (int r = 0; r < rings; r++) begin
      int size = 64 * $urandom_range(8, 1);
      words.push_back(enc_cfg_rbase(r, window + 64 * $urandom_range(3)));
      words.push_back(enc_cfg_rsize(r, size, $urandom_range(size - 1)));
    end
    issue_words(c, words);

    for (int i = 0; i < stores; i++) begin
      int ring = $urandom_range(rings - 1);
      int size = env.model.ctx[c].ring_size[ring];
      int wptr = env.model.ctx[c].ring_wptr[ring];
      int es = $urandom_range(2);
      int vl;
      words.delete();
      if ($urandom_range(3) == 0) begin
        wptr = $urandom_range(size - 1);
        words.push_back(enc_cfg_rsize(ring, size, wptr));
      end
      // A SCATTER pointer must be a multiple of the element size.
      while (wptr % (1 << es) != 0) es--;
      if ($urandom_range(4) == 0) begin
        vl = $urandom_range((REG_BYTES / 2 < size) ? REG_BYTES / 2 : size, 1);
        words.push_back(enc_cfg_vl(vl, KV_BF16));
        words.push_back(enc_qscatter($urandom_range(NUM_AREGS - 1), ring,
                                     $urandom_range(1) ? KV_INT8 : KV_FP8, 16'h3f80));
      end else begin
        vl = $urandom_range(((REG_BYTES < size) ? REG_BYTES : size) >> es, 1);
        words.push_back(enc_cfg_vl(vl, KV_BF16));
        words.push_back(enc_scatter($urandom_range(NUM_AREGS - 1), ring, es));
      end
      issue_words(c, words);
    end
  endfunction

  task random_part(int batches);
    longint unsigned window[NUM_CTX];
    for (int c = 0; c < NUM_CTX; c++) window[c] = ctx_region(c) + 'h50_0000 + 64 * $urandom_range(63);
    for (int batch = 0; batch < batches; batch++) begin
      env.axi.write_latency_min = $urandom_range(10, 2);
      env.axi.write_latency_max = $urandom_range(60, env.axi.write_latency_min);
      for (int c = 0; c < NUM_CTX; c++) random_program(c, window[c]);
      check_and_align();
    end
    $display("%s: %0d random batches done at cycle %0d, %0d bytes checked on W", name, batches,
             history.cycle, history.bytes_checked);
  endtask

  task run();
    fork
      history.run();
    join_none
    env.cmd.gap_pct = 0;
    env.cmd.spacing = 2;
    env.axi.write_latency_min = 2;
    env.axi.write_latency_max = 20;
    for (int c = 0; c < NUM_CTX; c++) begin
      source[c] = ctx_region(c) + 'ha0_0000;
      fill_bytes(source[c], NUM_AREGS * REG_BYTES);
    end
    env.start_model();
    for (int c = 0; c < NUM_CTX; c++) load_registers(c);
    finish();

    directed();
    random_part(24);
    if (history.bytes_checked == 0) env.fail("no store byte reached the write channel");
  endtask
endclass
