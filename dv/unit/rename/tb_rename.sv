// Directed and random testbench for register rename against a map and free-list model.
module tb_rename;
  import elk_pkg::*;

  localparam int unsigned SPARE = NUM_PREGS - NUM_AREGS * NUM_CTX;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned WATCHDOG = 200000;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  logic                          dec_valid;
  elk_dec_t                      dec;
  logic                          dec_ready;
  logic                          ren_valid;
  elk_uop_t                      ren;
  logic                          ren_ready;
  logic                          cmt_valid;
  elk_cmt_t                      cmt;
  logic                          flush_valid;
  logic     [    CTX_W-1:0]      flush_ctx;
  logic     [NUM_PREGS-1:0]      preg_pending;
  logic     [  NUM_CTX-1:0][7:0] cap_preg;
  logic     [  NUM_CTX-1:0]      preg_room;

  elk_rename dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .dec_valid_i   (dec_valid),
      .dec_i         (dec),
      .dec_ready_o   (dec_ready),
      .ren_valid_o   (ren_valid),
      .ren_o         (ren),
      .ren_ready_i   (ren_ready),
      .cmt_valid_i   (cmt_valid),
      .cmt_i         (cmt),
      .flush_valid_i (flush_valid),
      .flush_ctx_i   (flush_ctx),
      .preg_pending_i(preg_pending),
      .cap_preg_i    (cap_preg),
      .preg_room_o   (preg_room)
  );

  // MODEL STATE
  int unsigned errors;
  int unsigned cycle;
  int unsigned renamed;
  int unsigned committed;
  int unsigned flushes;
  int unsigned deferred_seen;
  logic [PREG_W-1:0] spec_map[NUM_CTX][NUM_AREGS];
  logic [PREG_W-1:0] cmt_map[NUM_CTX][NUM_AREGS];
  logic held[NUM_PREGS];  // mapped, in flight or waiting for a burst
  logic parked[NUM_PREGS];  // released while its pending bit was high
  int unsigned pend_left[NUM_PREGS];
  int unsigned held_regs[NUM_CTX];  // renamed and not committed, as seen at the output
  elk_uop_t rob[NUM_CTX][$];
  elk_dec_t expected[$];
  int unsigned expected_cap[$];  // cap in force when the instruction was taken

  // STIMULUS CONTROLS
  logic traffic_on;
  logic commit_on;
  logic flush_on;
  int unsigned ready_pct;
  int unsigned single_dst_ctx;  // NUM_CTX: random contexts and shapes
  logic offer_valid;
  elk_dec_t offer;
  int unsigned next_inum[NUM_CTX];

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic elk_areg_grp_t random_group(input bit single);
    elk_areg_grp_t g;
    g.valid = ($urandom_range(0, 3) != 0);
    g.n     = single ? 3'd1 : 3'($urandom_range(1, 4));
    g.base  = AREG_W'($urandom_range(0, NUM_AREGS - g.n));
    if (!g.valid) g = '0;
    return g;
  endfunction

  function automatic elk_dec_t random_dec();
    elk_dec_t d;
    int unsigned c;
    d = '0;
    c = (single_dst_ctx < NUM_CTX) ? single_dst_ctx : $urandom_range(0, NUM_CTX - 1);
    d.ctx   = CTX_W'(c);
    d.inum  = next_inum[c];
    d.word  = {$urandom(), $urandom()};
    d.op    = OP_VADD;
    d.queue = Q_ARITH;
    if (single_dst_ctx < NUM_CTX) begin
      d.dst = '{valid: 1'b1, base: AREG_W'($urandom_range(0, NUM_AREGS - 1)), n: 3'd1};
    end else begin
      d.src_a = random_group(1'b0);
      d.src_b = random_group($urandom_range(0, 1) == 0);
      d.src_c = random_group(1'b1);
      d.dst   = random_group(1'b0);
      // overlap a source with the destination now and then
      if (d.dst.valid && $urandom_range(0, 3) == 0) begin
        d.src_a = d.dst;
      end
    end
    return d;
  endfunction

  function automatic int unsigned dst_count(input elk_areg_grp_t g);
    return g.valid ? int'(g.n) : 0;
  endfunction

  // Return a register to the pool, or park it until its pending bit falls.
  function automatic void release_reg(input logic [PREG_W-1:0] p);
    if (!held[p]) begin
      fail($sformatf("release of register %0d that is not held", p));
    end
    if (preg_pending[p]) begin
      parked[p] = 1'b1;
      deferred_seen++;
    end else begin
      held[p] = 1'b0;
    end
  endfunction

  // DRIVE
  always @(negedge clk) begin
    if (!rst_n) begin
      dec_valid    <= 1'b0;
      dec          <= '0;
      ren_ready    <= 1'b0;
      cmt_valid    <= 1'b0;
      cmt          <= '0;
      flush_valid  <= 1'b0;
      flush_ctx    <= '0;
      preg_pending <= '0;
    end else begin
      logic                    do_flush;
      logic        [CTX_W-1:0] fctx;
      int unsigned             cctx;
      logic                    do_commit;

      // flush
      do_flush = flush_on && ($urandom_range(0, 299) == 0);
      fctx     = CTX_W'($urandom_range(0, NUM_CTX - 1));
      flush_valid <= do_flush;
      flush_ctx   <= fctx;

      // commit the oldest instruction of a context, never the one being flushed
      do_commit = 1'b0;
      cctx      = $urandom_range(0, NUM_CTX - 1);
      if (commit_on && $urandom_range(
              0, 1
          ) == 0 && rob[cctx].size() != 0 && !(do_flush && fctx == CTX_W'(cctx))) begin
        do_commit = 1'b1;
      end
      cmt_valid <= do_commit;
      if (do_commit) begin
        elk_uop_t u;
        u = rob[cctx][0];
        cmt <= '{
            ctx: u.dec.ctx,
            rob: '0,
            inum: u.dec.inum,
            op: u.dec.op,
            dst: u.dec.dst,
            pdst: u.pdst,
            pold: u.pold
        };
      end else begin
        cmt <= '0;
      end

      // decoded instruction, withdrawn when its context is flushed
      if (!offer_valid && traffic_on && $urandom_range(0, 3) != 0) begin
        offer       = random_dec();
        offer_valid = 1'b1;
      end
      dec_valid <= offer_valid && !(do_flush && fctx == offer.ctx);
      dec       <= offer_valid ? offer : '0;

      ren_ready <= ($urandom_range(1, 100) <= ready_pct);

      for (int p = 0; p < NUM_PREGS; p++) begin
        preg_pending[p] <= (pend_left[p] != 0);
      end
    end
  end

  // CHECK AND MODEL
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("FAIL tb_rename: watchdog after %0d cycles", cycle);
        $fatal(1, "watchdog");
      end

      // room promises the cap margin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (preg_room[c] && held_regs[c] != 0 && held_regs[c] + ROOM_MARGIN > cap_preg[c]) begin
          fail($sformatf(
               "context %0d room high with %0d held, cap %0d", c, held_regs[c], cap_preg[c]));
        end
      end

      // accepted decode
      if (dec_valid && dec_ready) begin
        expected.push_back(dec);
        expected_cap.push_back(cap_preg[dec.ctx]);
        next_inum[dec.ctx]++;
        offer_valid = 1'b0;
      end

      // renamed instruction
      if (ren_valid && ren_ready) begin
        elk_uop_t u;
        int unsigned c;
        int unsigned cap;
        u   = ren;
        c   = u.dec.ctx;
        cap = 255;
        renamed++;
        if (expected.size() == 0) begin
          fail("rename output with nothing accepted");
        end else begin
          if (expected[0] != u.dec) fail("rename output out of order or changed");
          void'(expected.pop_front());
          cap = expected_cap.pop_front();
        end
        for (int i = 0; i < MAX_GROUP_REGS; i++) begin
          if (u.dec.src_a.valid && i < u.dec.src_a.n
              && u.psrc_a[i] != spec_map[c][u.dec.src_a.base+i]) begin
            fail($sformatf(
                 "psrc_a[%0d] %0d, expected %0d", i, u.psrc_a[i], spec_map[c][u.dec.src_a.base+i]));
          end
          if (u.dec.src_b.valid && i < u.dec.src_b.n
              && u.psrc_b[i] != spec_map[c][u.dec.src_b.base+i]) begin
            fail($sformatf(
                 "psrc_b[%0d] %0d, expected %0d", i, u.psrc_b[i], spec_map[c][u.dec.src_b.base+i]));
          end
        end
        if (u.dec.src_c.valid && u.psrc_c != spec_map[c][u.dec.src_c.base]) begin
          fail("psrc_c mismatch");
        end
        if (dst_count(u.dec.dst) != 0) begin
          if (held_regs[c] != 0 && held_regs[c] + dst_count(u.dec.dst) > cap) begin
            fail($sformatf(
                 "context %0d over its cap: %0d held, %0d more, cap %0d",
                 c,
                 held_regs[c],
                 dst_count(
                     u.dec.dst
                 ),
                 cap
                 ));
          end
          for (int i = 0; i < u.dec.dst.n; i++) begin
            if (u.pold[i] != spec_map[c][u.dec.dst.base+i]) begin
              fail($sformatf(
                   "pold[%0d] %0d, expected %0d", i, u.pold[i], spec_map[c][u.dec.dst.base+i]));
            end
            if (held[u.pdst[i]]) begin
              fail($sformatf("register %0d allocated while held", u.pdst[i]));
            end
            for (int j = 0; j < i; j++) begin
              if (u.pdst[j] == u.pdst[i]) fail("same register allocated twice");
            end
          end
          for (int i = 0; i < u.dec.dst.n; i++) begin
            held[u.pdst[i]] = 1'b1;
            spec_map[c][u.dec.dst.base+i] = u.pdst[i];
            // a gather keeps bursts pending on its registers for a while
            if ($urandom_range(0, 2) == 0) pend_left[u.pdst[i]] = $urandom_range(1, 80);
          end
          held_regs[c] += dst_count(u.dec.dst);
        end
        rob[c].push_back(u);
      end

      // commit
      if (cmt_valid) begin
        elk_uop_t u;
        int unsigned c;
        c = cmt.ctx;
        u = rob[c].pop_front();
        committed++;
        for (int i = 0; i < dst_count(u.dec.dst); i++) begin
          cmt_map[c][u.dec.dst.base+i] = u.pdst[i];
          release_reg(u.pold[i]);
        end
        held_regs[c] -= dst_count(u.dec.dst);
      end

      // flush
      if (flush_valid) begin
        int unsigned c;
        c = flush_ctx;
        flushes++;
        for (int k = 0; k < rob[c].size(); k++) begin
          for (int i = 0; i < dst_count(rob[c][k].dec.dst); i++) begin
            release_reg(rob[c][k].pdst[i]);
          end
        end
        rob[c].delete();
        held_regs[c] = 0;
        for (int r = 0; r < NUM_AREGS; r++) spec_map[c][r] = cmt_map[c][r];
        for (int k = expected.size() - 1; k >= 0; k--) begin
          if (expected[k].ctx == flush_ctx) begin
            expected.delete(k);
            expected_cap.delete(k);
          end
        end
        if (offer_valid && offer.ctx == flush_ctx) offer_valid = 1'b0;
        next_inum[c] = 0;
      end

      // pending bits that fell release their parked registers
      for (int p = 0; p < NUM_PREGS; p++) begin
        if (parked[p] && !preg_pending[p]) begin
          parked[p] = 1'b0;
          held[p]   = 1'b0;
        end
        if (pend_left[p] != 0) pend_left[p]--;
      end
    end
  end

  // PHASES
  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    flush_on   = 1'b0;
    commit_on  = 1'b1;
    ready_pct  = 100;
    while (offer_valid || expected.size() != 0) @(posedge clk);
    for (int c = 0; c < NUM_CTX; c++) begin
      while (rob[c].size() != 0) @(posedge clk);
    end
    wait_cycles(100);  // every pending burst lands
  endtask

  // Count how many single registers can be renamed with nothing committed.
  task automatic count_free(output int unsigned n);
    int unsigned idle;
    int unsigned start;
    commit_on      = 1'b0;
    single_dst_ctx = 0;
    for (int c = 0; c < NUM_CTX; c++) cap_preg[c] = 8'd255;
    start      = renamed;
    traffic_on = 1'b1;
    idle       = 0;
    while (idle < 40) begin
      @(posedge clk);
      idle = (dec_valid && dec_ready) ? 0 : idle + 1;
    end
    traffic_on = 1'b0;
    wait_cycles(5);
    n              = renamed - start;
    single_dst_ctx = NUM_CTX;
  endtask

  task automatic cap_test(input int unsigned c, input int unsigned cap, input int unsigned n,
                          input int unsigned expect_count);
    int unsigned start;
    commit_on      = 1'b0;
    ready_pct      = 100;
    cap_preg[c]    = 8'(cap);
    start          = renamed;
    single_dst_ctx = NUM_CTX;
    // offer groups of n registers to context c only
    for (int k = 0; k < 6; k++) begin
      while (offer_valid) @(negedge clk);
      @(negedge clk);
      offer       = '0;
      offer.ctx   = CTX_W'(c);
      offer.inum  = next_inum[c];
      offer.op    = OP_GATHER;
      offer.queue = Q_LOAD;
      offer.dst   = '{valid: 1'b1, base: AREG_W'(4 * k), n: 3'(n)};
      offer_valid = 1'b1;
      if (k >= expect_count) begin
        wait_cycles(30);
        if (offer_valid == 1'b0) fail($sformatf("cap %0d passed on context %0d", cap, c));
        break;
      end
    end
    wait_cycles(5);
    if (renamed - start != expect_count) begin
      fail($sformatf(
           "cap %0d with groups of %0d: %0d renamed, expected %0d",
           cap,
           n,
           renamed - start,
           expect_count
           ));
    end
    commit_on = 1'b1;
    while (offer_valid || expected.size() != 0 || rob[c].size() != 0) @(posedge clk);
    cap_preg[c] = 8'd255;
  endtask

  initial begin
    int unsigned free_count;
    errors         = 0;
    cycle          = 0;
    renamed        = 0;
    committed      = 0;
    flushes        = 0;
    deferred_seen  = 0;
    traffic_on     = 1'b0;
    commit_on      = 1'b0;
    flush_on       = 1'b0;
    ready_pct      = 80;
    single_dst_ctx = NUM_CTX;
    offer_valid    = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      cap_preg[c]  = 8'd255;
      held_regs[c] = 0;
      next_inum[c] = 0;
      for (int r = 0; r < NUM_AREGS; r++) begin
        spec_map[c][r] = PREG_W'(NUM_AREGS * c + r);
        cmt_map[c][r]  = PREG_W'(NUM_AREGS * c + r);
      end
    end
    for (int p = 0; p < NUM_PREGS; p++) begin
      held[p]      = (p < NUM_AREGS * NUM_CTX);
      parked[p]    = 1'b0;
      pend_left[p] = 0;
    end

    rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;

    // every spare register can be allocated after reset
    count_free(free_count);
    if (free_count != SPARE)
      fail($sformatf("%0d registers free after reset, expected %0d", free_count, SPARE));
    drain();

    // caps
    cap_test(1 % NUM_CTX, 8, 4, 2);
    cap_test(0, 2, 4, 1);
    cap_test(NUM_CTX - 1, 6, 2, 3);

    // random traffic with commits, flushes and pending bursts
    traffic_on = 1'b1;
    commit_on  = 1'b1;
    flush_on   = 1'b1;
    for (int k = 0; k < 4; k++) begin
      ready_pct = 50 + 15 * k;
      for (int c = 0; c < NUM_CTX; c++) cap_preg[c] = (k == 2) ? 8'($urandom_range(4, 24)) : 8'd255;
      wait_cycles(RANDOM_CYCLES / 4);
    end
    drain();

    // nothing leaked
    count_free(free_count);
    if (free_count != SPARE)
      fail($sformatf("%0d registers free after traffic, expected %0d", free_count, SPARE));
    drain();

    if (deferred_seen == 0) fail("no release was ever deferred");
    if (flushes == 0) fail("no flush happened");
    $display("renamed %0d, committed %0d, flushes %0d, deferred releases %0d", renamed, committed,
             flushes, deferred_seen);
    if (errors == 0) $display("PASS tb_rename");
    else $display("FAIL tb_rename: %0d errors", errors);
    $finish;
  end

endmodule
