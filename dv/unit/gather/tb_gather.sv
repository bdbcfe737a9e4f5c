module tb_gather;

  import elk_pkg::*;
  import elk_mem_pkg::*;

  localparam int unsigned RANDOM_INSTR = 1500;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned XL_LAT = 2;  // longest translator latency modelled
  localparam int unsigned SEQ_LEN = 1000;
  localparam int unsigned BAD_BLOCK = 40;  // invalid block-table entry of every sequence
  localparam int unsigned PAGE_SHIFT = 16;
  localparam int unsigned V_OFF = 8;  // 4 KiB units
  localparam int unsigned GB = GROUP_BYTES;
  localparam int unsigned RB = REG_BYTES;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                          gi_valid;
  elk_uop_t                      gi;
  logic                          gi_ready;
  logic                          xl_req_valid;
  elk_xl_req_t                   xl_req;
  logic                          xl_req_ready;
  logic                          xl_rsp_valid;
  elk_xl_rsp_t                   xl_rsp;
  logic                          walk_done_valid;
  logic         [    WALK_W-1:0] walk_done;
  logic                          bq_valid;
  elk_burst_t                    bq;
  logic                          bq_ready;
  logic                          grant_valid;
  elk_grant_t                    grant;
  logic                          tag_avail;
  logic         [     TAG_W-1:0] tag_free_id;
  logic                          slot_ret_valid;
  logic         [   CLASS_W-1:0] slot_ret_class;
  logic                          beat_ret_valid;
  logic         [   CLASS_W-1:0] beat_ret_class;
  logic                          rvalid;
  logic         [  AXI_ID_W-1:0] rid;
  logic         [AXI_DATA_W-1:0] rdata;
  logic         [           1:0] rresp;
  logic                          rlast;
  logic                          rready;
  logic                          vrf_wr_valid;
  elk_vrf_wr_t                   vrf_wr;
  logic                          gq_done_valid;
  logic         [   CLASS_W-1:0] gq_done_class;
  logic         [       TAG_W:0] cnt_tags_used;
  logic                          cpl_valid;
  elk_cpl_t                      cpl;
  logic                          rd_err_valid;
  logic         [     CTX_W-1:0] rd_err_ctx;
  logic         [    ADDR_W-1:0] rd_err_info;
  logic         [ NUM_PREGS-1:0] preg_pending;
  logic                          cmt_valid;
  elk_cmt_t                      cmt;
  logic                          flush_valid;
  logic         [     CTX_W-1:0] flush_ctx;
  elk_ord_g2s_t                  ord_g2s;
  elk_ord_s2g_t                  ord_s2g;
  logic                          xl_stall;
  logic                          idle;

  elk_gather dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .gi_valid_i       (gi_valid),
      .gi_i             (gi),
      .gi_ready_o       (gi_ready),
      .xl_req_valid_o   (xl_req_valid),
      .xl_req_o         (xl_req),
      .xl_req_last_block_o(),
      .xl_req_ready_i   (xl_req_ready),
      .xl_rsp_valid_i   (xl_rsp_valid),
      .xl_rsp_i         (xl_rsp),
      .walk_done_valid_i(walk_done_valid),
      .walk_done_i      (walk_done),
      .bq_valid_o       (bq_valid),
      .bq_o             (bq),
      .bq_ready_i       (bq_ready),
      .grant_valid_i    (grant_valid),
      .grant_i          (grant),
      .tag_avail_o      (tag_avail),
      .tag_free_id_o    (tag_free_id),
      .slot_ret_valid_o (slot_ret_valid),
      .slot_ret_class_o (slot_ret_class),
      .beat_ret_valid_o (beat_ret_valid),
      .beat_ret_class_o (beat_ret_class),
      .rvalid_i         (rvalid),
      .rid_i            (rid),
      .rdata_i          (rdata),
      .rresp_i          (rresp),
      .rlast_i          (rlast),
      .rready_o         (rready),
      .vrf_wr_valid_o   (vrf_wr_valid),
      .vrf_wr_o         (vrf_wr),
      .cpl_valid_o      (cpl_valid),
      .cpl_o            (cpl),
      .rd_err_valid_o   (rd_err_valid),
      .rd_err_ctx_o     (rd_err_ctx),
      .rd_err_info_o    (rd_err_info),
      .preg_pending_o   (preg_pending),
      .cmt_valid_i      (cmt_valid),
      .cmt_i            (cmt),
      .flush_valid_i    (flush_valid),
      .flush_ctx_i      (flush_ctx),
      .ord_o            (ord_g2s),
      .ord_i            (ord_s2g),
      .gq_done_valid_o  (gq_done_valid),
      .gq_done_class_o  (gq_done_class),
      .cnt_xl_stall_o   (xl_stall),
      .cnt_tags_used_o  (cnt_tags_used),
      .idle_o           (idle)
  );

  // ERRORS
  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // MEMORY AND BLOCK TABLE
  function automatic logic [GROUP_W-1:0] mem_data(logic [ADDR_W-1:0] addr);
    logic [GROUP_W-1:0] data;
    for (int w = 0; w < GROUP_W / 32; w++) begin
      data[32*w+:32] = (addr[31:0] * 32'h9e3779b1) ^ (32'(w) * 32'h85ebca6b) ^
                       {24'd0, addr[39:32]} ^ 32'h5a5a0000;
    end
    return data;
  endfunction

  int unsigned frame_tab [NUM_CTX][64];
  int unsigned kscale_tab[NUM_CTX][64];
  int unsigned vscale_tab[NUM_CTX][64];

  // INSTRUCTIONS
  typedef enum int {
    I_LOAD,
    I_GATHER,
    I_SGATHER
  } kind_e;

  class instr_c;
    int                          id;
    kind_e                       kind;
    int                          ctx;
    int                          rob;
    int                          inum;
    int                          nregs;
    int                          pregs                                   [ 4];
    logic          [       63:0] word;
    elk_cfg_snap_t               cfg;
    elk_trap_e                   exp_trap;
    logic          [ ADDR_W-1:0] exp_info;
    bit                          completed;
    bit                          committed;
    bit                          squashed;
    bit                          released;
    bit                          abandoned;  // in flight when reset came
    int                          squash_cycle;
    // per group of the group: expected content
    bit                          is_data                                 [16];
    logic          [ ADDR_W-1:0] g_addr                                  [16];
    logic          [GROUP_W-1:0] g_value                                 [16];
    bit                          written                                 [16];
    bit                          arrived                                 [16];
    bit                          tainted                                 [16];
  endclass

  instr_c all_instr [        $];
  instr_c ctx_order [  NUM_CTX] [$];
  instr_c preg_owner[NUM_PREGS];
  bit     preg_free [NUM_PREGS];
  bit     rob_free  [  NUM_ROB];
  int     next_inum [  NUM_CTX];

  function automatic void model_groups(instr_c in);
    int tb_shift;
    int tok_bytes;
    int t0;
    int nt;
    int head;
    bit v_sel;
    tb_shift  = (in.cfg.fmt == KV_BF16) ? 8 : 7;
    tok_bytes = 1 << tb_shift;
    t0        = in.word[15:0];
    nt        = in.word[23:16];
    head      = in.word[30:27];
    v_sel     = in.word[31];
    for (int g = 0; g < 4 * in.nregs; g++) begin
      int pos;
      pos = g * GB;
      in.is_data[g] = 1'b0;
      in.g_value[g] = '0;
      unique case (in.kind)
        I_LOAD: begin
          in.is_data[g] = 1'b1;
          in.g_addr[g]  = {in.word[33:0], 6'd0} + ADDR_W'(pos);
          in.g_value[g] = mem_data(in.g_addr[g]);
        end
        I_GATHER: begin
          int j;
          j = pos >> tb_shift;
          if (j < nt) begin
            int t;
            t = t0 + j;
            in.is_data[g] = 1'b1;
            in.g_addr[g]  = (ADDR_W'(frame_tab[in.ctx][t>>4]) << PAGE_SHIFT) +
                            (ADDR_W'(v_sel ? V_OFF : 0) << 12) +
                            (ADDR_W'(head) << in.cfg.geom.head_shift) +
                            ADDR_W'((t & 15) * tok_bytes) + ADDR_W'(pos % tok_bytes);
            in.g_value[g] = mem_data(in.g_addr[g]);
          end
        end
        default: begin
          for (int e = 0; e < GB / 2; e++) begin
            int i;
            i = g * (GB / 2) + e;
            if (i < nt) begin
              in.g_value[g][16*e+:16] = v_sel ? 16'(vscale_tab[in.ctx][(t0+i)>>4]) :
                                                16'(kscale_tab[in.ctx][(t0+i)>>4]);
            end
          end
        end
      endcase
    end
  endfunction

  function automatic instr_c new_instr(int ctx, kind_e kind, bit corner);
    instr_c in;
    int tb_shift;
    int cap;
    int nt;
    int t0;
    in                     = new();
    in.id                  = all_instr.size();
    in.kind                = kind;
    in.ctx                 = ctx;
    in.inum                = next_inum[ctx];
    in.cfg                 = '0;
    in.cfg.fmt             = ($urandom_range(0, 1) == 0) ? KV_BF16 : KV_INT8;
    in.cfg.seq.id          = SEQ_ID_W'(ctx);
    in.cfg.seq.len         = TOKEN_W'(SEQ_LEN);
    in.cfg.geom.page_shift = 5'(PAGE_SHIFT);
    in.cfg.geom.head_shift = 5'($urandom_range(10, 12));
    in.cfg.geom.k_off      = 8'd0;
    in.cfg.geom.v_off      = 8'(V_OFF);
    in.cfg.qos_class       = CLASS_W'($urandom_range(0, NUM_CLASSES - 1));
    in.exp_trap            = TRAP_NONE;
    in.exp_info            = '0;
    in.word                = '0;
    tb_shift               = (in.cfg.fmt == KV_BF16) ? 8 : 7;
    unique case (kind)
      I_LOAD: begin
        in.nregs = $urandom_range(1, 4);
        in.word[63:58] = OP_LOAD;
        in.word[33:0] = 34'($urandom_range(0, 32'h00ff_ffff));
      end
      I_GATHER: begin
        do begin
          in.nregs = $urandom_range(1, 4);
        end while (((in.nregs * RB) >> tb_shift) == 0 || ((in.nregs * RB) % (1 << tb_shift)) != 0);
        cap = (in.nregs * RB) >> tb_shift;
        nt  = $urandom_range(1, cap);
        t0  = $urandom_range(0, SEQ_LEN - nt);
        if ($urandom_range(0, 30) == 0) t0 = SEQ_LEN - nt + $urandom_range(1, 3);
        in.word[63:58] = OP_GATHER;
        in.word[31]    = $urandom_range(0, 1);
        in.word[30:27] = 4'($urandom_range(0, 15));
        in.word[23:16] = 8'(nt);
        in.word[15:0]  = 16'(t0);
      end
      default: begin
        in.nregs = 1;
        nt = $urandom_range(1, RB / 2);
        t0 = $urandom_range(0, SEQ_LEN - nt);
        in.word[63:58] = OP_SGATHER;
        in.word[31]    = $urandom_range(0, 1);
        in.word[23:16] = 8'(nt);
        in.word[15:0]  = 16'(t0);
      end
    endcase
    if (corner) begin
      in.kind        = I_LOAD;
      in.nregs       = 4;
      in.word        = '0;
      in.word[63:58] = OP_LOAD;
      in.word[33:0]  = 34'($urandom_range(0, 32'h00ff_ffff));
    end
    in.word[37:36] = 2'(in.nregs - 1);
    if (in.kind != I_LOAD) begin
      t0 = in.word[15:0];
      nt = in.word[23:16];
      if (t0 + nt > SEQ_LEN) begin
        in.exp_trap = TRAP_BOUNDS;
        in.exp_info = ADDR_W'(t0);
      end else if ((t0 >> 4) <= BAD_BLOCK && ((t0 + nt - 1) >> 4) >= BAD_BLOCK) begin
        in.exp_trap = TRAP_BT_FAULT;
        in.exp_info = ADDR_W'(BAD_BLOCK);
      end
    end
    return in;
  endfunction

  // TRANSLATOR MODEL
  // Fixed latency; the first lookup of an uncached block misses and joins or starts a walk.
  bit          cached                                        [  NUM_CTX] [64];
  int          walk_end                                      [NUM_WALKS];
  bit          walk_busy                                     [NUM_WALKS];
  int          xl_lat;  // one or two cycles, fixed for a run
  elk_xl_rsp_t xl_pipe                                       [   XL_LAT];
  bit          xl_pipe_v                                     [   XL_LAT];

  function automatic elk_xl_rsp_t translate(elk_xl_req_t req);
    elk_xl_rsp_t rsp;
    int c;
    int b;
    c   = req.ctx;
    b   = req.block;
    rsp = '0;
    if (b >= 64 || b == BAD_BLOCK) begin
      rsp.status = XL_FAULT;
    end else if (!cached[c][b] && $urandom_range(0, 3) == 0) begin
      int w;
      w = $urandom_range(0, NUM_WALKS - 1);
      rsp.status = XL_MISS;
      n_miss++;
      rsp.walk = WALK_W'(w);
      if (!walk_busy[w]) begin
        walk_busy[w] = 1'b1;
        walk_end[w]  = cycle + $urandom_range(5, 60);
      end
      cached[c][b] = 1'b1;
    end else begin
      rsp.status  = XL_HIT;
      rsp.frame   = FRAME_W'(frame_tab[c][b]);
      rsp.k_scale = 16'(kscale_tab[c][b]);
      rsp.v_scale = 16'(vscale_tab[c][b]);
    end
    return rsp;
  endfunction

  // SCHEDULER MODEL
  typedef struct {
    elk_burst_t burst;
    int         instr;
    int         accepted;
  } qentry_t;

  qentry_t sched_q[$];

  typedef struct {
    bit         busy;
    elk_burst_t burst;
    int         instr;
    int         sent;
    int         due;
    bit         err[4];
    int         grant_cycle;
    int         arr_cycle[4];
  } tag_t;

  tag_t tags[NUM_TAGS];
  int grants_by_class[NUM_CLASSES];
  int slots_by_class[NUM_CLASSES];
  int beats_by_class[NUM_CLASSES];
  int credits_by_class[NUM_CLASSES];
  int err_expect[$];
  int n_miss = 0;
  int n_fault = 0;
  int n_bounds = 0;
  int n_errors = 0;
  int n_zero = 0;
  int n_split = 0;
  int n_flush = 0;  // instruction ids of error beats still to be reported

  bit hold_r = 1'b0;  // R source paused
  bit no_flush = 1'b0;
  bit no_commit = 1'b0;
  int merge_hold = 0;

  function automatic instr_c find_live(int ctx, int rob);
    foreach (ctx_order[ctx][i]) begin
      if (ctx_order[ctx][i].rob == rob) return ctx_order[ctx][i];
    end
    return null;
  endfunction

  // SQUASH AND COMMIT
  function automatic void squash_ctx(int c);
    while (ctx_order[c].size() > 0) begin
      instr_c in;
      in               = ctx_order[c].pop_back();
      in.squashed      = 1'b1;
      in.squash_cycle  = cycle;
      rob_free[in.rob] = 1'b1;
    end
    for (int i = sched_q.size() - 1; i >= 0; i--) begin
      if (sched_q[i].burst.ctx == CTX_W'(c) && !sched_q[i].burst.committed) sched_q.delete(i);
    end
  endfunction

  function automatic void commit_instr(instr_c in);
    void'(ctx_order[in.ctx].pop_front());
    in.committed = 1'b1;
    rob_free[in.rob] = 1'b1;
    foreach (sched_q[i]) begin
      if (sched_q[i].burst.ctx == CTX_W'(in.ctx) && sched_q[i].burst.rob == ROB_W'(in.rob)) begin
        sched_q[i].burst.committed = 1'b1;
      end
    end
  endfunction

  // A register returns to the free list when its instruction is finished and no burst targets it.
  function automatic void release_regs();
    foreach (all_instr[k]) begin
      instr_c in;
      bit done;
      in = all_instr[k];
      if (in.released) continue;
      done = in.squashed;
      if (in.committed) begin
        done = 1'b1;
        for (int g = 0; g < 4 * in.nregs; g++) begin
          if (in.exp_trap == TRAP_NONE && !in.written[g]) done = 1'b0;
        end
      end
      if (!done) continue;
      for (int r = 0; r < in.nregs; r++) begin
        if (preg_pending[in.pregs[r]]) done = 1'b0;
      end
      if (!done) continue;
      in.released = 1'b1;
      for (int r = 0; r < in.nregs; r++) begin
        preg_free[in.pregs[r]]  = 1'b1;
        preg_owner[in.pregs[r]] = null;
      end
    end
  endfunction

  // SAMPLING AT THE CLOCK EDGE
  bit gi_sent;

  always @(posedge clk) begin
    if (rst_n) begin
      // grant
      if (grant_valid) begin
        int t;
        instr_c prev;
        t = grant.tag;
        if (tags[t].busy) begin
          prev = all_instr[tags[t].instr];
          if (tags[t].sent != int'(tags[t].burst.beats_m1) + 1) begin
            fail($sformatf("tag %0d reused with beats outstanding", t));
          end
          for (int b = 0; b <= int'(tags[t].burst.beats_m1); b++) begin
            int g;
            int r;
            r = -1;
            for (int k = 0; k < prev.nregs; k++) begin
              if (prev.pregs[k] == int'(tags[t].burst.preg)) r = k;
            end
            g = 4 * r + int'(tags[t].burst.group) + b;
            if (!(prev.squashed && !prev.committed) && !prev.written[g]) begin
              fail($sformatf("tag %0d reused before beat %0d drained", t, b));
            end
          end
        end
        tags[t].busy  = 1'b1;
        tags[t].burst = grant.burst;
        tags[t].sent  = 0;
        tags[t].due   = cycle + $urandom_range(4, 60);
        tags[t].grant_cycle = cycle;
        for (int b = 0; b < 4; b++) tags[t].err[b] = ($urandom_range(0, 150) == 0);
        for (int i = 0; i < sched_q.size(); i++) begin
          if (sched_q[i].burst == grant.burst) begin
            tags[t].instr = sched_q[i].instr;
            sched_q.delete(i);
            break;
          end
        end
        grants_by_class[grant.burst.cls]++;
      end

      // commit first, then flush, as in a cycle with both
      if (cmt_valid) begin
        instr_c in;
        in = find_live(cmt.ctx, cmt.rob);
        commit_instr(in);
      end
      if (flush_valid) begin
        n_flush++;
        squash_ctx(flush_ctx);
      end

      // issue handshake
      if (gi_valid && gi_ready) begin
        instr_c in;
        in = pending_instr;
        gi_sent = 1'b1;
        if (flush_valid && flush_ctx == CTX_W'(in.ctx)) begin
          in.squashed = 1'b1;
          in.squash_cycle = cycle;
          rob_free[in.rob] = 1'b1;
        end else begin
          ctx_order[in.ctx].push_back(in);
        end
      end

      // completion
      if (cpl_valid) begin
        instr_c in;
        in = find_live(cpl.ctx, cpl.rob);
        if (in == null) begin
          fail($sformatf("completion of unknown ctx %0d rob %0d", cpl.ctx, cpl.rob));
        end else begin
          if (in.completed) fail($sformatf("instruction %0d completed twice", in.id));
          in.completed = 1'b1;
          if (cpl.trap == TRAP_BT_FAULT) n_fault++;
          if (cpl.trap == TRAP_BOUNDS) n_bounds++;
          if (cpl.trap != in.exp_trap || (in.exp_trap != TRAP_NONE && cpl.info != in.exp_info)) begin
            fail($sformatf(
                 "instruction %0d trap %0d info %0d, expected %0d %0d",
                 in.id,
                 cpl.trap,
                 cpl.info,
                 in.exp_trap,
                 in.exp_info
                 ));
          end
          if (in.kind == I_SGATHER && in.exp_trap == TRAP_NONE) begin
            // scale writes may still be in the drain pipeline
          end
        end
      end

      // burst handed to the scheduler
      // a burst taken in the cycle of a flush of its context is dropped by the scheduler
      if (bq_valid && bq_ready && !(flush_valid && flush_ctx == bq.ctx)) begin
        instr_c  in;
        qentry_t qe;
        in = find_live(bq.ctx, bq.rob);
        if (in == null) begin
          fail("burst of an unknown or squashed instruction");
        end else begin
          int r;
          r = -1;
          for (int k = 0; k < in.nregs; k++) if (in.pregs[k] == int'(bq.preg)) r = k;
          if (in.completed) fail("burst after completion");
          if (r < 0) begin
            fail($sformatf("burst to register %0d not of instruction %0d", bq.preg, in.id));
          end else begin
            for (int b = 0; b <= int'(bq.beats_m1); b++) begin
              int g;
              g = 4 * r + int'(bq.group) + b;
              if (int'(bq.group) + b > 3) fail("burst crosses a register");
              else if (!in.is_data[g]) fail($sformatf("burst reads zero group %0d", g));
              else if (in.g_addr[g] != bq.addr + ADDR_W'(b * GB)) begin
                fail($sformatf(
                     "instruction %0d group %0d address %h expected %h",
                     in.id,
                     g,
                     bq.addr + ADDR_W'(b * GB),
                     in.g_addr[g]
                     ));
              end
            end
            if ((bq.addr & 40'hfff) + 40'((int'(bq.beats_m1) + 1) * GB) > 40'h1000) begin
              fail("burst crosses 4 KiB");
            end
          end
          if (bq.cls != in.cfg.qos_class || bq.committed) fail("burst class or committed bit");
          if (int'(bq.group) + int'(bq.beats_m1) < 3 && in.is_data[4*r+int'(bq.group)+int'(bq.beats_m1)+1]) begin
            n_split++;
          end
          qe.burst    = bq;
          qe.instr    = in.id;
          qe.accepted = cycle;
          sched_q.push_back(qe);
        end
      end

      // R beat
      if (rvalid) begin
        int t;
        instr_c in;
        int r;
        int g;
        if (!rready) fail("RREADY low out of reset");
        t  = rid;
        in = all_instr[tags[t].instr];
        r  = -1;
        for (int k = 0; k < in.nregs; k++) if (in.pregs[k] == int'(tags[t].burst.preg)) r = k;
        g = 4 * r + int'(tags[t].burst.group) + tags[t].sent;
        if (rresp[1]) begin
          in.tainted[g] = 1'b1;
          if (!((in.squashed && !in.committed) || (flush_valid && flush_ctx == CTX_W'(in.ctx) &&
                                                   !in.committed))) begin
            err_expect.push_back(in.id);
          end
        end
        tags[t].arr_cycle[tags[t].sent] = cycle;
        tags[t].sent++;
        if (tags[t].sent == int'(tags[t].burst.beats_m1) + 1) begin
          for (int b = 0; b < tags[t].sent; b++) in.arrived[4*r+int'(tags[t].burst.group)+b] = 1;
        end
        beats_by_class[tags[t].burst.cls]++;
      end

      // register-file writes
      if (vrf_wr_valid) begin
        instr_c in;
        in = preg_owner[vrf_wr.preg];
        if (in == null) begin
          fail($sformatf("write to free register %0d", vrf_wr.preg));
        end else begin
          int r;
          int g;
          r = -1;
          for (int k = 0; k < in.nregs; k++) if (in.pregs[k] == int'(vrf_wr.preg)) r = k;
          g = 4 * r + int'(vrf_wr.group);
          if (in.squashed && !in.committed) begin
            fail($sformatf("write of squashed instruction %0d", in.id));
          end else if (in.written[g]) begin
            fail($sformatf("instruction %0d group %0d written twice", in.id, g));
          end else if (!in.tainted[g] && vrf_wr.data != in.g_value[g]) begin
            fail($sformatf("instruction %0d group %0d data mismatch", in.id, g));
          end
          in.written[g] = 1'b1;
          if (!in.is_data[g] && in.kind == I_GATHER) n_zero++;
        end
      end

      if (rd_err_valid) begin
        if (err_expect.size() == 0) begin
          fail("unexpected read error report");
        end else begin
          instr_c in;
          in = all_instr[err_expect.pop_front()];
          if (rd_err_ctx != CTX_W'(in.ctx)) fail("read error context");
          n_errors++;
        end
      end
      if (slot_ret_valid) slots_by_class[slot_ret_class]++;
      if (beat_ret_valid) credits_by_class[beat_ret_class]++;

      // pending bits cover every burst queued in the scheduler
      foreach (sched_q[i]) begin
        if (cycle > sched_q[i].accepted + 1 && !preg_pending[sched_q[i].burst.preg]) begin
          fail($sformatf("register %0d not pending with a queued burst", sched_q[i].burst.preg));
        end
      end

      release_regs();
    end
  end

  // READS ENDED AND TAGS IN USE
  // Every gather or load taken at the intake is reported once on gq_done, by class. The tag
  // count follows a grant or a release two cycles later.
  int live_reads[NUM_CLASSES];
  int n_gq_done = 0;
  int used_now = 0;
  int used_hist[2] = '{0, 0};
  int n_squash_waiting = 0;  // flushes that found beats of squashed tags still undrained

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (live_reads[k]) live_reads[k] = 0;
      used_now = 0;
      used_hist = '{0, 0};
    end else begin
      if (gi_valid && gi_ready && (gi.dec.op inside {OP_GATHER, OP_LOAD}) &&
          !(flush_valid && flush_ctx == gi.dec.ctx)) begin
        live_reads[gi.dec.cfg.qos_class]++;
      end
      if (gq_done_valid) begin
        n_gq_done++;
        live_reads[gq_done_class]--;
        if (live_reads[gq_done_class] < 0) fail($sformatf("class %0d read ended twice", gq_done_class));
      end
      if (cnt_tags_used != (TAG_W + 1)'(used_hist[1]))
        fail($sformatf("tags in use %0d, expected %0d", cnt_tags_used, used_hist[1]));
      used_hist[1] = used_hist[0];
      used_now += (grant_valid ? 1 : 0) - (slot_ret_valid ? 1 : 0);
      used_hist[0] = used_now;

      // beats of a squashed burst that have waited for the drain when the flush comes
      if (flush_valid) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (undrained_beat(t, CTX_W'(flush_ctx))) n_squash_waiting++;
        end
      end

      // a register stays pending while a burst for it owes beats, squashed or not
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (tags[t].busy && (tags[t].grant_cycle < int'(cycle)) &&
            (tags[t].sent <= int'(tags[t].burst.beats_m1)) && !preg_pending[tags[t].burst.preg]) begin
          fail($sformatf("register %0d released while tag %0d owes beats", tags[t].burst.preg, t));
        end
      end
    end
  end

  // A beat of an uncommitted burst of the context that arrived four or more cycles ago and is
  // not written: it waits in the read reorder buffer behind the drain.
  function automatic bit undrained_beat(int t, logic [CTX_W-1:0] c);
    instr_c in;
    int r;
    if (!tags[t].busy || tags[t].burst.ctx != c || tags[t].sent == 0) return 1'b0;
    in = all_instr[tags[t].instr];
    if (in.committed || (cmt_valid && cmt.ctx == c && cmt.rob == ROB_W'(in.rob))) return 1'b0;
    if (in.squashed && in.squash_cycle != int'(cycle)) return 1'b0;
    r = -1;
    for (int k = 0; k < in.nregs; k++) if (in.pregs[k] == int'(tags[t].burst.preg)) r = k;
    if (r < 0) return 1'b0;
    for (int b = 0; b < tags[t].sent; b++) begin
      if (tags[t].arr_cycle[b] + 4 <= int'(cycle) &&
          !in.written[4*r+int'(tags[t].burst.group)+b]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // RESET IN MID-TRAFFIC
  bit in_reset = 1'b0;
  bit force_issue = 1'b0;

  // Outputs stay quiet while reset is asserted.
  always @(posedge clk) begin
    if (!rst_n && cycle > 10) begin
      if (gi_ready || bq_valid || vrf_wr_valid || cpl_valid || gq_done_valid || tag_avail || rready ||
          xl_req_valid || rd_err_valid || slot_ret_valid || beat_ret_valid || preg_pending != '0) begin
        fail("output active in reset");
      end
    end
  end

  function automatic void reset_model();
    foreach (all_instr[k]) begin
      if (!all_instr[k].released) all_instr[k].abandoned = 1'b1;
      all_instr[k].released = 1'b1;
    end
    for (int c = 0; c < NUM_CTX; c++) ctx_order[c].delete();
    for (int p = 0; p < NUM_PREGS; p++) begin
      preg_free[p]  = 1'b1;
      preg_owner[p] = null;
    end
    for (int r = 0; r < NUM_ROB; r++) rob_free[r] = 1'b1;
    for (int t = 0; t < NUM_TAGS; t++) tags[t].busy = 1'b0;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      grants_by_class[k]  = 0;
      slots_by_class[k]   = 0;
      beats_by_class[k]   = 0;
      credits_by_class[k] = 0;
    end
    for (int w = 0; w < NUM_WALKS; w++) walk_busy[w] = 1'b0;
    for (int i = 0; i < XL_LAT; i++) xl_pipe_v[i] = 1'b0;
    sched_q.delete();
    err_expect.delete();
    pending_instr = null;
    gi_sent       = 1'b0;
    merge_hold    = 0;
  endfunction

  // DRIVING BETWEEN EDGES
  instr_c pending_instr = null;
  int     issued = 0;
  int     issue_limit = RANDOM_INSTR;
  bit     corner_mode = 1'b0;
  bit     corner_freeze = 1'b0;
  int     corner_ctx_mask = 3;
  int     cmt_rr = 0;

  // DIRECTED CYCLES
  // With directed set, the random commit, flush and grant draws are off and the fields below
  // name what the next drive applies, for one cycle.
  bit     directed = 1'b0;
  instr_c directed_issue[$];
  int     directed_commit = -1;  // instruction id
  int     directed_flush = -1;  // context
  int     directed_grant = -1;  // instruction id, one of whose queued bursts is granted

  task automatic drive();
    // issue
    if (gi_sent) begin
      pending_instr = null;
      gi_sent = 1'b0;
    end
    if (pending_instr != null && pending_instr.squashed) pending_instr = null;
    if (directed && pending_instr == null && directed_issue.size() > 0)
      pending_instr = directed_issue.pop_front();
    if (!directed && pending_instr == null && issued < issue_limit && ($urandom_range(
            0, 2
        ) != 0 || force_issue)) begin
      int c;
      int free_pregs[$];
      int free_rob;
      kind_e kind;
      force_issue = 1'b0;
      c = corner_mode ? 0 : $urandom_range(0, NUM_CTX - 1);
      kind = kind_e
          '($urandom_range(0, 9) < 4 ? I_LOAD : ($urandom_range(0, 5) == 0 ? I_SGATHER : I_GATHER));
      free_rob = -1;
      for (int r = 0; r < NUM_ROB; r++) if (rob_free[r] && free_rob < 0) free_rob = r;
      for (int p = 0; p < NUM_PREGS; p++) if (preg_free[p]) free_pregs.push_back(p);
      free_pregs.shuffle();
      if (free_rob >= 0 && free_pregs.size() >= 4 && ctx_order[c].size() < 12) begin
        instr_c in;
        in = new_instr(c, kind, corner_mode);
        in.rob = free_rob;
        rob_free[free_rob] = 1'b0;
        for (int r = 0; r < in.nregs; r++) begin
          in.pregs[r] = free_pregs[r];
          preg_free[free_pregs[r]] = 1'b0;
          preg_owner[free_pregs[r]] = in;
        end
        model_groups(in);
        next_inum[c]++;
        all_instr.push_back(in);
        pending_instr = in;
        issued++;
      end
    end
    gi_valid = (pending_instr != null);
    gi = '0;
    if (pending_instr != null) begin
      gi.dec.ctx   = CTX_W'(pending_instr.ctx);
      gi.dec.inum  = INUM_W'(pending_instr.inum);
      gi.dec.word  = pending_instr.word;
      gi.dec.op    = elk_op_e'(pending_instr.word[63:58]);
      gi.dec.queue = Q_LOAD;
      gi.dec.dst   = '{valid: 1'b1, base: '0, n: 3'(pending_instr.nregs)};
      gi.dec.cfg   = pending_instr.cfg;
      gi.rob       = ROB_W'(pending_instr.rob);
      for (int r = 0; r < pending_instr.nregs; r++) gi.pdst[r] = PREG_W'(pending_instr.pregs[r]);
    end

    // commit or flush
    cmt_valid   = 1'b0;
    cmt         = '0;
    flush_valid = 1'b0;
    flush_ctx   = '0;
    if (directed) begin
      if (directed_commit >= 0) begin
        instr_c in;
        in = all_instr[directed_commit];
        cmt_valid = 1'b1;
        cmt.ctx   = CTX_W'(in.ctx);
        cmt.rob   = ROB_W'(in.rob);
        cmt.inum  = INUM_W'(in.inum);
        cmt.op    = elk_op_e'(in.word[63:58]);
      end
      if (directed_flush >= 0) begin
        flush_valid = 1'b1;
        flush_ctx   = CTX_W'(directed_flush);
      end
      directed_commit = -1;
      directed_flush  = -1;
    end else if (!no_flush && $urandom_range(0, 399) == 0) begin
      flush_valid = 1'b1;
      flush_ctx   = CTX_W'($urandom_range(0, NUM_CTX - 1));
    end
    // now and then a flush aimed at beats that wait behind the drain
    if (!no_flush && !flush_valid && $urandom_range(0, 49) == 0) begin
      for (int t = 0; t < NUM_TAGS && !flush_valid; t++) begin
        if (tags[t].busy && undrained_beat(t, tags[t].burst.ctx)) begin
          flush_valid = 1'b1;
          flush_ctx   = tags[t].burst.ctx;
        end
      end
    end
    for (int k = 0; k < NUM_CTX && !no_commit && !directed; k++) begin
      int c;
      c = (cmt_rr + k) % NUM_CTX;
      if (corner_freeze && c == 0) continue;
      if (ctx_order[c].size() > 0 && ctx_order[c][0].completed && $urandom_range(0, 3) != 0) begin
        instr_c in;
        in = ctx_order[c][0];
        if (in.exp_trap != TRAP_NONE) begin
          flush_valid = 1'b1;
          flush_ctx   = CTX_W'(c);
        end else if (!(flush_valid && flush_ctx == CTX_W'(c) && $urandom_range(0, 1) == 0)) begin
          cmt_valid = 1'b1;
          cmt.ctx   = CTX_W'(c);
          cmt.rob   = ROB_W'(in.rob);
          cmt.inum  = INUM_W'(in.inum);
          cmt.op    = elk_op_e'(in.word[63:58]);
        end
        cmt_rr = c + 1;
        break;
      end
    end

    // translator
    xl_rsp_valid    = xl_pipe_v[xl_lat-1];
    xl_rsp          = xl_pipe[xl_lat-1];
    walk_done_valid = 1'b0;
    walk_done       = '0;
    for (int w = 0; w < NUM_WALKS; w++) begin
      if (walk_busy[w] && int'(cycle) >= walk_end[w] && !walk_done_valid) begin
        walk_done_valid = 1'b1;
        walk_done       = WALK_W'(w);
      end
    end
    xl_req_ready = ($urandom_range(0, 7) != 0);

    // scheduler
    bq_ready     = ($urandom_range(0, 4) != 0);
    grant_valid  = 1'b0;
    grant        = '0;
    // A directed grant keeps the queued burst's committed bit, as a queue that has not yet
    // seen the commit of the same cycle would.
    if (directed && directed_grant >= 0 && tag_avail) begin
      foreach (sched_q[i]) begin
        if (sched_q[i].instr == directed_grant && !grant_valid) begin
          grant_valid = 1'b1;
          grant.tag   = tag_free_id;
          grant.burst = sched_q[i].burst;
        end
      end
      if (!grant_valid) fail($sformatf("no queued burst of instruction %0d to grant", directed_grant));
      directed_grant = -1;
    end else if (!directed && tag_avail && sched_q.size() > 0 && $urandom_range(0, 3) != 0) begin
      int i;
      i = $urandom_range(0, sched_q.size() - 1);
      grant_valid = 1'b1;
      grant.tag = tag_free_id;
      grant.burst = sched_q[i].burst;
      if (cmt_valid && cmt.ctx == grant.burst.ctx && cmt.rob == grant.burst.rob) begin
        grant.burst.committed = 1'b1;
        sched_q[i].burst.committed = 1'b1;
      end
    end

    // R source: a random tag with a beat due
    rvalid = 1'b0;
    rid    = '0;
    rdata  = '0;
    rresp  = 2'b00;
    rlast  = 1'b0;
    if (!hold_r) begin
      int cand[$];
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (tags[t].busy && tags[t].sent <= int'(tags[t].burst.beats_m1) &&
            int'(cycle) >= tags[t].due) begin
          cand.push_back(t);
        end
      end
      if (cand.size() > 0 && $urandom_range(0, 7) != 0) begin
        int t;
        t = cand[$urandom_range(0, cand.size() - 1)];
        rvalid = 1'b1;
        rid    = AXI_ID_W'(t);
        rdata  = mem_data(tags[t].burst.addr + ADDR_W'(tags[t].sent * GB));
        rresp  = tags[t].err[tags[t].sent] ? 2'b10 : 2'b00;
        rlast  = (tags[t].sent == int'(tags[t].burst.beats_m1));
      end
    end

    // ordering inputs: no store lines, merges held now and then
    ord_s2g = '0;
    if (merge_hold > 0) begin
      merge_hold--;
      ord_s2g.merge_busy = '1;
    end else if ($urandom_range(0, 200) == 0) begin
      merge_hold = $urandom_range(1, 20);
    end
  endtask

  // translator pipeline and walks advance at the edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (walk_done_valid) walk_busy[walk_done] <= 1'b0;
      for (int i = XL_LAT - 1; i > 0; i--) begin
        xl_pipe[i]   <= xl_pipe[i-1];
        xl_pipe_v[i] <= xl_pipe_v[i-1];
      end
      xl_pipe_v[0] <= xl_req_valid && xl_req_ready;
      if (xl_req_valid && xl_req_ready) xl_pipe[0] <= translate(xl_req);
    end
  end

  always @(negedge clk) begin
    if (rst_n && !in_reset || force_issue) drive();
  end

  // DIRECTED CASES
  // A gather of context c with no trap, given its reorder-buffer entry and registers.
  function automatic instr_c directed_gather(int c);
    instr_c in;
    int free_pregs[$];
    do begin
      in = new_instr(c, I_GATHER, 1'b0);
    end while (in.exp_trap != TRAP_NONE);
    in.rob = -1;
    for (int r = 0; r < NUM_ROB; r++) if (rob_free[r] && in.rob < 0) in.rob = r;
    rob_free[in.rob] = 1'b0;
    for (int p = 0; p < NUM_PREGS; p++) if (preg_free[p]) free_pregs.push_back(p);
    for (int r = 0; r < in.nregs; r++) begin
      in.pregs[r] = free_pregs[r];
      preg_free[free_pregs[r]] = 1'b0;
      preg_owner[free_pregs[r]] = in;
    end
    model_groups(in);
    next_inum[c]++;
    all_instr.push_back(in);
    directed_issue.push_back(in);
    issued++;
    return in;
  endfunction

  function automatic int queued_bursts(instr_c in);
    int n;
    n = 0;
    foreach (sched_q[i]) if (sched_q[i].instr == in.id) n++;
    return n;
  endfunction

  task automatic wait_completed(instr_c first, instr_c second, string label);
    int start;
    start = cycle;
    while (!(first.completed && second.completed && queued_bursts(first) > 0) &&
           int'(cycle) - start < 5000) begin
      @(posedge clk);
    end
    if (!first.completed || !second.completed || queued_bursts(first) == 0)
      fail($sformatf("%s: the gathers did not complete with bursts queued", label));
  endtask

  function automatic void check_written(instr_c in, string label);
    for (int g = 0; g < 4 * in.nregs; g++) begin
      if (!in.written[g]) fail($sformatf("%s: group %0d of the committed gather not written", label, g));
    end
  endfunction

  // Two gathers of context 0 complete with their bursts queued. The older one commits in the
  // cycle context 0 is flushed: it counts as committed, so its bursts are granted later and
  // every group is written, while the younger one's bursts are removed.
  task automatic commit_and_flush_same_cycle();
    instr_c first;
    instr_c second;
    int queued;
    directed = 1'b1;
    hold_r   = 1'b1;
    first  = directed_gather(0);
    second = directed_gather(0);
    wait_completed(first, second, "commit_and_flush_same_cycle");
    queued = queued_bursts(first);
    @(posedge clk);
    #1;
    directed_commit = first.id;
    directed_flush  = 0;
    @(posedge clk);
    #1;
    if (!first.committed || !second.squashed)
      fail("commit_and_flush_same_cycle: the commit and the flush did not fall in one cycle");
    directed = 1'b0;
    hold_r   = 1'b0;
    wait_quiet(50_000);
    check_written(first, "commit_and_flush_same_cycle");
    $display("commit_and_flush_same_cycle: gather %0d committed in its flush cycle with %0d bursts queued, all %0d groups written",
             first.id, queued, 4 * first.nregs);
  endtask

  // A burst of context 0's older gather is granted in the cycle that gather commits, with the
  // burst's own committed bit clear, and context 0 is flushed in the next cycle. The burst's
  // beats must still be written.
  task automatic cmt_grant_same_cycle();
    instr_c first;
    instr_c second;
    directed = 1'b1;
    hold_r   = 1'b1;
    first  = directed_gather(0);
    second = directed_gather(0);
    wait_completed(first, second, "cmt_grant_same_cycle");
    while (!tag_avail) @(posedge clk);
    #1;
    directed_commit = first.id;
    directed_grant  = first.id;
    @(posedge clk);
    #1;
    directed_flush = 0;
    @(posedge clk);
    #1;
    if (!first.committed || !second.squashed)
      fail("cmt_grant_same_cycle: the commit or the flush was not taken");
    repeat (20) @(posedge clk);
    directed = 1'b0;
    hold_r   = 1'b0;
    wait_quiet(50_000);
    check_written(first, "cmt_grant_same_cycle");
    $display("cmt_grant_same_cycle: a burst of gather %0d granted in its commit cycle, flushed a cycle later, all %0d groups written",
             first.id, 4 * first.nregs);
  endtask

  // SEQUENCE
  function automatic int live_count();
    int n;
    n = 0;
    for (int c = 0; c < NUM_CTX; c++) n += ctx_order[c].size();
    return n;
  endfunction

  function automatic int busy_tags();
    int n;
    n = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tags[t].busy && tags[t].sent <= int'(tags[t].burst.beats_m1)) n++;
    end
    return n;
  endfunction

  function automatic int committed_tags(int c);
    int n;
    n = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tags[t].busy && tags[t].sent <= int'(tags[t].burst.beats_m1) &&
          all_instr[tags[t].instr].ctx == c && all_instr[tags[t].instr].committed) begin
        n++;
      end
    end
    return n;
  endfunction

  task automatic wait_quiet(int limit);
    int start;
    start = cycle;
    while (!(live_count() == 0 && pending_instr == null && sched_q.size() == 0 &&
             busy_tags() == 0 && idle)) begin
      @(posedge clk);
      if (int'(cycle) - start > limit) begin
        fail("unit did not drain");
        break;
      end
    end
    repeat (10) @(posedge clk);
  endtask

  initial begin
    gi_valid        = 1'b0;
    gi              = '0;
    xl_req_ready    = 1'b0;
    xl_rsp_valid    = 1'b0;
    xl_rsp          = '0;
    walk_done_valid = 1'b0;
    walk_done       = '0;
    bq_ready        = 1'b0;
    grant_valid     = 1'b0;
    grant           = '0;
    rvalid          = 1'b0;
    rid             = '0;
    rdata           = '0;
    rresp           = '0;
    rlast           = 1'b0;
    cmt_valid       = 1'b0;
    cmt             = '0;
    flush_valid     = 1'b0;
    flush_ctx       = '0;
    ord_s2g         = '0;
    gi_sent         = 1'b0;
    for (int p = 0; p < NUM_PREGS; p++) preg_free[p] = 1'b1;
    for (int r = 0; r < NUM_ROB; r++) rob_free[r] = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      next_inum[c] = 0;
      for (int b = 0; b < 64; b++) begin
        frame_tab[c][b]  = $urandom_range(1, 32'h00ff_ffff);
        kscale_tab[c][b] = $urandom_range(0, 16'hffff);
        vscale_tab[c][b] = $urandom_range(0, 16'hffff);
        cached[c][b]     = 1'b0;
      end
    end
    for (int w = 0; w < NUM_WALKS; w++) walk_busy[w] = 1'b0;
    for (int i = 0; i < XL_LAT; i++) xl_pipe_v[i] = 1'b0;
    xl_lat = $urandom_range(1, XL_LAT);
    $display("translator latency %0d", xl_lat);
    for (int t = 0; t < NUM_TAGS; t++) tags[t].busy = 1'b0;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // random traffic with flushes, misses, faults, errors and bounds traps
    wait (issued == issue_limit);
    no_flush = 1'b1;
    wait_quiet(50_000);
    $display("random phase done after %0d instructions, cycle %0d", issued, cycle);

    // every tag outstanding, then a flush of a context with committed and squashed gathers
    corner_mode = 1'b1;
    hold_r      = 1'b1;
    issue_limit = issued + 3 * NUM_TAGS / 2;
    begin
      int start;
      start = cycle;
      while (committed_tags(0) < NUM_TAGS / 4 && int'(cycle) - start < 20_000) @(posedge clk);
      corner_freeze = 1'b1;
      while (busy_tags() < NUM_TAGS && int'(cycle) - start < 20_000) @(posedge clk);
      if (busy_tags() < NUM_TAGS) fail("corner case never had every tag outstanding");
    end
    no_commit = 1'b1;
    @(negedge clk);
    begin
      int kept;
      int dropped;
      kept = 0;
      dropped = 0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (all_instr[tags[t].instr].ctx == 0) begin
          if (all_instr[tags[t].instr].committed) kept++;
          else dropped++;
        end
      end
      $display("flush of context 0 with %0d committed and %0d squashed tags outstanding", kept,
               dropped);
      if (kept == 0 || dropped == 0) fail("corner case lacks committed or squashed tags");
    end
    force flush_valid = 1'b1;
    force flush_ctx = '0;
    @(posedge clk);
    #1;
    release flush_valid;
    release flush_ctx;
    no_commit = 1'b0;
    corner_freeze = 1'b0;
    repeat (50) @(posedge clk);
    hold_r = 1'b0;
    wait (issued == issue_limit);
    wait_quiet(50_000);
    $display("corner phase done, cycle %0d", cycle);

    // reset in mid-traffic, then traffic from the first cycle after it
    corner_mode = 1'b0;
    no_flush    = 1'b0;
    issue_limit = issued + 400;
    repeat ($urandom_range(300, 1500)) @(posedge clk);
    #1;
    rst_n = 1'b0;
    in_reset = 1'b1;
    repeat (3) @(posedge clk);
    reset_model();
    #1;
    rst_n = 1'b1;
    force_issue = 1'b1;
    @(posedge clk);
    #1;
    in_reset = 1'b0;
    wait (issued == issue_limit);
    no_flush = 1'b1;
    wait_quiet(50_000);
    $display("reset phase done, cycle %0d", cycle);

    // commit, grant and flush in chosen cycles
    commit_and_flush_same_cycle();
    cmt_grant_same_cycle();

    // final checks
    foreach (all_instr[k]) begin
      instr_c in;
      in = all_instr[k];
      if (in.committed && in.exp_trap == TRAP_NONE && !in.abandoned) begin
        for (int g = 0; g < 4 * in.nregs; g++) begin
          if (!in.written[g]) begin
            fail($sformatf(
                 "instruction %0d group %0d never written (kind %0d word %h fmt %0d data %0d)",
                 in.id,
                 g,
                 in.kind,
                 in.word,
                 in.cfg.fmt,
                 in.is_data[g]
                 ));
          end
        end
      end
    end
    if (preg_pending != '0) fail("pending bits left set");
    if (err_expect.size() != 0) fail("read errors not reported");
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (grants_by_class[k] != slots_by_class[k]) fail($sformatf("slot credit class %0d", k));
      if (beats_by_class[k] != credits_by_class[k]) fail($sformatf("fabric credit class %0d", k));
    end
    if (!idle) fail("unit not idle at the end");
    foreach (live_reads[k]) begin
      if (live_reads[k] != 0) fail($sformatf("class %0d: %0d reads never reported ended", k, live_reads[k]));
    end
    if (n_squash_waiting == 0) fail("no flush met beats waiting in the read reorder buffer");
    $display("reads ended %0d, flushes with squashed beats waiting %0d", n_gq_done, n_squash_waiting);

    $display(
        "misses %0d, faults %0d, bounds %0d, read errors %0d, zero groups %0d, split bursts %0d, flushes %0d",
        n_miss, n_fault, n_bounds, n_errors, n_zero, n_split, n_flush);
    if (errors == 0) $display("PASS tb_gather: %0d instructions", all_instr.size());
    else $display("FAIL tb_gather: %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG);
    $display("FAIL tb_gather: watchdog at cycle %0d, issued %0d, live %0d, queued %0d, tags %0d",
             cycle, issued, live_count(), sched_q.size(), busy_tags());
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_order[c].size() > 0) begin
        $display("  ctx %0d oldest instruction %0d kind %0d completed %0d", c, ctx_order[c][0].id,
                 ctx_order[c][0].kind, ctx_order[c][0].completed);
      end
    end
    $fatal(1, "watchdog");
  end

endmodule
