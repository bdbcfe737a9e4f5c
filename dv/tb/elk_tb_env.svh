class elk_env;
  virtual elk_tb_if vif;
  elk_mem mem;  // the memory behind the AXI slave
  elk_model model;
  elk_axi_slave axi;
  elk_apb_driver apb;
  elk_cmd_driver cmd;
  elk_reg_monitor regmon;
  string outdir = ".";
  int errors;
  int idle_timeout = 200000;

  function new(virtual elk_tb_if vif);
    this.vif = vif;
    mem = new();
    axi = new(vif, mem);
    apb = new(vif);
    cmd = new(vif);
    regmon = new();
    // The router leaves output bits that no unit reads undriven, such as the number of a map
    // commit, so a netlist feeds the register monitor nothing and its results decide.
`ifndef ELK_NETLIST
    elk_reg_monitor::current = regmon;
`endif
    void'($value$plusargs("outdir=%s", outdir));
    cmd.gap_pct = $urandom_range(20);
    if ($urandom_range(1)) begin
      cmd.blind = 1;
      cmd.withdraw_pct = 10;
    end
    void'($value$plusargs("idle_timeout=%d", idle_timeout));
  endfunction

  function void fail(string text);
    errors++;
    $error("cycle %0d: %s", axi.cycle, text);
  endfunction

  task start();
    apb.idle();
    fork
      axi.run();
      cmd.run();
      regmon.run(vif);
    join_none
  endtask

  // Takes a snapshot of memory as the model's image, once memory is set up and the
  // design is idle. Architectural state carries over; after a reset call new_model.
  function void start_model();
    if (model == null) begin
      model = new(mem.copy());
      regmon.results = new();
      void'($value$plusargs("model_verbose=%d", model.verbose));
    end else begin
      model.mem = mem.copy();
    end
  endfunction

  function void new_model();
    model = null;
    start_model();
  endfunction

  // Writes memory on both sides.
  function void poke_dword(longint unsigned addr, bit [63:0] value);
    mem.write_dword(addr, value);
    if (model != null) model.mem.write_dword(addr, value);
  endfunction

  // Runs a word through the model and queues it for the design.
  function int issue(int c, bit [63:0] word);
    int cause;
    cmd.push(c, word);
    cause = model.execute(c, word);
    if (cause == TRAP_NONE) regmon.results.record(model, c, word);
    if (cause == TRAP_NONE && word[63:58] == OP_CFG_SEQ)
      axi.add_table(longint'(word[33:0]) << 6, word[49:34]);
    return cause;
  endfunction

  function void issue_all(int c, bit [63:0] words[$]);
    foreach (words[i]) void'(issue(c, words[i]));
  endfunction

  // The model's half of issue, for a word the design already has. Claims of several contexts
  // run in an order only the design decides, so their words reach the model afterwards.
  function int model_issue(int c, bit [63:0] word);
    int cause = model.execute(c, word);
    if (cause == TRAP_NONE) regmon.results.record(model, c, word);
    return cause;
  endfunction

  // Claim registers on both sides.
  task claim_write(bit [APB_ADDR_W-1:0] addr, bit [31:0] data);
    apb.write(addr, data);
    model.claim_reg_write(addr, data);
  endtask

  task wait_cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  // Waits until every word is sent and every context is trapped or drained, and the
  // AXI slave holds nothing.
  task wait_idle();
    int waited = 0;
    bit done;
    while (!cmd.empty()) begin
      @(posedge vif.clk);
      if (++waited > idle_timeout) begin
        fail("commands still pending at the idle timeout");
        return;
      end
    end
    do begin
      bit [31:0] status;
      wait_cycles(32);
      waited += 32;
      apb.read(APB_CTX_STATUS, status);
      done = !axi.outstanding();
      for (int c = 0; c < NUM_CTX; c++) begin
        bit [7:0] byte_c = status[8*c+:8];
        if (!byte_c[0] && !(byte_c[1] && byte_c[2])) done = 0;
      end
      if (waited > idle_timeout) begin
        fail($sformatf("not idle after %0d cycles, CTX_STATUS %08h", waited, status));
        return;
      end
    end while (!done);

    // Committed stores may reach memory late, so wait for the block itself to be idle.
    waited = 0;
    while (vif.qactive !== 1'b0) begin
      @(posedge vif.clk);
      if (++waited > 5000) begin
        fail("qactive_o still high 5,000 cycles after every context drained");
        return;
      end
    end
    while (axi.outstanding()) @(posedge vif.clk);
  endtask

  // END-OF-PROGRAM CHECKS
  task check_traps();
    bit [31:0] status;
    bit any_valid = 0;
    apb.read(APB_IRQ_STATUS, status);
    foreach (model.ctx[c]) any_valid |= model.ctx[c].trap.valid;
    if (vif.irq !== any_valid) fail($sformatf("irq_o %b, model records %0d", vif.irq, any_valid));
    for (int c = 0; c < NUM_CTX; c++) begin
      bit [31:0] word0;
      bit [31:0] inum;
      bit [31:0] info_low;
      bit [31:0] info_high;
      elk_trap_rec want = model.ctx[c].trap;
      apb.read(APB_TRAP + 16 * c, word0);
      apb.read(APB_TRAP + 16 * c + 4, inum);
      apb.read(APB_TRAP + 16 * c + 8, info_low);
      apb.read(APB_TRAP + 16 * c + 12, info_high);
      if (status[c] != want.valid)
        fail($sformatf("ctx %0d IRQ_STATUS bit %0d, model %0d", c, status[c], want.valid));
      if (word0[31] != want.valid) begin
        fail($sformatf("ctx %0d trap valid %0d, model %s", c, word0[31], want.show()));
      end else if (want.valid) begin
        longint unsigned info = {info_high[7:0], info_low};
        if (word0[2:0] != want.cause || word0[8] != want.imprecise || inum != want.inum ||
            (!want.imprecise && info != want.info) ||
            (want.imprecise && want.info != '1 && info != want.info))
          fail($sformatf(
               "ctx %0d trap cause %0d imprecise %0d inum %0d info 0x%0h, model %s",
               c,
               word0[2:0],
               word0[8],
               inum,
               info,
               want.show()
               ));
      end
    end
  endtask

  task check_commits();
    for (int c = 0; c < NUM_CTX; c++) begin
      longint unsigned count;
      apb.read64(APB_CNT_COMMITS + 8 * c, count);
      if (count != model.ctx[c].commits)
        fail($sformatf("ctx %0d CNT_COMMITS %0d, model %0d", c, count, model.ctx[c].commits));
    end
  endtask

  function void check_memory();
    int bad = mem.compare(model.mem, "scoreboard", model.writer);
    if (bad != 0) fail($sformatf("%0d memory bytes differ from the model", bad));
    if (axi.errors != 0) fail($sformatf("%0d AXI rule violations", axi.errors));
  endfunction

  // Counters the slave and the model can predict exactly, read while idle.
  bit counters_exact = 1;

  task check_counters();
    longint unsigned value;
    if (!counters_exact) return;
    apb.read64(APB_CNT_RBEATS, value);
    if (value != axi.tag_beats)
      fail($sformatf("CNT_RBEATS %0d, slave counted %0d", value, axi.tag_beats));
    apb.read64(APB_CNT_RBUSY, value);
    if (value != axi.busy_cycles)
      fail($sformatf("CNT_RBUSY %0d, slave counted %0d", value, axi.busy_cycles));
    apb.read64(APB_CNT_WALKS, value);
    if (value != axi.walks) fail($sformatf("CNT_WALKS %0d, slave counted %0d", value, axi.walks));
    for (int k = 0; k < NUM_CLASSES; k++) begin
      apb.read64(APB_CNT_CLASS + 8 * k, value);
      if (value != axi.class_beats[k])
        fail($sformatf("CNT_CLASS[%0d] %0d, slave counted %0d", k, value, axi.class_beats[k]));
    end
    if (model.qscatters != 0) begin
      apb.read64(APB_CNT_QSAT, value);
      if (value != model.qsat) fail($sformatf("CNT_QSAT %0d, model %0d", value, model.qsat));
    end
    if (model.claims.size() != 0 || model.claim_regs_used) begin
      apb.read64(ADDR_CNT_COPIES, value);
      if (value != model.copies)
        fail($sformatf("CNT_COPIES %0d, model %0d", value, model.copies));
    end
    if (!model.any_trap) begin
      apb.read64(APB_CNT_MACS, value);
      if (value != model.macs) fail($sformatf("CNT_MACS %0d, model %0d", value, model.macs));
    end
  endtask

  // Claim registers and results against the model, with the engine idle.
  task check_claim_regs();
    bit [APB_ADDR_W-1:0] addrs[$] = '{ADDR_CLAIM_CTRL, ADDR_COUNT_BASE_LO, ADDR_COUNT_BASE_HI,
                                      ADDR_FREE_BASE_LO, ADDR_FREE_BASE_HI, ADDR_FREE_SIZE,
                                      ADDR_FREE_HEAD, ADDR_FREE_TAIL};
    if (model.claims.size() == 0 && !model.claim_regs_used) return;
    for (int c = 0; c < NUM_CTX; c++) begin
      addrs.push_back(ADDR_CLAIM_RESULT + 8 * c);
      addrs.push_back(ADDR_CLAIM_RESULT + 8 * c + 4);
    end
    foreach (addrs[i]) begin
      bit [31:0] value;
      bit [31:0] want = model.claim_reg_read(addrs[i]);
      apb.read(addrs[i], value);
      if (value != want)
        fail($sformatf("claim register 0x%04h reads %08h, model %08h", addrs[i], value, want));
    end
  endtask

  task check_all(bit commits = 1);
    check_memory();
    check_traps();
    if (commits && counters_exact) check_commits();
    check_counters();
    check_claim_regs();
  endtask

  // RESUME on both sides, then the words from the recorded number on.
  task resume(int c);
    apb.write(APB_RESUME, 1 << c);
    model.resume(c);
  endtask

  function void report(string test);
    int total;
    regmon.finish();
    total = errors + apb.errors + regmon.errors;
    if (total == 0) $display("PASS %s", test);
    else $display("FAIL %s (%0d errors)", test, total);
  endfunction
endclass

// Registers that entered rename's free list, counted by a tap on the free list.
class elk_free_count;
  static longint unsigned freed;
endclass
