// QUANTIZE ON WRITE
class elk_test_qscatter extends elk_test_directed;
  localparam bf16_t ONE = 16'h3f80;
  int steps   = 7;
  int prefill = 12;
  int rounds  = 48;

  function new(elk_env env, string name);
    super.new(env, name);
    void'($value$plusargs("steps=%d", steps));
    void'($value$plusargs("prefill=%d", prefill));
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  // DATA
  // Writes memory on both sides once the model has its image.
  function void poke_bf16(longint unsigned addr, bf16_t values[]);
    foreach (values[e])
    for (int b = 0; b < 2; b++) begin
      env.mem.write_byte(addr + 2 * e + b, values[e][8*b+:8]);
      if (env.model != null) env.model.mem.write_byte(addr + 2 * e + b, values[e][8*b+:8]);
    end
  endfunction

  static function real gaussian();
    real u1 = (real'($urandom_range(32'hffff_fffe)) + 1.0) / 4294967296.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  static function bf16_t to_bf16(real value);
    return f32_to_bf16(real_to_f32(value));
  endfunction

  static function real bf16_real(bf16_t value);
    return f32_to_real(bf16_to_f32(value));
  endfunction

  // A register of moderate values that never saturate, with the given elements first.
  static function void register_of(bf16_t first[$], ref bf16_t values[]);
    values = new[REG_BYTES / 2];
    foreach (values[e]) values[e] = (e < first.size()) ? first[e] : to_bf16(random_real(-1.5, 1.5));
  endfunction

  // DECODE LOOP
  // Every token of the sequence is written by QSCATTER from BF16 in memory: a prefill of
  // several tokens, then one token a step, each step followed by attention over every token
  // written so far. Rings 1 and 2 run over the K and V slots of the token's page.
  elk_attn kernels[NUM_CTX];
  bf16_t source[NUM_CTX][][2][];  // unquantized K and V by token
  bf16_t multiplier[NUM_CTX][][2];  // qm by page
  longint unsigned source_base[NUM_CTX];

  function void build_tokens(int c, int fmt, int total);
    elk_attn kernel = kernels[c];
    bf16_t query[];
    source[c] = new[total];
    for (int t = 0; t < total; t++)
    for (int kv = 0; kv < 2; kv++) begin
      source[c][t][kv] = new[HEAD_DIM];
      for (int d = 0; d < HEAD_DIM; d++) source[c][t][kv][d] = to_bf16(gaussian());
    end

    // Page scales of the largest magnitude over 127, and qm their inverse
    multiplier[c] = new[kernel.blocks()];
    for (int b = 0; b < kernel.blocks(); b++) begin
      elk_bt_entry_t entry = env.mem.read_dword(kernel.bt_base + 8 * b);
      for (int kv = 0; kv < 2; kv++) begin
        real   largest = 0.0;
        bf16_t scale;
        for (int t = 16 * b; t < 16 * b + 16 && t < total; t++)
        for (int d = 0; d < HEAD_DIM; d++) begin
          real value = bf16_real(source[c][t][kv][d]);
          if (value > largest) largest = value;
          if (-value > largest) largest = -value;
        end
        scale = (fmt == KV_INT8) ? to_bf16(largest / 127.0) : ONE;
        multiplier[c][b][kv] = (fmt == KV_INT8) ? to_bf16(1.0 / bf16_real(scale)) : ONE;
        if (kv) entry.v_scale = scale;
        else entry.k_scale = scale;
      end
      env.mem.write_dword(kernel.bt_base + 8 * b, entry);
    end

    // Staged tokens and a query of unit variance
    source_base[c] = kernel.region + 'h50_0000;
    for (int t = 0; t < total; t++)
    for (int kv = 0; kv < 2; kv++) poke_bf16(source_base[c] + 512 * t + 256 * kv, source[c][t][kv]);
    query = new[HEAD_DIM * QHEADS];
    foreach (query[e]) query[e] = to_bf16(gaussian());
    poke_bf16(kernel.q_addr, query);
  endfunction

  function void write_token(int c, int t, int fmt, bit first, ref bit [63:0] words[$]);
    elk_attn kernel = kernels[c];
    int parts = 256 / REG_BYTES;
    words.push_back(enc_cfg_vl(REG_BYTES / 2, fmt));
    for (int kv = 0; kv < 2; kv++) begin
      longint unsigned slot = kernel.token_addr(t, kv);
      if (first || t % 16 == 0) begin
        words.push_back(enc_cfg_rbase(1 + kv, slot - 128 * (t % 16)));
        words.push_back(enc_cfg_rsize(1 + kv, 2048, 128 * (t % 16)));
      end
      words.push_back(enc_load(0, parts, source_base[c] + 512 * t + 256 * kv));
      for (int r = 0; r < parts; r++)
      words.push_back(enc_qscatter(r, 1 + kv, fmt, multiplier[c][t/16][kv]));
    end
  endfunction

  // One file per context and step, in the form of the attention dumps, with the unquantized
  // tokens in place of the stored ones. The model's output goes to a file of its own.
  function void dump_step(int c, int step, int tokens, elk_mem out, string suffix);
    elk_attn kernel = kernels[c];
    string path = $sformatf("%s/%s_ctx%0d_step%0d%s.txt", env.outdir, name, c, step, suffix);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      env.fail($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(fd, "qattn %0d %0d %0d", c, kernel.fmt, tokens);
    for (int e = 0; e < HEAD_DIM * QHEADS; e++)
    $fdisplay(
        fd,
        "q %04h",
        {
          env.mem.read_byte(kernel.q_addr + 2 * e + 1), env.mem.read_byte(kernel.q_addr + 2 * e)
        }
    );
    for (int t = 0; t < tokens; t++)
    for (int kv = 0; kv < 2; kv++) begin
      string line = $sformatf("%s 3f80", kv ? "v" : "k");
      for (int d = 0; d < HEAD_DIM; d++) line = {line, $sformatf(" %04h", source[c][t][kv][d])};
      $fdisplay(fd, "%s", line);
    end
    for (int e = 0; e < HEAD_DIM * QHEADS; e++) begin
      bit [31:0] value;
      for (int b = 0; b < 4; b++)
      value[8*b+:8] =
          out.read_byte(kernel.out_base + (kernel.out_wptr + 4 * e + b) % kernel.out_size);
      $fdisplay(fd, "o %08h", value);
    end
    $fclose(fd);
  endfunction

  task decode_loop(int fmt);
    int total = prefill + steps;
    for (int c = 0; c < NUM_CTX; c++) begin
      kernels[c] = new(c, fmt, total);
      kernels[c].build_memory(env.mem);
      kernels[c].out_size = 4096 * steps;
      kernels[c].out_wptr = 0;
      build_tokens(c, fmt, total);
    end
    env.start_model();

    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      elk_attn kernel = kernels[c];
      for (int t = 0; t < prefill; t++) write_token(c, t, fmt, t == 0, words);
      for (int step = 0; step < steps; step++) begin
        write_token(c, prefill + step, fmt, 0, words);
        kernel.ntokens  = prefill + step + 1;
        kernel.out_wptr = 4096 * step;
        kernel.build_program();
        foreach (kernel.words[i]) words.push_back(kernel.words[i]);
      end
      env.issue_all(c, words);
      $display("%s: ctx %0d, %0d tokens prefilled and %0d steps, %0d words", name, c, prefill,
               steps, words.size());
    end
    finish();
    expect_no_trap();

    for (int c = 0; c < NUM_CTX; c++)
      for (int step = 0; step < steps; step++) begin
        kernels[c].out_wptr = 4096 * step;
        dump_step(c, step, prefill + step + 1, env.mem, "");
        dump_step(c, step, prefill + step + 1, env.model.mem, "_model");
      end
    $display("%s: CNT_QSAT of the model %0d", name, env.model.qsat);
  endtask

  // FLUSH OF A HALF-PACKED QSCATTER
  // Context 0 has a gather whose walk answers late with an invalid entry, then QSCATTERs of a
  // register group that a load fills. The load's latency moves by one cycle a round across
  // the walk's, so that the flush meets the converter at every point of the QSCATTERs. Context
  // 1's QSCATTERs wait on a load that returns just before, just after or well after the walk,
  // and take the store-data entries that the flush frees.
  task flush_half_packed();
    localparam int WALK_LATENCY = 700;
    int follow[4] = '{2, -10, 10, 200};  // context 1's load against the walk
    elk_attn kernel[2];
    int contexts = (NUM_CTX < 2) ? NUM_CTX : 2;
    int fault_block = 2;
    longint unsigned table_line;
    int earliest = 0;  // interrupt less the load's last beat, over the rounds
    int latest = 0;
    for (int c = 0; c < contexts; c++) begin
      bit [63:0] words[$];
      kernel[c] = new(c, KV_INT8, 64);
      kernel[c].build_memory(env.mem);
      prepare(kernel[c], c + 1);
      words.push_back(enc_cfg_rbase(2, kernel[c].region + 'hc0_0000));
      words.push_back(enc_cfg_rsize(2, 1 << 16, 0));
      env.issue_all(c, words);
    end
    finish();
    env.poke_dword(kernel[0].bt_base + 8 * fault_block, kernel[0].bt_entry(fault_block, 0));
    table_line = (kernel[0].bt_base + 8 * fault_block) & ~longint'(63);
    env.axi.add_slow_region(table_line, table_line + 64, WALK_LATENCY);

    for (int round = 0; round < rounds; round++) begin
      bit [63:0] words[$];
      elk_port_event found[$];
      longint unsigned start = log.cycle;
      longint unsigned irq_cycle;
      longint unsigned beat_cycle = 0;
      int offset = round - rounds + 8;
      int vl = (round % 4 == 3) ? REG_BYTES / 2 - GROUP_BYTES / 4 - 3 : REG_BYTES / 2;
      longint unsigned line[2];
      for (int c = 0; c < contexts; c++) begin
        line[c] = kernel[c].region + 'hb0_0000 + 'h1000 * round;
        fill_saturating(line[c], 4);
      end
      env.axi.add_slow_region(line[0], line[0] + 4 * REG_BYTES, WALK_LATENCY + offset);
      if (contexts > 1)
        env.axi.add_slow_region(line[1], line[1] + 4 * REG_BYTES, WALK_LATENCY + follow[round%4]);
      env.apb.write(APB_XLATE_INV, kernel[0].seq_id);

      words.push_back(enc_cfg_vl(vl, KV_INT8));
      words.push_back(kernel[0].gather(16, 0, 16 * fault_block + round % 16, 1));
      words.push_back(enc_load(0, 4, line[0]));
      for (int r = 0; r < 4; r++)
      words.push_back(enc_qscatter(r, 2, (r % 2) ? KV_FP8 : KV_INT8, (r < 2) ? ONE : 16'h4000));
      words.push_back(encode(OP_FENCE));
      env.issue_all(0, words);

      if (contexts > 1) begin
        words.delete();
        words.push_back(enc_cfg_vl(vl, KV_INT8));
        words.push_back(enc_load(0, 4, line[1]));
        for (int i = 0; i < 12; i++)
        words.push_back(enc_qscatter(i % 4, 2, (i % 3) ? KV_INT8 : KV_FP8, ONE));
        for (int i = 0; i < 8; i++)
        words.push_back(enc_qscatter(4 + i, 2, (i % 2) ? KV_FP8 : KV_INT8, 16'h42fe));
        words.push_back(encode(OP_FENCE));
        env.issue_all(1, words);
      end

      wait_irq(20000);
      irq_cycle = log.cycle;
      finish();
      if (env.model.ctx[0].trap.cause != TRAP_BT_FAULT)
        env.fail($sformatf(
                 "%s: round %0d, model record %s", name, round, env.model.ctx[0].trap.show()));
      log.reads_over(line[0], line[0] + 4 * REG_BYTES, start, found);
      foreach (found[i]) if (found[i].done_cycle > beat_cycle) beat_cycle = found[i].done_cycle;
      $display(
          "%s: round %0d, load of context 0 at %0d cycles against the walk's %0d, last beat at cycle %0d, interrupt at %0d",
          name, round, WALK_LATENCY + offset, WALK_LATENCY, beat_cycle, irq_cycle);
      if (beat_cycle != 0) begin
        int distance = int'(irq_cycle) - int'(beat_cycle);
        if (round == 0 || distance < earliest) earliest = distance;
        if (round == 0 || distance > latest) latest = distance;
      end
      env.resume(0);
      env.axi.slow_regions.pop_back();
      if (contexts > 1) env.axi.slow_regions.pop_back();
    end

    // The sweep must take the interrupt from before the load's data to after it
    $display("%s: interrupt from %0d to %0d cycles after the load's last beat", name, earliest,
             latest);
    if (earliest >= 0 || latest <= 0)
      env.fail($sformatf(
               "%s: the interrupt never crossed the load's last beat (%0d to %0d cycles)",
               name,
               earliest,
               latest
               ));
  endtask

  // Lines of BF16 elements for a load of n registers, some of them saturating.
  function void fill_saturating(longint unsigned addr, int n);
    bf16_t specials[8] = '{
        16'h42ff,
        16'h43e9,
        16'h7f80,
        16'hffc0,
        16'h4300,
        16'hc2ff,
        16'h0000,
        16'h42fe
    };
    bf16_t values[] = new[n * REG_BYTES / 2];
    foreach (values[e])
    values[e] = ($urandom_range(7) == 0) ? specials[$urandom_range(7)] :
        to_bf16(random_real(-100.0, 100.0));
    poke_bf16(addr, values);
  endfunction

  // SATURATION COUNTER
  // Each case loads one register, quantizes it and reads CNT_QSAT against the model.
  task count_case(string label, int fmt, bf16_t qm, bf16_t first[$], int vl);
    bf16_t values[];
    bit [63:0] words[$];
    longint unsigned start_count = env.model.qsat;
    longint unsigned count;
    longint unsigned addr = kernels[0].region + 'hb0_0000;
    register_of(first, values);
    poke_bf16(addr, values);
    words.push_back(enc_cfg_vl(vl, KV_INT8));
    words.push_back(enc_load(0, 1, addr));
    words.push_back(enc_qscatter(0, 1, fmt, qm));
    env.issue_all(0, words);
    finish();
    env.apb.read64(APB_CNT_QSAT, count);
    $display("%s: %s, %0d elements, CNT_QSAT %0d (+%0d), model %0d", name, label, vl, count,
             env.model.qsat - start_count, env.model.qsat);
  endtask

  // The special-case table, grouped by multiplier, and random registers of moderate values go
  // through the design in both formats, and memory is compared with the model.
  task conversion_sweep();
    bf16_t sources[$];
    bf16_t multipliers[$];
    bf16_t groups[bf16_t][$];
    bf16_t scales[4] = '{
        ONE,
        16'h3e00,
        to_bf16(random_real(0.5, 2.0)),
        to_bf16(random_real(32.0, 128.0))
    };
    bit [63:0] words[$];
    longint unsigned addr = kernels[0].region + 'hb1_0000;
    int loads = 0;
    read_quant_cases(sources, multipliers);
    foreach (sources[i]) groups[multipliers[i]].push_back(sources[i]);
    foreach (groups[qm])
      for (int first = 0; first < groups[qm].size(); first += REG_BYTES / 2) begin
        int last = (first + REG_BYTES / 2 < groups[qm].size()) ? first + REG_BYTES / 2 - 1 :
          groups[qm].size() - 1;
        bf16_t chunk[$] = groups[qm][first:last];
        bf16_t values[];
        register_of(chunk, values);
        poke_bf16(addr + REG_BYTES * loads, values);
        words.push_back(enc_cfg_vl(chunk.size(), KV_INT8));
        words.push_back(enc_load(0, 1, addr + REG_BYTES * loads));
        words.push_back(enc_qscatter(0, 1, KV_INT8, qm));
        words.push_back(enc_qscatter(0, 1, KV_FP8, qm));
        loads++;
      end

    words.push_back(enc_cfg_vl(REG_BYTES / 2, KV_INT8));
    for (int i = 0; i < 24; i++) begin
      bf16_t values[] = new[REG_BYTES / 2];
      foreach (values[e]) values[e] = {1'($urandom), 8'($urandom_range(136, 112)), 7'($urandom)};
      poke_bf16(addr + REG_BYTES * loads, values);
      words.push_back(enc_load(1, 1, addr + REG_BYTES * loads));
      words.push_back(enc_qscatter(1, 1, KV_INT8, scales[i%4]));
      words.push_back(enc_qscatter(1, 1, KV_FP8, scales[i%4]));
      loads++;
    end
    env.issue_all(0, words);
    finish();
    $display("%s: %0d registers of special and random values in both formats, model CNT_QSAT %0d",
             name, loads, env.model.qsat);
  endtask

  task saturation();
    bf16_t int8_edges[$] = '{
        16'h42fe,
        16'hc2fe,
        16'h42fd,
        16'hc2fd,
        16'h42ff,
        16'hc2ff,
        16'h4300,
        16'h447a,
        16'h7fc0,
        16'hffc0,
        16'h7f80,
        16'hff80,
        16'h0000,
        16'h8001,
        16'h4020,
        16'h4030
    };
    bf16_t fp8_edges[$] = '{
        16'h43e0,
        16'hc3e0,
        16'h43e8,
        16'hc3e8,
        16'h43e9,
        16'hc3e9,
        16'h43ec,
        16'h43f0,
        16'h7149,
        16'h7fc0,
        16'h7f80,
        16'hff80,
        16'h3a80,
        16'h3ac0,
        16'h8000,
        16'h0001
    };
    bf16_t halves[$] = '{16'h427e, 16'h427f, 16'hc27f, 16'h4280};  // 63.5, 63.75, -63.75, 64
    bf16_t beyond[$];
    bf16_t infinities[$] = '{16'h7f80, 16'h0000, 16'h3f80};
    bit [63:0] words[$];
    longint unsigned count;
    elk_attn kernel = new(0, KV_INT8, 64);
    int fault_block = 3;
    longint unsigned table_line;
    kernels[0] = kernel;
    kernel.build_memory(env.mem);
    prepare(kernel, 1);
    words.push_back(enc_cfg_rbase(1, kernel.region + 'hc0_0000));
    words.push_back(enc_cfg_rsize(1, 1 << 16, 0));
    env.issue_all(0, words);
    finish();

    // Exact limits, ties and the special products
    count_case("INT8 edges", KV_INT8, ONE, int8_edges, int8_edges.size());
    count_case("E4M3 edges", KV_FP8, ONE, fp8_edges, fp8_edges.size());
    count_case("INT8 halves times 2", KV_INT8, 16'h4000, halves, halves.size());
    count_case("E4M3 times infinity", KV_FP8, 16'h7f80, infinities, infinities.size());
    count_case("INT8 times NaN", KV_INT8, 16'hff81, infinities, infinities.size());
    count_case("E4M3 times zero", KV_FP8, 16'h0000, infinities, infinities.size());

    conversion_sweep();

    // Saturating elements past vl count nothing
    for (int e = 0; e < 8; e++) beyond.push_back(16'h3f80);
    for (int e = 0; e < 8; e++) beyond.push_back(16'h7f80);
    count_case("INT8 with saturating elements past vl", KV_INT8, ONE, beyond, 8);
    count_case("whole register, all saturating", KV_FP8, 16'h7f00, beyond, REG_BYTES / 2);

    // A QSCATTER behind a gather that faults late must count nothing, and counts once when
    // it runs again after RESUME.
    env.poke_dword(kernel.bt_base + 8 * fault_block, kernel.bt_entry(fault_block, 0));
    table_line = (kernel.bt_base + 8 * fault_block) & ~longint'(63);
    env.axi.add_slow_region(table_line, table_line + 64, 1500);
    env.apb.write(APB_XLATE_INV, kernel.seq_id);
    words.delete();
    words.push_back(enc_cfg_vl(REG_BYTES / 2, KV_INT8));
    words.push_back(enc_load(4, 1, kernel.region + 'hb0_0000));
    words.push_back(kernel.gather(16, 1, 16 * fault_block + 5, 1));
    words.push_back(enc_qscatter(4, 1, KV_INT8, 16'h7f00));
    words.push_back(enc_qscatter(4, 1, KV_FP8, 16'h7f00));
    env.issue_all(0, words);
    finish();
    env.apb.read64(APB_CNT_QSAT, count);
    $display("%s: squashed QSCATTERs, record %s, CNT_QSAT %0d, model %0d", name,
             env.model.ctx[0].trap.show(), count, env.model.qsat);
    if (env.model.ctx[0].trap.cause != TRAP_BT_FAULT)
      env.fail($sformatf("%s: model record %s", name, env.model.ctx[0].trap.show()));
    env.resume(0);
    words.delete();
    words.push_back(enc_qscatter(4, 1, KV_INT8, 16'h7f00));
    words.push_back(enc_qscatter(4, 1, KV_FP8, 16'h7f00));
    env.issue_all(0, words);
    finish();
    env.apb.read64(APB_CNT_QSAT, count);
    $display("%s: the same QSCATTERs after RESUME, CNT_QSAT %0d, model %0d", name, count,
             env.model.qsat);
    env.axi.slow_regions.delete();
  endtask

  // RING WRAP AND TRAPS
  task ring_case(int vl, int size, int wptr, int fmt);
    bit [63:0] words[$];
    words.push_back(enc_cfg_vl(vl, KV_BF16));
    words.push_back(enc_cfg_rsize(1, size, wptr));
    words.push_back(enc_qscatter($urandom_range(7), 1, fmt, to_bf16(random_real(0.5, 60.0))));
    env.issue_all(0, words);
  endtask

  // A word that must trap, then a QSCATTER that must not run. Returns after RESUME.
  task trap_case(string label, int cause, bit [63:0] words[$]);
    words.push_back(enc_cfg_vl(4, KV_BF16));
    words.push_back(enc_qscatter(0, 2, KV_INT8, ONE));
    env.issue_all(0, words);
    finish();
    $display("%s: %s, record %s", name, label, env.model.ctx[0].trap.show());
    if (env.model.ctx[0].trap.cause != cause)
      env.fail($sformatf(
               "%s: %s, the model's record is %s, not cause %0d",
               name,
               label,
               env.model.ctx[0].trap.show(),
               cause
               ));
    env.resume(0);
  endtask

  task ring();
    elk_attn kernel = new(0, KV_FP8, 64);
    longint unsigned base = kernel.region + 'hc0_0000;
    longint unsigned good = kernel.region + 'hd0_0000;
    int half = REG_BYTES / 2;
    bit [63:0] words[$];
    kernels[0] = kernel;
    kernel.build_memory(env.mem);
    prepare(kernel, 2);
    words.push_back(enc_cfg_rbase(1, base));
    words.push_back(enc_cfg_rbase(2, good));
    words.push_back(enc_cfg_rsize(2, 1 << 12, 0));
    env.issue_all(0, words);
    finish();

    // The wrap falls at every offset inside an output group, and on its edges
    for (int d = 1; d <= 2 * GROUP_BYTES + 1; d++) begin
      int size = 64 * (((d > half) ? d : half) / 64 + 1 + d % 3);
      ring_case(half, size, size - d, (d % 2) ? KV_FP8 : KV_INT8);
    end
    finish();

    // Odd lengths and pointers that keep running round a small ring, with SCATTER between
    words.delete();
    words.push_back(enc_cfg_rsize(1, 64, 0));
    for (int i = 0; i < 24; i++) begin
      int most = (half < 64) ? half : 64;
      int vl = (i % 5 == 4) ? most : $urandom_range(most, 1);
      words.push_back(enc_cfg_vl(vl, KV_BF16));
      if (i % 6 == 5) words.push_back(enc_scatter(8 + i % 8, 1, 0));
      else words.push_back(enc_qscatter(8 + i % 8, 1, (i % 2) ? KV_FP8 : KV_INT8, ONE));
    end
    env.issue_all(0, words);
    finish();

    // A GATHER reads back the slots that QSCATTER wrote through a ring laid over a page
    words.delete();
    words.push_back(enc_cfg_vl(half, KV_FP8));
    words.push_back(enc_cfg_rbase(3, kernel.token_addr(16, 0)));
    words.push_back(enc_cfg_rsize(3, 2048, 128 * 3 + 40));
    for (int i = 0; i < 6; i++) words.push_back(enc_qscatter(i, 3, KV_FP8, ONE));
    words.push_back(kernel.gather(24, 0, 19, 4 * REG_BYTES / 128));
    env.issue_all(0, words);
    finish();
    expect_no_trap();

    // Illegal words
    words.delete();
    words.push_back(enc_cfg_vl(0, KV_BF16));
    words.push_back(enc_qscatter(0, 2, KV_INT8, ONE));
    trap_case("vl 0", TRAP_ILLEGAL, words);
    words.delete();
    words.push_back(enc_cfg_vl(half + 1, KV_BF16));
    words.push_back(enc_qscatter(0, 2, KV_FP8, ONE));
    trap_case("vl one past half a register", TRAP_ILLEGAL, words);
    for (int qf = 0; qf < 4; qf += 3) begin
      words.delete();
      words.push_back(enc_cfg_vl(half, KV_BF16));
      words.push_back(enc_qscatter(0, 2, qf, ONE));
      trap_case($sformatf("format %0d", qf), TRAP_ILLEGAL, words);
    end

    // Misaligned rings, each set right again after the trap
    words.delete();
    words.push_back(enc_cfg_rbase(1, base + 32));
    words.push_back(enc_cfg_rsize(1, 128, 0));
    words.push_back(enc_cfg_vl(8, KV_BF16));
    words.push_back(enc_qscatter(0, 1, KV_INT8, ONE));
    trap_case("base not a multiple of 64", TRAP_RING, words);
    words.delete();
    words.push_back(enc_cfg_rbase(1, base));
    words.push_back(enc_cfg_rsize(1, 100, 0));
    words.push_back(enc_cfg_vl(8, KV_BF16));
    words.push_back(enc_qscatter(0, 1, KV_FP8, ONE));
    trap_case("size not a multiple of 64", TRAP_RING, words);
    words.delete();
    words.push_back(enc_cfg_rsize(1, 0, 0));
    words.push_back(enc_cfg_vl(8, KV_BF16));
    words.push_back(enc_qscatter(0, 1, KV_INT8, ONE));
    trap_case("size 0", TRAP_RING, words);
    words.delete();
    words.push_back(enc_cfg_rsize(1, 128, 128));
    words.push_back(enc_cfg_vl(8, KV_BF16));
    words.push_back(enc_qscatter(0, 1, KV_INT8, ONE));
    trap_case("write pointer equal to the size", TRAP_RING, words);
    if (half > 64) begin
      words.delete();
      words.push_back(enc_cfg_rsize(1, 64, 0));
      words.push_back(enc_cfg_vl(65, KV_BF16));
      words.push_back(enc_qscatter(0, 1, KV_FP8, ONE));
      trap_case("size below vl", TRAP_RING, words);
    end

    // An odd pointer is aligned for a one-byte element
    words.delete();
    words.push_back(enc_cfg_rsize(1, 64, 63));
    words.push_back(enc_cfg_vl((half < 64) ? half : 64, KV_BF16));
    words.push_back(enc_qscatter(1, 1, KV_INT8, ONE));
    words.push_back(enc_qscatter(2, 1, KV_FP8, ONE));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    expect_no_trap();
  endtask

  task run();
    start_log();
    case (name)
      "qscatter_int8": decode_loop(KV_INT8);
      "qscatter_fp8": decode_loop(KV_FP8);
      "qscatter_flush": flush_half_packed();
      "qscatter_sat": saturation();
      "qscatter_ring": ring();
      default: env.fail($sformatf("no QSCATTER case %s", name));
    endcase
  endtask
endclass
