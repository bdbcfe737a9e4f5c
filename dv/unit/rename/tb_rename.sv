module tb_rename;
  import elk_pkg::*;

  localparam int unsigned SPARE = NUM_PREGS - NUM_AREGS * NUM_CTX;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned WATCHDOG = 300000;
  localparam int unsigned OTHERS_BOUND = MAX_GROUP_REGS * NUM_CTX;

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
  elk_ren_t                      ren;
  logic                          ren_ready;
  logic                          cmt_valid;
  elk_cmt_t                      cmt;
  logic                          map_valid;
  elk_cmt_t                      map;
  logic     [              3:0]  read_done_valid;
  elk_srcs_t [             3:0]  read_done;
  logic     [NUM_PREGS-1:0]      vrf_set;
  logic                          early_on;  // the directed case drives map commits itself
  logic                          flush_valid;
  logic     [    CTX_W-1:0]      flush_ctx;
  logic     [NUM_PREGS-1:0]      preg_pending;
  logic     [  NUM_CTX-1:0][7:0] cap_preg;
  logic     [  NUM_CTX-1:0]      preg_room;
  logic     [  NUM_CTX-1:0]      head_valid;
  logic     [  NUM_CTX-1:0][2:0] head_regs;
  logic     [  NUM_CTX-1:0]      head_take;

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
      .map_valid_i   (map_valid),
      .map_i         (map),
      .flush_valid_i (flush_valid),
      .flush_ctx_i   (flush_ctx),
      .preg_pending_i(preg_pending),
      .read_done_valid_i(read_done_valid),
      .read_done_i   (read_done),
      .vrf_set_o     (vrf_set),
      .cap_preg_i    (cap_preg),
      .head_valid_i  (head_valid),
      .head_regs_i   (head_regs),
      .head_take_i   (head_take),
      .preg_room_o   (preg_room)
  );

  // MODEL STATE
  int unsigned errors;
  int unsigned cycle;
  int unsigned renamed;
  int unsigned committed;
  int unsigned flushes;
  int unsigned deferred_seen;
  int unsigned frees;  // registers returned to the pool
  logic [PREG_W-1:0] spec_map[NUM_CTX][NUM_AREGS];
  logic [PREG_W-1:0] cmt_map[NUM_CTX][NUM_AREGS];
  logic held[NUM_PREGS];  // mapped, in flight or waiting for a burst
  logic parked[NUM_PREGS];  // released while its pending bit was high
  int unsigned pend_left[NUM_PREGS];
  int unsigned held_regs[NUM_CTX];  // renamed and not committed, counted at acceptance
  elk_uop_t rob[NUM_CTX][$];
  elk_dec_t expected[$];

  // LINE MODEL
  logic in_line[NUM_CTX];
  int unsigned join_order[NUM_CTX];
  int unsigned joins;
  int unsigned others_taken[NUM_CTX];
  int unsigned frees_in_line[NUM_CTX];
  int unsigned frees_at_take[NUM_CTX];  // frees counted while in line, at the take that ended it
  int unsigned claim_cycles;
  int unsigned claim_blocks;  // cycles in which the claim held back another context's word
  int unsigned lapses;
  int unsigned cap_waits;  // cycles a picked word waited in rename for a lowered cap
  int unsigned takes[NUM_CTX];
  logic [NUM_CTX-1:0][7:0] cap_mid;  // cap in force during the cycle
  logic [NUM_CTX-1:0][7:0] cap_seen;  // cap that rename's fit flags were computed from

  // STIMULUS CONTROLS
  logic traffic_on;
  logic commit_on;
  logic flush_on;
  logic pend_on;
  int unsigned ready_pct;
  int unsigned other_room_pct;
  int unsigned single_dst_ctx;  // NUM_CTX: random contexts and shapes
  logic ctx_on[NUM_CTX];
  int head_size[NUM_CTX];  // -1: random group
  logic stopped[NUM_CTX];  // next word held by another pool or a trap
  int commit_ctx;  // -1: none asked
  int flush_req;  // -1: none asked
  int unsigned next_inum[NUM_CTX];
  elk_dec_t script[$];  // words offered ahead of random ones
  int unsigned mapped_n[NUM_CTX];  // oldest entries whose mapping the directed case committed

  // DECODE MODEL
  logic offer_valid;  // the decode register
  elk_dec_t offer;
  logic head_present[NUM_CTX];
  elk_dec_t head[NUM_CTX];
  int unsigned last_pick;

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

  function automatic elk_dec_t random_dec(input int unsigned c);
    elk_dec_t d;
    d = '0;
    d.ctx   = CTX_W'(c);
    d.word  = {$urandom(), $urandom()};
    d.op    = OP_VADD;
    d.queue = Q_ARITH;
    if (single_dst_ctx < NUM_CTX) begin
      d.dst = '{valid: 1'b1, base: AREG_W'($urandom_range(0, NUM_AREGS - 1)), n: 3'd1};
    end else if (head_size[c] == 0) begin
      d.op    = OP_PV;
      d.src_a = random_group(1'b0);
    end else if (head_size[c] > 0) begin
      d.op = OP_GATHER;
      d.dst = '{
          valid: 1'b1,
          base: AREG_W'($urandom_range(0, NUM_AREGS - head_size[c])),
          n: 3'(head_size[c])
      };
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
      free_reg(p);
    end
  endfunction

  function automatic void free_reg(input logic [PREG_W-1:0] p);
    held[p] = 1'b0;
    frees++;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (in_line[c]) frees_in_line[c]++;
    end
  endfunction

  // Cap room of the next word as the specification states it, with the word in the decode
  // register counted against its context.
  function automatic logic cap_room(input int unsigned c, input int unsigned k);
    int unsigned pending;
    pending = (dec_valid && dec.ctx == CTX_W'(c)) ? dst_count(dec.dst) : 0;
    return (held_regs[c] == 0 && pending + k <= MAX_GROUP_REGS)
        || (held_regs[c] + pending + k <= cap_seen[c]);
  endfunction

  function automatic int holder();
    int h;
    h = -1;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (in_line[c] && (h < 0 || join_order[c] < join_order[h])) h = c;
    end
    return h;
  endfunction

  // In the traffic phases a commit also commits the mapping and ends the instruction's reads,
  // so the model frees registers as the in-order design did. The early release is driven by
  // the directed case below.
  elk_uop_t  cmt_uop;
  logic      early_map_valid;
  elk_cmt_t  early_map;
  logic      early_read_valid;
  elk_srcs_t early_read;

  always_comb begin
    read_done_valid = '0;
    for (int r = 0; r < 4; r++) read_done[r] = '0;
    if (early_on) begin
      map_valid          = early_map_valid;
      map                = early_map;
      read_done_valid[0] = early_read_valid;
      read_done[0]       = early_read;
    end else begin
      map_valid          = cmt_valid;
      map                = cmt;
      read_done_valid[0] = cmt_valid;
      read_done[0]       = ren_srcs(ren_pack(cmt_uop));
    end
  end

  // DRIVE
  always @(negedge clk) begin
    if (!rst_n) begin
      dec_valid    <= 1'b0;
      dec          <= '0;
      ren_ready    <= 1'b0;
      cmt_valid    <= 1'b0;
      cmt          <= '0;
      cmt_uop      <= '0;
      flush_valid  <= 1'b0;
      flush_ctx    <= '0;
      preg_pending <= '0;
      head_valid   <= '0;
      head_regs    <= '0;
      head_take    <= '0;
    end else begin
      logic                    do_flush;
      logic        [CTX_W-1:0] fctx;
      int unsigned             cctx;
      logic                    do_commit;
      logic                    out_free;
      int                      pick;

      // flush
      do_flush = flush_on && ($urandom_range(0, 299) == 0);
      fctx     = CTX_W'($urandom_range(0, NUM_CTX - 1));
      if (flush_req >= 0) begin
        do_flush  = 1'b1;
        fctx      = CTX_W'(flush_req);
        flush_req = -1;
      end
      flush_valid <= do_flush;
      flush_ctx   <= fctx;

      // commit the oldest instruction of a context, never the one being flushed
      do_commit = 1'b0;
      cctx      = $urandom_range(0, NUM_CTX - 1);
      if (commit_on && $urandom_range(0, 1) == 0 && rob[cctx].size() != 0) begin
        do_commit = 1'b1;
      end
      if (commit_ctx >= 0 && rob[commit_ctx].size() != 0) begin
        do_commit  = 1'b1;
        cctx       = commit_ctx;
        commit_ctx = -1;
      end
      if (do_flush && fctx == CTX_W'(cctx)) do_commit = 1'b0;
      cmt_valid <= do_commit;
      if (do_commit) begin
        elk_uop_t u;
        u = rob[cctx][0];
        cmt_uop <= u;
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
        cmt     <= '0;
        cmt_uop <= '0;
      end

      // queue heads
      for (int c = 0; c < NUM_CTX; c++) begin
        logic on;
        on = traffic_on && ctx_on[c] && (single_dst_ctx >= NUM_CTX || single_dst_ctx == c);
        if (!head_present[c] && script.size() != 0 && script[0].ctx == CTX_W'(c)) begin
          head[c]         = script.pop_front();
          head_present[c] = 1'b1;
        end else if (!head_present[c] && on && $urandom_range(0, 3) != 0) begin
          head[c]         = random_dec(c);
          head_present[c] = 1'b1;
        end
        // As in the front end, a flush reaches rename on its own port and not through this.
        head_valid[c] <= head_present[c] && !stopped[c] && ($urandom_range(
            1, 100
        ) <= other_room_pct);
        head_regs[c] <= 3'(dst_count(head[c].dst));
      end

      // decode register, withdrawn when its context is flushed
      dec_valid <= offer_valid && !(do_flush && fctx == offer.ctx);
      dec       <= offer_valid ? offer : '0;

      ren_ready <= ($urandom_range(1, 100) <= ready_pct);

      for (int p = 0; p < NUM_PREGS; p++) begin
        preg_pending[p] <= (pend_left[p] != 0);
      end

      // round-robin pick on the settled room
      #1;
      out_free = !dec_valid || dec_ready;
      pick     = -1;
      for (int step = 1; step <= NUM_CTX; step++) begin
        int unsigned c;
        c = (last_pick + step) % NUM_CTX;
        if (pick < 0 && out_free && head_valid[c] && preg_room[c]) pick = c;
      end
      head_take = '0;
      if (pick >= 0 && do_flush && fctx == CTX_W'(pick)) pick = -1;
      if (pick >= 0) begin
        head_take[pick] = 1'b1;
        last_pick       = pick;
      end
    end
  end

  // Rename registers its fit flags from the cap of the cycle before.
  always @(negedge clk) begin
    #2;
    cap_seen = cap_mid;
    cap_mid  = cap_preg;
  end

  // CHECK AND MODEL
  always @(posedge clk) begin
    if (rst_n) begin
      int   h;
      logic waiting[NUM_CTX];
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("FAIL tb_rename: watchdog after %0d cycles", cycle);
        $fatal(1, "watchdog");
      end

      // the claim, against the line as the specification builds it
      h = holder();
      if (h >= 0) claim_cycles++;
      for (int c = 0; c < NUM_CTX; c++) begin
        int unsigned k;
        k = head_regs[c];
        if (h >= 0 && c != h && k != 0 && head_valid[c]) begin
          claim_blocks++;
          if (preg_room[c]) fail($sformatf("context %0d has room while %0d holds the claim", c, h));
        end
        if (head_take[c] && k != 0 && !cap_room(c, k)) begin
          fail($sformatf("context %0d takes %0d registers past its cap %0d", c, k, cap_preg[c]));
        end
        waiting[c] = head_valid[c] && !(flush_valid && flush_ctx == CTX_W'(c)) && (k != 0) &&
            cap_room(c, k) && !head_take[c] && (in_line[c] || !preg_room[c]);
        if (others_taken[c] > OTHERS_BOUND) begin
          fail($sformatf(
               "others took %0d registers while context %0d was in line", others_taken[c], c));
        end
      end

      if (dec_valid && !dut.cap_ok) cap_waits++;

      // accepted decode
      if (dec_valid && dec_ready) begin
        expected.push_back(dec);
        next_inum[dec.ctx]++;
        held_regs[dec.ctx] += dst_count(dec.dst);
        for (int c = 0; c < NUM_CTX; c++) begin
          if (in_line[c] && dec.ctx != CTX_W'(c)) others_taken[c] += dst_count(dec.dst);
        end
        offer_valid = 1'b0;
      end

      // line update
      for (int c = 0; c < NUM_CTX; c++) begin
        if (in_line[c] && !waiting[c]) begin
          if (head_take[c]) frees_at_take[c] = frees_in_line[c];
          else lapses++;
        end
        if (!in_line[c] && waiting[c]) begin
          join_order[c]    = joins++;
          others_taken[c]  = 0;
          frees_in_line[c] = 0;
        end
        in_line[c] = waiting[c];
      end

      // renamed instruction
      if (ren_valid && ren_ready) begin
        elk_uop_t u;
        int unsigned c;
        u        = '0;
        u.psrc_a = ren.psrc_a;
        u.psrc_b = ren.psrc_b;
        u.psrc_c = ren.psrc_c;
        u.pdst   = ren.pdst;
        u.pold   = ren.pold;
        c        = ren.ctx;
        renamed++;
        if (expected.size() == 0) begin
          fail("rename output with nothing accepted");
        end else begin
          u.dec = expected.pop_front();
          if (ren_pack(u) != ren) fail("rename output out of order or changed");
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
            if (pend_on && $urandom_range(0, 2) == 0) pend_left[u.pdst[i]] = $urandom_range(1, 80);
          end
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
        if (mapped_n[c] != 0) begin
          mapped_n[c]--;
        end else begin
          for (int i = 0; i < dst_count(u.dec.dst); i++) begin
            cmt_map[c][u.dec.dst.base+i] = u.pdst[i];
            release_reg(u.pold[i]);
          end
        end
        held_regs[c] -= dst_count(u.dec.dst);
      end

      // flush
      if (flush_valid) begin
        int unsigned c;
        c = flush_ctx;
        flushes++;
        for (int k = mapped_n[c]; k < rob[c].size(); k++) begin
          for (int i = 0; i < dst_count(rob[c][k].dec.dst); i++) begin
            release_reg(rob[c][k].pdst[i]);
          end
        end
        rob[c].delete();
        mapped_n[c] = 0;
        held_regs[c] = 0;
        for (int r = 0; r < NUM_AREGS; r++) spec_map[c][r] = cmt_map[c][r];
        for (int k = expected.size() - 1; k >= 0; k--) begin
          if (expected[k].ctx == flush_ctx) expected.delete(k);
        end
        if (offer_valid && offer.ctx == flush_ctx) offer_valid = 1'b0;
        head_present[c] = 1'b0;
        next_inum[c]    = 0;
      end

      // decode takes the picked head
      for (int c = 0; c < NUM_CTX; c++) begin
        if (head_take[c]) begin
          takes[c]++;
          if (offer_valid) fail("pick while the decode register is held");
          offer           = head[c];
          offer.inum      = next_inum[c];
          offer_valid     = 1'b1;
          head_present[c] = 1'b0;
        end
      end

      // pending bits that fell release their parked registers
      for (int p = 0; p < NUM_PREGS; p++) begin
        if (parked[p] && !preg_pending[p]) begin
          parked[p] = 1'b0;
          free_reg(p);
        end
        if (pend_left[p] != 0) pend_left[p]--;
      end
    end
  end

  // PHASES
  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Caps change in mid-cycle, away from the edge at which rename samples them.
  task automatic set_cap(input int unsigned c, input int unsigned cap);
    @(negedge clk);
    cap_preg[c] = 8'(cap);
  endtask

  task automatic set_sizes(input int size);
    for (int c = 0; c < NUM_CTX; c++) head_size[c] = size;
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    flush_on   = 1'b0;
    commit_on  = 1'b1;
    ready_pct  = 100;
    for (int c = 0; c < NUM_CTX; c++) stopped[c] = 1'b0;
    other_room_pct = 100;
    while (offer_valid || expected.size() != 0) @(posedge clk);
    for (int c = 0; c < NUM_CTX; c++) begin
      while (rob[c].size() != 0 || head_present[c]) @(posedge clk);
    end
    wait_cycles(100);  // every pending burst lands
    commit_on = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_on[c] = 1'b1;
      set_cap(c, 255);
    end
    set_sizes(-1);
    wait_cycles(2);
  endtask

  // Count how many single registers the given context can rename with nothing committed.
  task automatic count_free(input int unsigned owner, output int unsigned n);
    int unsigned idle;
    int unsigned start;
    commit_on      = 1'b0;
    single_dst_ctx = owner;
    ctx_on[owner]  = 1'b1;
    set_cap(owner, 255);
    start      = renamed;
    traffic_on = 1'b1;
    idle       = 0;
    while (idle < 40) begin
      @(posedge clk);
      idle = (dec_valid && dec_ready) ? 0 : idle + 1;
    end
    traffic_on = 1'b0;
    wait_cycles(5);
    n                   = renamed - start;
    // The word left at the head found no register, and is withdrawn.
    head_present[owner] = 1'b0;
    single_dst_ctx      = NUM_CTX;
    wait_cycles(2);
  endtask

  // Take every free register with one-register words of one context.
  task automatic exhaust(input int unsigned owner, input int unsigned expect_count);
    int unsigned got;
    count_free(owner, got);
    if (got != expect_count)
      fail($sformatf("%0d registers taken, expected %0d", got, expect_count));
  endtask

  task automatic cap_test(input int unsigned c, input int unsigned cap, input int unsigned n,
                          input int unsigned expect_count);
    int unsigned start;
    commit_on = 1'b0;
    ready_pct = 100;
    set_cap(c, cap);
    start = renamed;
    for (int d = 0; d < NUM_CTX; d++) ctx_on[d] = (d == c);
    head_size[c] = n;
    traffic_on   = 1'b1;
    wait_cycles(60);
    traffic_on = 1'b0;
    if (!head_present[c]) fail($sformatf("cap %0d: context %0d has no word left waiting", cap, c));
    if (renamed - start != expect_count) begin
      fail($sformatf(
           "cap %0d with groups of %0d: %0d renamed, expected %0d",
           cap,
           n,
           renamed - start,
           expect_count
           ));
    end
    drain();
  endtask

  // A word that writes none is taken with every register gone and every cap reached.
  task automatic none_test();
    int unsigned start;
    exhaust(0, SPARE);
    for (int c = 0; c < NUM_CTX; c++) set_cap(c, 4);
    set_sizes(0);
    start      = renamed;
    traffic_on = 1'b1;
    wait_cycles(100);
    traffic_on = 1'b0;
    if (renamed - start < 20) fail($sformatf("%0d words without registers taken", renamed - start));
    drain();
  endtask

  // Context 0 waits for a group of four while the others ask for one register at a time, and
  // registers come free one at a time.
  task automatic claim_test();
    int unsigned waited;
    int unsigned first_takes;
    exhaust(NUM_CTX - 1, SPARE);
    set_sizes(1);
    head_size[0] = MAX_GROUP_REGS;
    traffic_on   = 1'b1;
    while (!in_line[0]) @(posedge clk);
    first_takes = takes[0];
    waited      = 0;
    while (takes[0] == first_takes) begin
      if (waited % 8 == 0) commit_ctx = NUM_CTX - 1;
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        fail("group of four never taken");
        break;
      end
    end
    if (frees_at_take[0] > OTHERS_BOUND + MAX_GROUP_REGS) begin
      fail($sformatf("group of four taken after %0d frees", frees_at_take[0]));
    end
    $display("claim: group of four taken after %0d frees and %0d cycles, bound %0d frees",
             frees_at_take[0], waited, OTHERS_BOUND + MAX_GROUP_REGS);
    drain();
  endtask

  // The holder leaves the line by a flush or by losing room elsewhere, and the next context
  // gets the next register.
  task automatic lapse_test(input bit by_flush);
    int unsigned waited;
    int unsigned first_takes;
    exhaust(NUM_CTX - 1, SPARE);
    set_sizes(1);
    head_size[0] = MAX_GROUP_REGS;
    for (int c = 1; c < NUM_CTX; c++) ctx_on[c] = 1'b0;
    traffic_on = 1'b1;
    while (!in_line[0]) @(posedge clk);
    ctx_on[1] = 1'b1;
    while (!in_line[1]) @(posedge clk);
    ctx_on[1] = 1'b0;
    wait_cycles(5);
    if (holder() != 0) fail("context 0 lost the claim early");
    if (by_flush) begin
      ctx_on[0] = 1'b0;
      flush_req = 0;
    end else begin
      stopped[0] = 1'b1;
    end
    wait_cycles(3);
    if (in_line[0]) fail("context 0 still in line after it stopped");
    if (holder() != 1) fail("claim did not pass to context 1");
    first_takes = takes[1];
    commit_ctx  = NUM_CTX - 1;
    waited      = 0;
    while (takes[1] == first_takes && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    if (takes[1] == first_takes) fail("context 1 not served after the claim passed");
    drain();
  endtask

  // Contexts join one after another with groups of different sizes, and are served in order.
  task automatic order_test();
    int unsigned served [$];
    int unsigned waited;
    exhaust(0, SPARE);
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_on[c]    = 1'b0;
      head_size[c] = MAX_GROUP_REGS - (c % MAX_GROUP_REGS);
    end
    traffic_on = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_on[c] = 1'b1;
      while (!in_line[c]) @(posedge clk);
      ctx_on[c] = 1'b0;
      wait_cycles(2);
    end
    waited = 0;
    while (served.size() < NUM_CTX && waited < 4000) begin
      if (waited % 6 == 0) commit_ctx = 0;
      @(posedge clk);
      waited++;
      for (int c = 0; c < NUM_CTX; c++) if (head_take[c]) served.push_back(c);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (c >= served.size() || served[c] != c) begin
        fail($sformatf("served in order %p", served));
        break;
      end
    end
    drain();
  endtask

  // A context at its cap is not in line, so the others take registers as they come free.
  task automatic cap_line_test();
    int unsigned first_takes;
    int unsigned other_takes;
    for (int c = 0; c < NUM_CTX; c++) ctx_on[c] = (c == 0);
    set_cap(0, 4);
    head_size[0] = MAX_GROUP_REGS;
    traffic_on   = 1'b1;
    wait_cycles(20);
    traffic_on = 1'b0;
    if (takes[0] == 0) fail("context 0 took no group");
    exhaust(NUM_CTX - 1, SPARE - MAX_GROUP_REGS);
    set_sizes(1);
    head_size[0] = MAX_GROUP_REGS;
    ctx_on[0]    = 1'b1;
    ctx_on[1]    = 1'b1;
    traffic_on   = 1'b1;
    first_takes  = 0;
    for (int c = 1; c < NUM_CTX; c++) first_takes += takes[c];
    for (int k = 0; k < 12; k++) begin
      commit_ctx = NUM_CTX - 1;
      wait_cycles(8);
      if (in_line[0]) fail("context 0 in line at its cap");
    end
    other_takes = 0;
    for (int c = 1; c < NUM_CTX; c++) other_takes += takes[c];
    if (other_takes - first_takes < 8) begin
      fail($sformatf("%0d words of the other contexts taken", other_takes - first_takes));
    end
    drain();
  endtask

  // A cap lowered while a picked word waits in the decode register holds that word in rename.
  task automatic cap_drop_test();
    int unsigned start;
    for (int c = 0; c < NUM_CTX; c++) ctx_on[c] = (c == 0);
    head_size[0] = MAX_GROUP_REGS;
    ready_pct    = 100;
    traffic_on   = 1'b1;
    forever begin
      @(negedge clk);
      #3;
      if (head_take[0] && held_regs[0] != 0) break;
    end
    traffic_on  = 1'b0;
    cap_preg[0] = 8'(held_regs[0]);
    start       = cap_waits;
    wait_cycles(10);
    if (cap_waits == start) fail("word not held in rename by the lowered cap");
    drain();
  endtask

  // EARLY RELEASE
  function automatic elk_dec_t alu_word(input int unsigned vd, input int unsigned vs);
    elk_dec_t d;
    d       = '0;
    d.op    = OP_VADD;
    d.queue = Q_ARITH;
    d.dst   = '{valid: 1'b1, base: AREG_W'(vd), n: 3'd1};
    d.src_a = '{valid: 1'b1, base: AREG_W'(vs), n: 3'd1};
    return d;
  endfunction

  // Commit the mapping of the oldest entry of context 0 not yet mapped.
  task automatic map_next();
    elk_uop_t u;
    u = rob[0][mapped_n[0]];
    @(negedge clk);
    early_map_valid = 1'b1;
    early_map = '{
        ctx: u.dec.ctx,
        rob: '0,
        inum: u.dec.inum,
        op: u.dec.op,
        dst: u.dec.dst,
        pdst: u.pdst,
        pold: u.pold
    };
    @(posedge clk);
    for (int i = 0; i < dst_count(u.dec.dst); i++) begin
      cmt_map[0][u.dec.dst.base+i] = u.pdst[i];
      release_reg(u.pold[i]);
    end
    mapped_n[0]++;
    @(negedge clk);
    early_map_valid = 1'b0;
  endtask

  task automatic reads_end(input elk_uop_t u);
    @(negedge clk);
    early_read_valid = 1'b1;
    early_read = ren_srcs(ren_pack(u));
    @(negedge clk);
    early_read_valid = 1'b0;
  endtask

  task automatic rename_words(input int unsigned n);
    int unsigned start;
    start = renamed;
    while (renamed < start + n) @(posedge clk);
    wait_cycles(2);
  endtask

  // A register whose overwriter has committed its mapping goes free only when its reader has
  // ended and its producer has committed. A flush clears the context's reader counts and
  // marks the written bits of mapped results whose producers it discards.
  task automatic early_test();
    elk_uop_t a;
    elk_uop_t b;
    elk_uop_t c;
    logic [PREG_W-1:0] pa;
    logic set_seen;
    early_on = 1'b1;
    for (int k = 0; k < NUM_CTX; k++) ctx_on[k] = (k == 0);
    single_dst_ctx = 0;
    ready_pct = 100;
    script.push_back(alu_word(5, 6));
    script.push_back(alu_word(5, 5));
    rename_words(2);
    a = rob[0][0];
    b = rob[0][1];
    pa = a.pdst[0];
    if (b.psrc_a[0] != pa) fail("second word does not read the first one's register");

    map_next();
    map_next();
    wait_cycles(3);
    if (!dut.deferred[pa]) fail($sformatf("register %0d not held for its reader", pa));
    if (dut.readers_q[pa] != 1)
      fail($sformatf("register %0d counts %0d readers", pa, dut.readers_q[pa]));
    reads_end(b);
    wait_cycles(3);
    if (dut.readers_q[pa] != 0) fail("reader count not back at zero");
    if (!dut.deferred[pa]) fail($sformatf("register %0d freed before its producer committed", pa));
    commit_ctx = 0;
    wait_cycles(4);
    if (dut.deferred[pa] || dut.spec[pa]) fail($sformatf("register %0d not freed", pa));

    script.push_back(alu_word(7, 5));
    rename_words(1);
    c = rob[0][1];
    if (c.psrc_a[0] != b.pdst[0]) fail("third word does not read the second one's register");
    map_next();
    flush_req = 0;
    set_seen = 1'b0;
    repeat (4) begin
      @(posedge clk);
      if (vrf_set[b.pdst[0]] && vrf_set[c.pdst[0]]) set_seen = 1'b1;
    end
    if (!set_seen) fail("written bits of the discarded mapped results not set");
    if (dut.readers_q[b.pdst[0]] != 0) fail("flush left a reader count");
    wait_cycles(4);
    if (dut.uncommitted_q[b.pdst[0]] || dut.uncommitted_q[c.pdst[0]])
      fail("flush left a producer uncommitted");
    if (dut.cmt_map_q[0][5] != b.pdst[0] || dut.cmt_map_q[0][7] != c.pdst[0])
      fail("flush lost a committed mapping");
    single_dst_ctx = NUM_CTX;
    early_on = 1'b0;
    for (int k = 0; k < NUM_CTX; k++) ctx_on[k] = 1'b1;
    drain();
  endtask

  initial begin
    int unsigned free_count;
    errors         = 0;
    cycle          = 0;
    renamed        = 0;
    committed      = 0;
    flushes        = 0;
    deferred_seen  = 0;
    frees          = 0;
    joins          = 0;
    claim_cycles   = 0;
    claim_blocks   = 0;
    lapses         = 0;
    cap_waits      = 0;
    traffic_on     = 1'b0;
    commit_on      = 1'b0;
    flush_on       = 1'b0;
    pend_on        = 1'b0;
    ready_pct      = 80;
    other_room_pct = 100;
    single_dst_ctx = NUM_CTX;
    offer_valid    = 1'b0;
    early_on       = 1'b0;
    early_map_valid = 1'b0;
    early_map      = '0;
    early_read_valid = 1'b0;
    early_read     = '0;
    commit_ctx     = -1;
    flush_req      = -1;
    last_pick      = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      cap_preg[c]      = 8'd255;
      held_regs[c]     = 0;
      next_inum[c]     = 0;
      ctx_on[c]        = 1'b1;
      head_size[c]     = -1;
      stopped[c]       = 1'b0;
      head_present[c]  = 1'b0;
      in_line[c]       = 1'b0;
      join_order[c]    = 0;
      others_taken[c]  = 0;
      frees_in_line[c] = 0;
      frees_at_take[c] = 0;
      takes[c]         = 0;
      cap_mid[c]       = 8'd255;
      cap_seen[c]      = 8'd255;
      mapped_n[c]      = 0;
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
    count_free(0, free_count);
    if (free_count != SPARE)
      fail($sformatf("%0d registers free after reset, expected %0d", free_count, SPARE));
    drain();

    // room sized by the word, and caps
    cap_test(1 % NUM_CTX, 8, 4, 2);
    cap_test(0, 2, 4, 1);
    cap_test(NUM_CTX - 1, 6, 2, 3);
    cap_test(0, 9, 1, 9);
    cap_test(1 % NUM_CTX, 10, 3, 3);
    none_test();
    cap_drop_test();

    // release once readers end and producers commit
    early_test();

    // the line and its claim
    claim_test();
    lapse_test(1'b1);
    lapse_test(1'b0);
    order_test();
    cap_line_test();

    // random traffic with commits, flushes, pending bursts and pools that run out
    pend_on    = 1'b1;
    traffic_on = 1'b1;
    commit_on  = 1'b1;
    flush_on   = 1'b1;
    for (int k = 0; k < 4; k++) begin
      ready_pct      = 50 + 15 * k;
      other_room_pct = (k == 1) ? 70 : 100;
      for (int c = 0; c < NUM_CTX; c++) set_cap(c, (k == 2) ? $urandom_range(4, 24) : 255);
      wait_cycles(RANDOM_CYCLES / 4);
    end
    drain();

    // nothing leaked
    count_free(0, free_count);
    if (free_count != SPARE)
      fail($sformatf("%0d registers free after traffic, expected %0d", free_count, SPARE));
    drain();

    if (deferred_seen == 0) fail("no release was ever deferred");
    if (flushes == 0) fail("no flush happened");
    if (claim_blocks == 0) fail("the claim never held back another context");
    if (lapses == 0) fail("no claim ever lapsed");
    if (cap_waits == 0) fail("no word ever waited in rename for cap room");
    $display("renamed %0d, committed %0d, flushes %0d, deferred releases %0d", renamed, committed,
             flushes, deferred_seen);
    $display("claim held %0d cycles, held back another context %0d times, lapsed %0d times",
             claim_cycles, claim_blocks, lapses);
    if (errors == 0) $display("PASS tb_rename");
    else $display("FAIL tb_rename: %0d errors", errors);
    $finish;
  end

endmodule
