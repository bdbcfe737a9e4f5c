// FLUSH OF STORES THAT READ THE REGISTER FILE
// Registers v0 to v11 take gathers and ALU results, v12 to v15 the trapping gather, and v16 to
// v31 hold loaded values that nothing writes, so a restart never reads a register left
// undefined by a bus error.
class elk_test_flush_store_read extends elk_test;
  elk_attn kernel;
  int rounds = 2000;
  int precise_traps;
  int bus_errors;
  int stores_sent;

  localparam int TRAP_REG = 12;
  localparam int STABLE_REG = 16;

  function new(elk_env env);
    super.new(env, "flush_store_read");
  endfunction

  function int tokens();
    return 4 * REG_BYTES / kernel.token_bytes();
  endfunction

  task setup();
    bit [63:0] words[$];
    longint unsigned data = kernel.region + 'ha0_0000;
    kernel.build_memory(env.mem);
    fill_bytes(data, NUM_AREGS * REG_BYTES);
    env.start_model();
    elk_test_directed::seq_setup(kernel, 0, words);
    dump_ring(0, words);
    words.push_back(enc_cfg_rbase(2, kernel.region + 'h90_0000));
    words.push_back(enc_cfg_rsize(2, 2048, 0));
    words.push_back(enc_cfg_rbase(3, kernel.region + 'h90_1000));
    words.push_back(enc_cfg_rsize(3, 1024, 0));
    for (int r = 0; r < NUM_AREGS; r += 4) words.push_back(enc_load(r, 4, data + r * REG_BYTES));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
  endtask

  // ROUND PROGRAM
  // ALU sources and stores prefer registers the round has just gathered, so that their reads
  // wait for the drain and meet the flush. A register the round has read is not written again
  // in it, and the error token is left to the last gather, so that a restart from any record
  // reads no undefined register.
  bit round_read[NUM_AREGS];
  bit round_written[NUM_AREGS];
  int written[$];
  int avoid_token = -1;

  function bit free_group(int base, int count);
    for (int r = base; r < base + count; r++) if (round_read[r] || round_written[r]) return 0;
    return 1;
  endfunction

  function void mark_written(int base, int count);
    for (int r = base; r < base + count; r++) begin
      round_written[r] = 1;
      written.push_back(r);
    end
  endfunction

  function int pick_source();
    int r = (written.size() != 0 && $urandom_range(3) != 0) ? written[$urandom_range(written.size() - 1)] :
        $urandom_range(NUM_AREGS - 1, STABLE_REG);
    round_read[r] = 1;
    return r;
  endfunction

  function bit round_gather(ref bit [63:0] words[$]);
    int nt = $urandom_range(tokens(), 1);
    int t0 = $urandom_range(64 - nt);
    int vd = 4 * $urandom_range(2);
    if (!free_group(vd, 4) || (avoid_token >= t0 && avoid_token < t0 + nt)) return 0;
    words.push_back(kernel.gather(vd, $urandom_range(1), t0, nt));
    mark_written(vd, 4);
    return 1;
  endfunction

  function bit round_vadd(ref bit [63:0] words[$]);
    int vd = $urandom_range(TRAP_REG - 1);
    int vs1;
    int vs2;
    if (!free_group(vd, 1)) return 0;
    vs1 = pick_source();
    vs2 = pick_source();
    words.push_back(encode(OP_VADD, .vd(vd), .vs1(vs1), .vs2(vs2)));
    mark_written(vd, 1);
    return 1;
  endfunction

  // A store of a register that the round or an earlier one has written. The pointers are
  // followed here, because the model stops at the trap and a SCATTER must take an element size
  // that its pointer allows when it runs again.
  function bit [63:0] round_store(ref int pointer[NUM_RINGS]);
    int ring = $urandom_range(3, 2);
    int vs = $urandom_range(4) ? pick_source() : $urandom_range(TRAP_REG - 1);
    int es = $urandom_range(2);
    int vl = env.model.ctx[0].vl;
    int size = env.model.ctx[0].ring_size[ring];
    if ($urandom_range(2) == 0) begin
      pointer[ring] = (pointer[ring] + vl) % size;
      return enc_qscatter(vs, ring, $urandom_range(1) ? KV_INT8 : KV_FP8,
                          $urandom_range(1) ? 16'h3f80 : 16'h3c00);
    end
    while (pointer[ring] % (1 << es) != 0) es--;
    pointer[ring] = (pointer[ring] + (vl << es)) % size;
    return enc_scatter(vs, ring, es);
  endfunction

  function void round_head(ref bit [63:0] words[$]);
    int count = $urandom_range(5);
    words.push_back(kernel.cfg_vl($urandom_range(REG_BYTES / 4, 1)));
    foreach (round_read[r]) begin
      round_read[r] = 0;
      round_written[r] = 0;
    end
    written.delete();
    for (int tries = 0; count > 0 && tries < 20; tries++)
    if ($urandom_range(1) ? round_gather(words) : round_vadd(words)) count--;
  endfunction

  function void issue_stores(ref bit [63:0] words[$], input bit model_runs);
    int pointer[NUM_RINGS];
    foreach (pointer[r]) pointer[r] = env.model.ctx[0].ring_wptr[r];
    repeat ($urandom_range(9, 1)) begin
      bit [63:0] word = round_store(pointer);
      words.push_back(word);
      stores_sent++;
      if (model_runs) void'(env.issue(0, word));
      else env.cmd.push(0, word);
    end
  endfunction

  // The context restarts as soon as its record is up and its dropped words are taken, so that
  // the gathers and stores sent after RESUME still run when the next round traps.
  task wait_trap();
    bit [31:0] status;
    int waited = 0;
    do begin
      env.wait_cycles(2);
      env.apb.read(APB_IRQ_STATUS, status);
      waited += 4;
      if (waited > env.idle_timeout) begin
        env.fail($sformatf("%s: no trap record within %0d cycles", name, waited));
        return;
      end
    end while (!status[0] || !env.cmd.empty());
  endtask

  // PRECISE TRAP
  // A gather or SGATHER runs past the last of the 64 tokens and traps on bounds. After RESUME
  // the same words are sent again from the trap, with the gather cut to one token.
  task bounds_round();
    bit [63:0] words[$];
    bit [63:0] rest[$];
    int first = env.model.ctx[0].inum;
    bit scales = $urandom_range(3) == 0;
    int trap_index;
    round_head(words);
    trap_index = words.size();
    words.push_back(scales ? kernel.sgather(TRAP_REG, $urandom_range(1), 63, 2) :
                             kernel.gather(TRAP_REG, $urandom_range(1), 63, 2));
    env.issue_all(0, words);
    issue_stores(words, 1);
    if (!env.model.ctx[0].trap.valid || env.model.ctx[0].trap.cause != TRAP_BOUNDS ||
        env.model.ctx[0].trap.inum != first + trap_index) begin
      env.fail($sformatf("%s: round program did not trap on bounds in the model (%s)", name,
                         env.model.ctx[0].trap.show()));
      return;
    end
    wait_trap();
    env.check_traps();
    precise_traps++;

    env.resume(0);
    rest.push_back(scales ? kernel.sgather(TRAP_REG, 0, 63, 1) : kernel.gather(TRAP_REG, 0, 63, 1));
    for (int i = trap_index + 1; i < words.size(); i++) rest.push_back(words[i]);
    env.issue_all(0, rest);
  endtask

  // IMPRECISE TRAP
  // The round's last gather reads a token that answers with SLVERR while the stores behind it
  // read their sources. The stores go to the design alone, and the model runs only those the
  // record shows to have committed.
  task bus_error_round();
    bit [63:0] words[$];
    int first;
    int store_index;
    bit [31:0] inum;
    int nt = $urandom_range(tokens(), 1);
    int t0 = $urandom_range(64 - nt);
    bit is_v = $urandom_range(1);
    longint unsigned error_addr = kernel.token_addr(t0, is_v);
    avoid_token = t0;
    finish();
    first = env.model.ctx[0].inum;
    env.axi.read_errors.delete();
    env.axi.error_reads.delete();
    env.axi.add_read_error(error_addr, error_addr + kernel.token_bytes());
    round_head(words);
    words.push_back(kernel.gather(TRAP_REG, is_v, t0, nt));
    avoid_token = -1;
    env.issue_all(0, words);
    store_index = words.size();
    issue_stores(words, 0);
    words.push_back(encode(OP_FENCE));
    env.cmd.push(0, words[$]);
    env.wait_idle();
    env.axi.read_errors.delete();
    if (env.axi.error_reads.size() == 0) begin
      env.fail($sformatf("%s: no read reached the token with the injected error", name));
      for (int i = store_index; i < words.size(); i++) void'(env.model.execute(0, words[i]));
      return;
    end

    env.apb.read(APB_TRAP + 4, inum);
    if (inum < first || inum >= first + words.size()) begin
      env.fail($sformatf("%s: record names instruction %0d, outside %0d to %0d", name, inum, first,
                         first + words.size() - 1));
      return;
    end
    for (int i = store_index; i < inum - first; i++) void'(env.model.execute(0, words[i]));
    env.model.bus_error(0, inum, env.axi.error_reads[0]);
    $display("%s: bus error at instruction %0d, words %0d to %0d, stores from %0d", name, inum,
             first, first + words.size() - 1, first + store_index);
    env.check_all();
    bus_errors++;

    // The words from the record on run again, the gather now without the error.
    env.resume(0);
    for (int i = inum - first; i < words.size(); i++) void'(env.issue(0, words[i]));
  endtask

  task run();
    bit [63:0] words[$];
    kernel = new(0, KV_INT8, 64);
    env.cmd.gap_pct = 0;
    env.axi.read_latency_min = 5;
    env.axi.read_latency_max = 60;
    setup();

    for (int round = 0; round < rounds; round++) begin
      if (round % 4 != 0) bus_error_round();
      else bounds_round();
      if (round % 25 == 24) finish();
    end
    finish();

    // Every register that no bus error can leave undefined
    expose(words, 0, TRAP_REG, KV_INT8, 8);
    expose(words, STABLE_REG, NUM_AREGS - STABLE_REG, KV_INT8, 8);
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
    $display("%s: %0d rounds, %0d bounds traps, %0d bus errors, %0d stores, done at cycle %0d",
             name, rounds, precise_traps, bus_errors, stores_sent, env.axi.cycle);
    if (precise_traps == 0 || bus_errors == 0) env.fail("a kind of trap never happened");
  endtask
endclass
