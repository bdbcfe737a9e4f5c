// REGISTER ROOM AND THE CLAIM OF WAITING CONTEXTS
class elk_test_room extends elk_test_directed;
  elk_attn kernels[NUM_CTX];
  int streams[$];  // contexts that stream one-register results
  localparam int LOAD_LATENCY = 600;

  function new(elk_env env, string name);
    super.new(env, name);
  endfunction

  function int regs_cap();
    return (NUM_PREGS == 160) ? 32 : 16;
  endfunction

  task set_caps(int c, int regs);
    env.apb.write(APB_CAPS + 4 * c, {8'd8, 8'(regs), 8'd12, 8'd48});
  endtask

  task setup_all();
    for (int c = 0; c < NUM_CTX; c++) begin
      kernels[c] = new(c, KV_INT8, 64);
      kernels[c].build_memory(env.mem);
      prepare(kernels[c], c + 1);
    end
    finish();
    for (int c = 1; c < NUM_CTX && c < 3; c++) streams.push_back(c);
  endtask

  // Rounds of a slow LOAD into v31 and one-register VADDI results that read it.
  task start_streams(int rounds, int per_round);
    foreach (streams[i]) begin
      int c = streams[i];
      bit [63:0] words[$];
      longint unsigned line = kernels[c].region + 'hb0_0000;
      set_caps(c, regs_cap());
      env.axi.add_slow_region(line, line + 64 * rounds, LOAD_LATENCY);
      for (int round = 0; round < rounds; round++) begin
        words.push_back(enc_load(31, 1, line + 64 * round));
        for (int k = 0; k < per_round; k++)
        words.push_back(encode(OP_VADDI, .vd(4 + (round * per_round + k) % 24), .vs1(31),
                               .fields(36'(real_to_f32(0.5 * (k + 1))))));
      end
      env.issue_all(c, words);
    end
  endtask

  // Contexts whose queue is empty and that hold no uncommitted instruction.
  task automatic read_drained(output bit [NUM_CTX-1:0] drained);
    bit [31:0] status;
    env.apb.read(APB_CTX_STATUS, status);
    for (int c = 0; c < NUM_CTX; c++) drained[c] = status[8*c+1] && status[8*c+2];
  endtask

  task wait_streams(int limit, output bit done);
    int waited = 0;
    bit [NUM_CTX-1:0] drained;
    done = 0;
    while (waited < limit) begin
      env.wait_cycles(32);
      waited += 32;
      if (!env.cmd.empty()) continue;
      read_drained(drained);
      done = 1;
      foreach (streams[i]) if (!drained[streams[i]]) done = 0;
      if (done) return;
    end
  endtask

  task expose_all();
    for (int c = 0; c < NUM_CTX; c++) begin
      bit [63:0] words[$];
      for (int r = 0; r < NUM_AREGS; r += 4) expose(words, r, 4, KV_INT8, 8);
      words.push_back(encode(OP_FENCE));
      env.issue_all(c, words);
    end
    finish();
  endtask

  // The gather must get its registers before 4 * contexts + 4 registers have come free
  // after it began to wait, counted as they enter rename's free list. Six more are allowed
  // for the registers that can come free between the command port and decode and between
  // decode and the dispatch port. Context 0
  // holds registers of its own behind a gather whose walk takes 3,000 cycles, so that the
  // streams, which the issue queues limit, can empty the pool. The gather can still trap
  // until its walk returns, so no younger mapping of context 0 commits and no register it
  // replaced comes free early.
  task bound();
    int bound_regs = 4 * NUM_CTX + 4;
    int slack = 6;
    int unsigned inum;
    bit [63:0] words[$];
    longint unsigned key;
    longint unsigned released_from;
    longint unsigned released_to;
    longint unsigned accepted_before;
    longint unsigned table_line = kernels[0].bt_base & ~longint'(63);
    int waited = 0;
    set_caps(0, regs_cap());
    env.axi.add_slow_region(table_line, table_line + 128, 3000);
    env.apb.write(APB_XLATE_INV, kernels[0].seq_id);
    words.push_back(kernels[0].gather(4, 0, 0, 1));
    for (int r = 8; r < ((NUM_PREGS == 160) ? 20 : 12); r += 4)
    words.push_back(enc_load(r, 4, kernels[0].region + 'ha0_0000));
    env.issue_all(0, words);
    start_streams(8, 24);
    env.wait_cycles(300);
    words.delete();
    inum = env.model.ctx[0].inum;
    accepted_before = env.cmd.accepted[0];
    words.push_back(kernels[0].gather(0, 0, 0, 4 * REG_BYTES / 128));
    env.issue_all(0, words);
    while (env.cmd.accepted[0] == accepted_before) env.wait_cycles(1);
    released_from = elk_free_count::freed;
    key = elk_reg_monitor::entry_key(0, inum);
    while (!env.regmon.released_at_entry.exists(key) && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    released_to = elk_free_count::freed;
    if (!env.regmon.released_at_entry.exists(key)) begin
      env.fail($sformatf("%s: the gather got no registers within 20,000 cycles", name));
    end else begin
      longint unsigned freed = released_to - released_from;
      $display("%s: the gather waited %0d cycles while %0d registers came free (bound %0d, %0d more allowed)",
               name, waited, freed, bound_regs, slack);
      if (freed == 0)
        env.fail($sformatf("%s: no register came free while the gather waited, so the pool was not empty",
                           name));
      if (freed > bound_regs + slack)
        env.fail($sformatf("%s: %0d registers came free before the gather got its four, bound %0d",
                           name, freed, bound_regs));
    end
    finish();
    env.axi.slow_regions.delete();
    expose_all();
    expect_no_trap();
  endtask

  // Context 0 fills its register cap behind a gather whose walk takes 15,000 cycles, and its
  // next gather has no room under the cap. The streams must finish meanwhile.
  task at_cap();
    bit [63:0] words[$];
    bit done;
    int cap = (NUM_PREGS == 160) ? 16 : 8;
    longint unsigned line = kernels[0].bt_base & ~longint'(63);
    set_caps(0, cap);
    env.axi.add_slow_region(line, line + 128, 15000);
    env.apb.write(APB_XLATE_INV, kernels[0].seq_id);
    words.push_back(kernels[0].gather(0, 0, 0, 1));
    for (int r = 4; r < cap; r += 4) words.push_back(enc_load(r, 4, kernels[0].region + 'ha0_0000));
    words.push_back(kernels[0].gather(16, 1, 0, 1));
    env.issue_all(0, words);
    env.wait_cycles(200);
    start_streams(6, 24);
    wait_streams(12000, done);
    if (!done) begin
      bit [31:0] status;
      longint unsigned commits[NUM_CTX];
      longint unsigned stalls[3];
      env.apb.read(APB_CTX_STATUS, status);
      for (int c = 0; c < NUM_CTX; c++) env.apb.read64(APB_CNT_COMMITS + 8 * c, commits[c]);
      for (int i = 0; i < 3; i++) env.apb.read64(APB_CNT_STALL_ROB + 8 * i, stalls[i]);
      $display("%s: CTX_STATUS %08h, commits %p, stalls for room in the reorder buffer, registers and issue queues %p",
               name, status, commits, stalls);
    end
    if (!done) env.fail($sformatf("%s: the streams did not finish while context 0 sat at its cap", name));
    else $display("%s: the streams finished while context 0 sat at its cap", name);
    finish();
    env.axi.slow_regions.delete();
    expose_all();
    expect_no_trap();
  endtask

  // Context 0 waits in line for a four-register gather when an error response on its older
  // committed gather stops it. The claim must pass on and the streams finish.
  task bus_error();
    bit [63:0] words[$];
    bit done;
    int first;
    bit [31:0] inum;
    bit [63:0] rest[$];
    longint unsigned error_addr = kernels[0].token_addr(0, 1);
    env.axi.add_slow_region(error_addr, error_addr + 128, 1500);
    env.axi.add_read_error(error_addr, error_addr + 128);
    env.axi.error_reads.delete();
    start_streams(8, 24);
    env.wait_cycles(300);
    first = env.model.ctx[0].inum;
    words.push_back(kernels[0].gather(0, 1, 0, 1));
    words.push_back(kernels[0].gather(4, 0, 0, 4 * REG_BYTES / 128));
    words.push_back(kernels[0].gather(8, 0, 0, 4 * REG_BYTES / 128));
    env.issue_all(0, words);
    wait_irq(20000);
    wait_streams(8000, done);
    if (!done) env.fail($sformatf("%s: the streams did not finish after context 0 was stopped", name));
    else $display("%s: the streams finished after context 0 was stopped", name);
    env.wait_idle();
    env.axi.slow_regions.delete();
    if (env.axi.error_reads.size() == 0) begin
      env.fail($sformatf("%s: the read error was never given", name));
      return;
    end
    env.apb.read(APB_TRAP + 4, inum);
    if (inum < first || inum > first + words.size()) begin
      env.fail($sformatf("%s: record names instruction %0d, outside %0d to %0d", name, inum, first,
                         first + words.size()));
      return;
    end
    env.model.bus_error(0, inum, env.axi.error_reads[0]);
    env.check_all();
    env.resume(0);

    // The model ran every word at once, so the discarded ones are sent again
    rest = words[inum - first:$];
    env.issue_all(0, rest);
    expose_all();
  endtask

  // Small build, reset caps. Context 0's gathers fill its class queue while the class is
  // blocked, so their old registers stay pending, and its next gather waits for class room
  // with one ALU result behind it. That leaves three free registers. Context 1 then runs
  // one-register work, which must finish before the class is restored.
  task blocked_class();
    bit [63:0] words[$];
    bit done;
    int blocked = 6;
    block_class(blocked);
    words.push_back(encode(OP_CFG_QOS, .fields(36'(blocked))));
    for (int g = 0; g < 4; g++) words.push_back(kernels[0].gather(0, g % 2, 0, 4 * REG_BYTES / 128));
    words.push_back(encode(OP_VADDI, .vd(8), .vs1(9), .fields(36'(F32_ONE))));
    words.push_back(kernels[0].gather(12, 0, 0, 4 * REG_BYTES / 128));
    env.issue_all(0, words);
    env.wait_cycles(500);
    words.delete();
    for (int k = 0; k < 40; k++)
    words.push_back(encode(OP_VADDI, .vd(4 + k % 24), .vs1(28 + k % 4), .fields(36'(F32_ONE))));
    env.issue_all(1, words);
    streams.delete();
    streams.push_back(1);
    wait_streams(6000, done);
    if (!done) env.fail($sformatf("%s: context 1 did not finish while context 0's class was blocked", name));
    else $display("%s: context 1 finished while context 0's class was blocked", name);
    set_quota(blocked, NUM_TAGS);
    finish();
    expose_all();
    expect_no_trap();
  endtask

  task run();
    start_log();
    setup_all();
    case (name)
      "room_bound": bound();
      "room_at_cap": at_cap();
      "room_bus_error": bus_error();
      "room_blocked_class": blocked_class();
      default: env.fail($sformatf("no register-room case %s", name));
    endcase
  endtask
endclass
