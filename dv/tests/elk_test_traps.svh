class elk_test_traps extends elk_test;
  elk_attn kernel;
  int step;  // tokens of one INT8 gather

  function new(elk_env env);
    super.new(env, "traps");
  endfunction

  function bit [63:0] gather(int vd, int t0, int nt);
    return kernel.gather(vd, 0, t0, nt);
  endfunction

  // Sends a program, waits, and checks the trap the model predicts.
  task run_until_trap(bit [63:0] words[$], int expect_cause);
    int first_inum = env.model.ctx[0].inum;
    env.issue_all(0, words);
    env.wait_idle();
    env.check_all();
    if (env.model.ctx[0].trap.cause != expect_cause || !env.model.ctx[0].trap.valid)
      env.fail($sformatf(
               "test program did not trap as planned (model %s)", env.model.ctx[0].trap.show()));
    $display("traps: cause %0d at instruction %0d (first of this program %0d)", expect_cause,
             env.model.ctx[0].trap.inum, first_inum);
    check_irq_enable();
  endtask

  // irq_o follows IRQ_ENABLE within a cycle while a record is held.
  task check_irq_enable();
    env.apb.write(APB_IRQ_ENABLE, 0);
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b0) env.fail("irq_o high with IRQ_ENABLE clear");
    env.apb.write(APB_IRQ_ENABLE, (1 << NUM_CTX) - 1);
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b1) env.fail("irq_o low with a record held and IRQ_ENABLE set");
  endtask

  task resume_with(bit [63:0] words[$]);
    env.resume(0);
    env.issue_all(0, words);
    finish();
  endtask

  // The words from the trapping instruction on, as the program had them.
  function void tail(bit [63:0] words[$], int first_inum, int from_inum, ref bit [63:0] rest[$]);
    for (int i = from_inum - first_inum; i < words.size(); i++) rest.push_back(words[i]);
  endfunction

  task run();
    bit [63:0] words[$];
    bit [63:0] rest[$];
    int first;
    int trap_inum;
    int fence_inum;
    longint unsigned ring2 = ctx_region(0) + 'h90_0000;

    kernel = new(0, KV_INT8, 64);
    kernel.invalid_blocks.push_back(2);
    kernel.build_memory(env.mem);
    step = 4 * REG_BYTES / 128;
    env.start_model();

    // BLOCK-TABLE ENTRY INVALID HALFWAY THROUGH A GATHER
    kernel.build_setup();
    words = kernel.words;
    dump_ring(0, words);
    // Registers are undefined after reset, and the scatters below read v8 to v15
    words.push_back(enc_load(8, 4, kernel.q_addr));
    words.push_back(enc_load(12, 4, kernel.q_addr));
    words.push_back(gather(4, 0, step));
    expose(words, 4, 4, KV_INT8, 8);
    words.push_back(gather(0, 32 - step / 2, step));
    expose(words, 0, 4, KV_INT8, 8);
    words.push_back(encode(OP_FENCE));
    first = env.model.ctx[0].inum;
    run_until_trap(words, TRAP_BT_FAULT);
    trap_inum = env.model.ctx[0].trap.inum;
    env.poke_dword(kernel.bt_base + 8 * 2, kernel.bt_entry(2, 1));
    env.apb.write(APB_XLATE_INV, kernel.seq_id);
    tail(words, first, trap_inum, rest);
    resume_with(rest);

    // BOUNDS
    words.delete();
    rest.delete();
    words.push_back(gather(8, 64 - 1, 2));
    expose(words, 8, 4, KV_INT8, 8);
    words.push_back(encode(OP_FENCE));
    first = env.model.ctx[0].inum;
    run_until_trap(words, TRAP_BOUNDS);
    words[0] = gather(8, 64 - 1, 1);
    resume_with(words);

    // RING MISALIGNMENT
    words.delete();
    words.push_back(enc_cfg_rbase(2, ring2));
    words.push_back(enc_cfg_rsize(2, 1024, 2));
    words.push_back(enc_scatter(8, 2, 2));
    words.push_back(enc_scatter(9, 2, 1));
    words.push_back(encode(OP_FENCE));
    run_until_trap(words, TRAP_RING);
    rest.delete();
    rest.push_back(enc_cfg_rsize(2, 1024, 4));
    for (int i = 2; i < words.size(); i++) rest.push_back(words[i]);
    resume_with(rest);

    // ILLEGAL INSTRUCTION
    words.delete();
    words.push_back(enc_scatter(9, 1, 2));
    words.push_back(64'hfc00_0000_0000_0000);
    words.push_back(enc_scatter(10, 1, 2));
    words.push_back(encode(OP_FENCE));
    run_until_trap(words, TRAP_ILLEGAL);
    words.delete(1);
    words.delete(0);
    resume_with(words);

    // AXI ERROR ON THE LAST WRITE OF A PROGRAM
    words.delete();
    words.push_back(enc_cfg_rsize(2, 1024, 512));
    words.push_back(enc_scatter(11, 2, 2));
    words.push_back(encode(OP_FENCE));
    env.axi.add_write_error(ring2, ring2 + 1024);
    env.issue_all(0, words);
    fence_inum = env.model.ctx[0].inum - 1;
    env.wait_idle();
    if (env.axi.error_writes.size() == 0) begin
      env.fail("no write reached the ring with the injected error");
    end else begin
      env.model.bus_error(0, fence_inum, env.axi.error_writes[0]);
      env.check_all();
    end
    env.resume(0);
    words.delete();
    words.push_back(enc_scatter(12, 1, 2));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();

    // AXI ERROR ON A READ OF A COMMITTED GATHER
    words.delete();
    words.push_back(gather(16, 40, step));
    words.push_back(encode(OP_FENCE));
    env.axi.add_read_error(kernel.token_addr(40, 0), kernel.token_addr(40, 0) + 128);
    env.issue_all(0, words);
    fence_inum = env.model.ctx[0].inum - 1;
    env.wait_idle();
    if (env.axi.error_reads.size() == 0) begin
      env.fail("no read reached the token with the injected error");
    end else begin
      bit [31:0] inum;
      env.apb.read(APB_TRAP + 4, inum);
      // The gather may or may not have committed when the response arrives.
      env.model.bus_error(0, (inum == fence_inum - 1) ? fence_inum - 1 : fence_inum,
                          env.axi.error_reads[0]);
      env.check_all();
    end
    env.resume(0);
    words.delete();
    words.push_back(enc_scatter(13, 1, 2));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();

    // WALK ERROR, A FAULT OF THE GATHERS THAT NEED THE LINE
    // Runs last, so a context left trapped by it hides nothing else.
    // Blocks 8 to 15 share a line that no walk has read yet.
    words.delete();
    rest.delete();
    kernel.ntokens = 256;
    kernel.frames  = new[16] (kernel.frames);
    for (int b = 4; b < 16; b++) begin
      kernel.frames[b] = kernel.frames[b%4] + 64;
      env.poke_dword(kernel.bt_base + 8 * b, kernel.bt_entry(b, 1));
    end
    env.apb.write(APB_XLATE_INV, kernel.seq_id);
    env.axi.add_read_error(kernel.bt_base + 64, kernel.bt_base + 128);
    words.push_back(kernel.cfg_seq());
    words.push_back(gather(8, 8 * 16 + 3, 1));
    expose(words, 8, 4, KV_INT8, 8);
    words.push_back(encode(OP_FENCE));
    first = env.model.ctx[0].inum;
    env.model.bt_fault_lines.push_back(kernel.bt_base + 64);
    run_until_trap(words, TRAP_BT_FAULT);
    env.model.bt_fault_lines.delete();
    trap_inum = env.model.ctx[0].trap.inum;
    tail(words, first, trap_inum, rest);
    // The failed line stays cached as a fault until its sequence is invalidated.
    env.apb.write(APB_XLATE_INV, kernel.seq_id);
    resume_with(rest);
  endtask
endclass
