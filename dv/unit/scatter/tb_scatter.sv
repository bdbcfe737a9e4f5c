module tb_scatter;

  import elk_pkg::*;
  import elk_mem_pkg::*;
  import elk_scatter_pkg::*;

  localparam int unsigned WATCHDOG = 200_000;
  localparam int unsigned GB = GROUP_BYTES;
  localparam int unsigned RB = REG_BYTES;
  localparam int unsigned R_LAT = 20;
  localparam int unsigned B_LAT = 15;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // INTERCONNECT
  logic                           gi_valid;
  elk_uop_t                       gi;
  logic                           gi_ready;
  logic                           si_valid;
  elk_uop_t                       si;
  logic                           si_ready;
  logic                           bq_valid;
  elk_burst_t                     bq;
  logic                           bq_ready;
  logic                           grant_valid;
  elk_grant_t                     grant;
  logic                           tag_avail;
  logic          [     TAG_W-1:0] tag_free_id;
  logic                           rvalid;
  logic          [  AXI_ID_W-1:0] rid;
  logic          [AXI_DATA_W-1:0] rdata;
  logic                           rlast;
  logic                           rready;
  logic                           vrf_wr_valid;
  elk_vrf_wr_t                    vrf_wr;
  logic                           g_cpl_valid;
  elk_cpl_t                       g_cpl;
  logic                           s_cpl_valid;
  elk_cpl_t                       s_cpl;
  logic                           cmt_valid;
  elk_cmt_t                       cmt;
  elk_ord_g2s_t                   ord_g2s;
  elk_ord_s2g_t                   ord_s2g;
  logic                           vrf_rd_valid;
  elk_vrf_addr_t                  vrf_rd_addr;
  logic                           vrf_rd_ready = 1'b1;
  logic                           vrf_rd_rvalid;
  logic          [   GROUP_W-1:0] vrf_rd_rdata;
  logic                           awvalid;
  logic                           awready = 1'b1;
  logic          [  AXI_ID_W-1:0] awid;
  logic          [    ADDR_W-1:0] awaddr;
  logic          [           7:0] awlen;
  logic                           wvalid;
  logic          [AXI_DATA_W-1:0] wdata;
  logic          [AXI_STRB_W-1:0] wstrb;
  logic                           wlast;
  logic                           bvalid;
  logic          [  AXI_ID_W-1:0] bid;
  logic                           bready;
  logic                           g_idle;
  logic                           flush_valid = 1'b0;
  logic          [     CTX_W-1:0] flush_ctx = '0;
  logic                           quiesce = 1'b0;
  logic          [ NUM_PREGS-1:0] preg_pending;
  logic                           s_idle;
  logic          [    QSAT_W-1:0] s_qsat;
  logic          [           1:0] bresp;
  logic          [           3:0] awcache;
  logic          [           3:0] awqos;
  logic                           wr_err_valid;
  logic          [     CTX_W-1:0] wr_err_ctx;
  logic          [    ADDR_W-1:0] wr_err_info;

  // CLAIM PORTS
  elk_claim_regs_t                    claim_regs = '0;
  logic                               claim_head_adv;
  logic                               claim_result_valid;
  elk_claim_result_t                  claim_result;
  logic                               claim_copy;
  logic                               claim_busy;
  logic              [   NUM_CTX-1:0] fence_busy;
  logic                               cr_valid;
  elk_claim_rd_t                      cr;
  logic                               cr_ready = 1'b0;
  logic                               cr_rvalid = 1'b0;
  logic              [CLAIM_SLOT_W-1:0] cr_rslot = '0;
  logic              [AXI_DATA_W-1:0] cr_rdata = '0;
  logic              [           1:0] cr_rresp = '0;
  logic                               cr_rlast = 1'b0;
  logic                               claim_inv_valid;
  logic              [  SEQ_ID_W-1:0] claim_inv_seq;
  logic                               claim_inv_ready = 1'b0;

  /* verilator lint_off PINCONNECTEMPTY */
  elk_gather u_gather (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .gi_valid_i       (gi_valid),
      .gi_i             (gi),
      .gi_ready_o       (gi_ready),
      .xl_req_valid_o   (),
      .xl_req_o         (),
      .xl_req_last_block_o(),
      .xl_req_ready_i   (1'b1),
      .xl_rsp_valid_i   (1'b0),
      .xl_rsp_i         ('0),
      .walk_done_valid_i(1'b0),
      .walk_done_i      ('0),
      .bq_valid_o       (bq_valid),
      .bq_o             (bq),
      .bq_ready_i       (bq_ready),
      .grant_valid_i    (grant_valid),
      .grant_i          (grant),
      .tag_avail_o      (tag_avail),
      .tag_free_id_o    (tag_free_id),
      .slot_ret_valid_o (),
      .slot_ret_class_o (),
      .beat_ret_valid_o (),
      .beat_ret_class_o (),
      .rvalid_i         (rvalid),
      .rid_i            (rid),
      .rdata_i          (rdata),
      .rresp_i          (2'b00),
      .rlast_i          (rlast),
      .rready_o         (rready),
      .vrf_wr_valid_o   (vrf_wr_valid),
      .vrf_wr_o         (vrf_wr),
      .gq_done_valid_o  (),
      .gq_done_class_o  (),
      .cnt_tags_used_o  (),
      .cpl_valid_o      (g_cpl_valid),
      .cpl_o            (g_cpl),
      .rd_err_valid_o   (),
      .rd_err_ctx_o     (),
      .rd_err_info_o    (),
      .preg_pending_o   (preg_pending),
      .cmt_valid_i      (cmt_valid),
      .cmt_i            (cmt),
      .flush_valid_i    (flush_valid),
      .flush_ctx_i      (flush_ctx),
      .ord_o            (ord_g2s),
      .ord_i            (ord_s2g),
      .cnt_xl_stall_o   (),
      .idle_o           (g_idle)
  );

  elk_scatter u_scatter (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .si_valid_i       (si_valid),
      .si_i             (si),
      .si_ready_o       (si_ready),
      .vrf_rd_valid_o   (vrf_rd_valid),
      .vrf_rd_addr_o    (vrf_rd_addr),
      .vrf_rd_ready_i   (vrf_rd_ready),
      .vrf_rd_rvalid_i  (vrf_rd_rvalid),
      .vrf_rd_rdata_i   (vrf_rd_rdata),
      .cmt_valid_i      (cmt_valid),
      .cmt_i            (cmt),
      .flush_valid_i    (flush_valid),
      .flush_ctx_i      (flush_ctx),
      .awvalid_o        (awvalid),
      .awready_i        (awready),
      .awid_o           (awid),
      .awaddr_o         (awaddr),
      .awlen_o          (awlen),
      .awsize_o         (),
      .awburst_o        (),
      .awlock_o         (),
      .awcache_o        (awcache),
      .awprot_o         (),
      .awqos_o          (awqos),
      .wvalid_o         (wvalid),
      .wready_i         (1'b1),
      .wdata_o          (wdata),
      .wstrb_o          (wstrb),
      .wlast_o          (wlast),
      .bvalid_i         (bvalid),
      .bready_o         (bready),
      .bid_i            (bid),
      .bresp_i          (bresp),
      .cpl_valid_o      (s_cpl_valid),
      .cpl_o            (s_cpl),
      .wr_err_valid_o   (wr_err_valid),
      .wr_err_ctx_o     (wr_err_ctx),
      .wr_err_info_o    (wr_err_info),
      .ord_i            (ord_g2s),
      .ord_o            (ord_s2g),
      .cap_store_i      ({NUM_CTX{8'd8}}),
      .store_data_room_o(),
      .quiesce_i        (quiesce),
      .qsat_o           (s_qsat),
      .idle_o           (s_idle),
      .claim_regs_i     (claim_regs),
      .claim_head_adv_o (claim_head_adv),
      .claim_result_valid_o(claim_result_valid),
      .claim_result_o   (claim_result),
      .claim_copy_o     (claim_copy),
      .claim_busy_o     (claim_busy),
      .fence_busy_o     (fence_busy),
      .cr_valid_o       (cr_valid),
      .cr_o             (cr),
      .cr_ready_i       (cr_ready),
      .cr_rvalid_i      (cr_rvalid),
      .cr_rslot_i       (cr_rslot),
      .cr_rdata_i       (cr_rdata),
      .cr_rresp_i       (cr_rresp),
      .cr_rlast_i       (cr_rlast),
      .claim_inv_valid_o(claim_inv_valid),
      .claim_inv_seq_o  (claim_inv_seq),
      .claim_inv_ready_i(claim_inv_ready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ERRORS
  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // MEMORY, BYTE ADDRESSED
  logic [7:0] mem[logic [ADDR_W-1:0]];

  function automatic logic [7:0] mem_byte(logic [ADDR_W-1:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return addr[7:0] ^ addr[15:8] ^ 8'h3c;
  endfunction

  function automatic logic [GROUP_W-1:0] mem_group(logic [ADDR_W-1:0] addr);
    logic [GROUP_W-1:0] data;
    for (int b = 0; b < GB; b++) data[8*b+:8] = mem_byte(addr + ADDR_W'(b));
    return data;
  endfunction

  // REGISTER FILE MODEL
  // The quantize-on-write cases load registers of their own, which take precedence.
  logic [GROUP_W-1:0] qreg[int][int];

  function automatic logic [GROUP_W-1:0] reg_group(int preg, int group);
    logic [GROUP_W-1:0] data;
    if (qreg.exists(preg) && qreg[preg].exists(group)) return qreg[preg][group];
    for (int b = 0; b < GB; b++) data[8*b+:8] = 8'(preg * 7 + group * GB + b + 1);
    return data;
  endfunction

  logic          [   GROUP_W-1:0] vrf_written    [ NUM_PREGS] [4];
  int                             vrf_write_cycle[ NUM_PREGS];
  int                             vrf_cnt        [ NUM_PREGS];
  logic          [VRF_RD_LAT-1:0] rd_pipe_v;
  elk_vrf_addr_t                  rd_pipe_a      [VRF_RD_LAT];
  logic          [   GROUP_W-1:0] rd_data;

  always @(posedge clk) begin
    if (vrf_wr_valid) begin
      vrf_written[vrf_wr.preg][vrf_wr.group] <= vrf_wr.data;
      vrf_write_cycle[vrf_wr.preg] <= cycle;
      vrf_cnt[vrf_wr.preg]++;
    end
    rd_pipe_v <= {rd_pipe_v[VRF_RD_LAT-2:0], vrf_rd_valid && vrf_rd_ready};
    rd_pipe_a[0] <= vrf_rd_addr;
    for (int i = 1; i < VRF_RD_LAT; i++) rd_pipe_a[i] <= rd_pipe_a[i-1];
    rd_data <= reg_group(rd_pipe_a[VRF_RD_LAT-2].preg, rd_pipe_a[VRF_RD_LAT-2].group);
  end

  // The data is read at the clock edge, because a continuous call would miss changes of qreg.
  assign vrf_rd_rvalid = rd_pipe_v[VRF_RD_LAT-1];
  assign vrf_rd_rdata  = rd_data;

  // SCHEDULER AND READ MODEL
  elk_burst_t sched_q            [$];
  bit         hold_grants = 1'b0;
  int         bq_cycle           [int];  // by first register, cycle of the handshake

  typedef struct {
    int         tag;
    elk_burst_t burst;
    int         due;
    int         sent;
  } rd_t;
  rd_t reads[$];
  int r_hold_until = 0;

  assign bq_ready = 1'b1;

  always @(negedge clk) begin
    grant_valid <= 1'b0;
    rvalid      <= 1'b0;
    if (rst_n) begin
      if (tag_avail && sched_q.size() > 0 && !hold_grants) begin
        grant_valid <= 1'b1;
        grant.tag   <= tag_free_id;
        grant.burst <= sched_q[0];
      end
      if (reads.size() > 0 && cycle >= reads[0].due && cycle >= r_hold_until) begin
        rvalid <= 1'b1;
        rid    <= AXI_ID_W'(reads[0].tag);
        rdata  <= mem_group(reads[0].burst.addr + ADDR_W'(reads[0].sent * GB));
        rlast  <= (reads[0].sent == int'(reads[0].burst.beats_m1));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (bq_valid && bq_ready && !(flush_valid && flush_ctx == bq.ctx)) begin
        sched_q.push_back(bq);
        bq_cycle[int'(bq.preg)] = cycle;
      end
      if (grant_valid) begin
        rd_t rd;
        void'(sched_q.pop_front());
        rd.tag   = grant.tag;
        rd.burst = grant.burst;
        rd.due   = cycle + $urandom_range(R_LAT / 4, 2 * R_LAT);
        rd.sent  = 0;
        reads.push_back(rd);
      end
      if (cmt_valid) begin
        foreach (sched_q[i]) begin
          if (sched_q[i].ctx == cmt.ctx && sched_q[i].rob == cmt.rob) sched_q[i].committed = 1'b1;
        end
      end
      if (flush_valid) begin
        for (int i = sched_q.size() - 1; i >= 0; i--) begin
          if (sched_q[i].ctx == flush_ctx && !sched_q[i].committed) sched_q.delete(i);
        end
      end
      if (rvalid) begin
        reads[0].sent++;
        if (reads[0].sent == int'(reads[0].burst.beats_m1) + 1) void'(reads.pop_front());
      end
    end
  end

  // WRITE MODEL
  typedef struct {
    int                    id;
    logic [ADDR_W-1:0]     addr;
    logic [GROUP_W-1:0]    data[4];
    logic [AXI_STRB_W-1:0] strb[4];
    int                    beats;
    int                    due;
    int                    aw_at;
  } wr_t;

  // Claim writes as they were acknowledged, and the line whose claim write answers SLVERR
  typedef struct {
    logic [ADDR_W-1:0] addr;
    logic [63:0]       strb;
    int                aw_at;
    int                b_at;
    bit                err;
  } claim_wr_t;
  claim_wr_t         claim_writes[$];
  logic [ADDR_W-1:0] claim_wr_err_addr = '1;
  logic [ADDR_W-1:0] line_wr_err_addr = '1;
  bit                b_hold = 1'b0;

  function automatic bit claim_wr_fails(wr_t w);
    return w.id == int'(NUM_LINES) && w.addr == claim_wr_err_addr;
  endfunction

  function automatic bit wr_fails(wr_t w);
    return claim_wr_fails(w) || (w.id != int'(NUM_LINES) && w.addr == line_wr_err_addr);
  endfunction
  wr_t aw_q[$];
  wr_t b_q[$];
  wr_t aw_log[$];  // every AW taken, in order
  int b_cycle[logic [ADDR_W-1:0]];
  int aw_cycle[logic [ADDR_W-1:0]];
  logic [63:0] strb_seen[logic [ADDR_W-1:0]];

  always @(negedge clk) begin
    bvalid <= 1'b0;
    if (rst_n && !b_hold && b_q.size() > 0 && cycle >= b_q[0].due) begin
      bvalid <= 1'b1;
      bid    <= AXI_ID_W'(b_q[0].id);
      bresp  <= wr_fails(b_q[0]) ? 2'b10 : 2'b00;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (awvalid && awready) begin
        wr_t w;
        w.id    = awid;
        w.addr  = awaddr;
        w.beats = 0;
        w.aw_at = cycle;
        aw_q.push_back(w);
        aw_log.push_back(w);
        if (awid == AXI_ID_W'(NUM_LINES) && (awqos != 4'd15 || awcache != 4'b0011)) begin
          fail("claim write without QOS 15 and CACHE 0b0011");
        end
        aw_cycle[awaddr] = cycle;
        if (awaddr[5:0] != 6'd0 || int'(awlen) != 64 / GB - 1) fail("write is not one line");
      end
      if (wvalid) begin
        aw_q[0].data[aw_q[0].beats] = wdata;
        aw_q[0].strb[aw_q[0].beats] = wstrb;
        aw_q[0].beats++;
        if (wlast) begin
          wr_t w;
          w = aw_q.pop_front();
          w.due = cycle + $urandom_range(2, 2 * B_LAT);
          b_q.push_back(w);
        end
      end
      if (bvalid && bready) begin
        wr_t w;
        logic [63:0] seen;
        w = b_q.pop_front();
        seen = '0;
        for (int k = 0; k < w.beats; k++) begin
          for (int b = 0; b < GB; b++) begin
            if (w.strb[k][b]) begin
              if (!wr_fails(w)) mem[w.addr+ADDR_W'(k*GB+b)] = w.data[k][8*b+:8];
              seen[k*GB+b] = 1'b1;
            end
          end
        end
        if (w.id == int'(NUM_LINES)) begin
          claim_writes.push_back('{addr: w.addr, strb: seen, aw_at: w.aw_at, b_at: cycle,
                                   err: claim_wr_fails(w)});
        end
        b_cycle[w.addr]   = cycle;
        strb_seen[w.addr] = seen;
      end
    end
  end

  // CLAIM READ MODEL
  // Reads are taken with a random ready and answered after a random latency, with the beats of
  // different slots interleaved at random. Every beat of a read of claim_rd_err_addr is SLVERR.
  typedef struct {
    int                slot;
    logic [ADDR_W-1:0] addr;
    int                due;
    int                sent;
  } claim_rd_t;
  claim_rd_t         claim_rd_open[$];
  claim_rd_t         claim_reads[$];  // every read taken, in order
  logic [ADDR_W-1:0] claim_rd_err_addr = '1;
  int                claim_rd_pick;
  bit                cr_hold = 1'b0;
  bit                cr_steady = 1'b0;  // every beat in the first cycle it may go

  always @(negedge clk) begin
    int due[$];
    cr_ready  <= rst_n && ($urandom_range(0, 3) != 0);
    cr_rvalid <= 1'b0;
    claim_rd_pick = -1;
    due.delete();
    if (rst_n) begin
      foreach (claim_rd_open[i]) if (cycle >= claim_rd_open[i].due) due.push_back(i);
      if (due.size() > 0 && !cr_hold && (cr_steady || $urandom_range(0, 4) != 0)) begin
        claim_rd_t rd;
        claim_rd_pick = due[$urandom_range(0, due.size() - 1)];
        rd = claim_rd_open[claim_rd_pick];
        cr_rvalid <= 1'b1;
        cr_rslot  <= CLAIM_SLOT_W'(rd.slot);
        cr_rdata  <= mem_group(rd.addr + ADDR_W'(rd.sent * GB));
        cr_rresp  <= (rd.addr == claim_rd_err_addr) ? 2'b10 : 2'b00;
        cr_rlast  <= (rd.sent == 64 / GB - 1);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (cr_rvalid) begin
        claim_rd_open[claim_rd_pick].sent++;
        if (claim_rd_open[claim_rd_pick].sent == 64 / GB) claim_rd_open.delete(claim_rd_pick);
      end
      if (cr_valid && cr_ready) begin
        claim_rd_t rd;
        rd = '{slot: int'(cr.slot), addr: cr.addr, due: cycle + $urandom_range(3, 2 * R_LAT),
               sent: 0};
        if (cr.addr[5:0] != 6'd0) fail("claim read is not one line");
        foreach (claim_rd_open[i]) begin
          if (claim_rd_open[i].slot == rd.slot) fail("claim read on a slot still in flight");
        end
        if (claim_reads.size() > 0 && cycle - claim_reads[$].due < 16) begin
          fail("claim reads taken less than 16 cycles apart");
        end
        claim_rd_open.push_back(rd);
        rd.due = cycle;
        claim_reads.push_back(rd);
      end
    end
  end

  // CLAIM REGISTERS, INVALIDATES, ERRORS AND RESULTS
  typedef struct {
    int                cycle;
    int                ctx;
    logic [ADDR_W-1:0] info;
  } err_t;
  typedef struct {
    int                cycle;
    elk_claim_result_t result;
    bit                copy;
  } result_t;
  int       head_adv_at  [$];
  int       inv_at       [$];
  int       inv_seq      [$];
  err_t     wr_errs      [$];
  elk_cpl_t cpls         [$];
  int       cpl_at       [$];
  result_t  results      [$];
  int       claim_cmt_at [$];
  int       copy_pulses = 0;

  always @(negedge clk) claim_inv_ready <= ($urandom_range(0, 2) == 0);

  always @(posedge clk) begin
    if (rst_n) begin
      if (claim_head_adv) begin
        head_adv_at.push_back(cycle);
        claim_regs.free_head <= (claim_regs.free_head + 1 == claim_regs.free_size) ? '0 :
                                claim_regs.free_head + 1;
      end
      if (claim_inv_valid && claim_inv_ready) begin
        inv_at.push_back(cycle);
        inv_seq.push_back(int'(claim_inv_seq));
      end
      if (wr_err_valid) begin
        wr_errs.push_back('{cycle: cycle, ctx: int'(wr_err_ctx), info: wr_err_info});
      end
      if (s_cpl_valid) begin
        cpls.push_back(s_cpl);
        cpl_at.push_back(cycle);
      end
      if (claim_result_valid) results.push_back('{cycle: cycle, result: claim_result,
                                                  copy: claim_copy});
      if (claim_copy) copy_pulses++;
      if (cmt_valid && cmt.op == OP_CLAIM) claim_cmt_at.push_back(cycle);
    end
  end

  // INSTRUCTIONS
  // Each context runs its instructions one after the other; contexts share the ports.
  int       inum              [NUM_CTX];
  int       rob = 0;
  semaphore gi_port = new(1);
  semaphore si_port = new(1);
  semaphore cmt_port = new(1);

  function automatic elk_uop_t make_uop(int ctx, elk_op_e op, logic [63:0] word, int nregs,
                                        int preg0, int u_rob);
    elk_uop_t u;
    u                 = '0;
    u.dec.ctx         = CTX_W'(ctx);
    u.dec.inum        = INUM_W'(inum[ctx]);
    u.dec.op          = op;
    u.dec.word        = word;
    u.dec.word[63:58] = op;
    u.dec.dst         = '{valid: (op == OP_LOAD), base: '0, n: 3'(nregs)};
    u.rob             = ROB_W'(u_rob);
    for (int r = 0; r < nregs; r++) u.pdst[r] = PREG_W'(preg0 + r);
    u.psrc_a[0] = PREG_W'(preg0);
    return u;
  endfunction

  function automatic int new_rob();
    int r;
    r   = rob % NUM_ROB;
    rob = rob + 1;
    return r;
  endfunction

  task automatic commit(int ctx, elk_op_e op, int c_rob, int c_inum);
    cmt_port.get(1);
    @(negedge clk);
    cmt_valid <= 1'b1;
    cmt       <= '0;
    cmt.ctx   <= CTX_W'(ctx);
    cmt.op    <= op;
    cmt.rob   <= ROB_W'(c_rob);
    cmt.inum  <= INUM_W'(c_inum);
    @(negedge clk);
    cmt_valid <= 1'b0;
    cmt_port.put(1);
  endtask

  // A flush squashes the context's only instruction in flight, as a trap of it would.
  semaphore flush_port = new(1);

  task automatic do_flush(int ctx);
    flush_port.get(1);
    @(negedge clk);
    flush_valid <= 1'b1;
    flush_ctx   <= CTX_W'(ctx);
    @(negedge clk);
    flush_valid <= 1'b0;
    flush_port.put(1);
  endtask

  task automatic issue_si(elk_uop_t u);
    si_port.get(1);
    @(negedge clk);
    si_valid <= 1'b1;
    si       <= u;
    do @(posedge clk); while (!si_ready);
    @(negedge clk);
    si_valid <= 1'b0;
    si_port.put(1);
  endtask

  // Issue a load of one register and return after its completion and commit.
  task automatic do_load(int ctx, logic [ADDR_W-1:0] addr, int preg, bit squash = 1'b0);
    int my_rob;
    int my_inum;
    elk_uop_t u;
    my_rob  = new_rob();
    my_inum = inum[ctx];
    u       = make_uop(ctx, OP_LOAD, {30'd0, addr[39:6]}, 1, preg, my_rob);
    inum[ctx]++;
    gi_port.get(1);
    @(negedge clk);
    gi_valid <= 1'b1;
    gi       <= u;
    do @(posedge clk); while (!gi_ready);
    @(negedge clk);
    gi_valid <= 1'b0;
    gi_port.put(1);
    while (!(g_cpl_valid && g_cpl.rob == ROB_W'(my_rob) && g_cpl.ctx == CTX_W'(ctx))) begin
      @(posedge clk);
    end
    if (squash) begin
      do_flush(ctx);
      inum[ctx] = my_inum;
    end else begin
      commit(ctx, OP_LOAD, my_rob, my_inum);
    end
  endtask

  task automatic do_store(int ring, logic [ADDR_W-1:0] base, int size, int wptr, int vl, int preg,
                          int ctx = 0, bit squash = 1'b0);
    int my_rob;
    int my_inum;
    elk_uop_t u;
    my_rob = new_rob();
    my_inum = inum[ctx];
    u = make_uop(ctx, OP_SCATTER, {28'd0, 2'(ring), 2'd0, 32'd0}, 1, preg, my_rob);
    u.dec.cfg.vl = VL_W'(vl);
    u.dec.cfg.ring.base = base;
    u.dec.cfg.ring.size = RING_SIZE_W'(size);
    u.dec.cfg.ring.wptr = RING_SIZE_W'(wptr);
    inum[ctx]++;
    issue_si(u);
    while (!(s_cpl_valid && s_cpl.rob == ROB_W'(my_rob) && s_cpl.ctx == CTX_W'(ctx))) begin
      @(posedge clk);
    end
    if (squash) begin
      do_flush(ctx);
      inum[ctx] = my_inum;
    end else begin
      commit(ctx, OP_SCATTER, my_rob, my_inum);
    end
  endtask

  task automatic do_fence(output int done_cycle, input int ctx = 0);
    int my_rob;
    int my_inum;
    elk_uop_t u;
    my_rob  = new_rob();
    my_inum = inum[ctx];
    u       = make_uop(ctx, OP_FENCE, '0, 0, 0, my_rob);
    inum[ctx]++;
    issue_si(u);
    while (!(s_cpl_valid && s_cpl.rob == ROB_W'(my_rob) && s_cpl.ctx == CTX_W'(ctx))) begin
      @(posedge clk);
    end
    done_cycle = cycle;
    commit(ctx, OP_FENCE, my_rob, my_inum);
  endtask

  // CLAIM TABLES
  // The count table, free ring and block table of the claim cases, away from every ring above.
  // Expected values follow the table layout of the specification, not the engine.
  localparam logic [ADDR_W-1:0] CL_COUNT = 40'h40000000;
  localparam logic [ADDR_W-1:0] CL_FREE = 40'h40010000;
  localparam logic [ADDR_W-1:0] CL_BT = 40'h40020000;
  localparam int unsigned CL_RING = 8;  // free ring words
  localparam int unsigned CL_SHIFT = 12;  // page shift of every claim case
  localparam int unsigned CL_LINES = (1 << CL_SHIFT) / 64;
  localparam int ROUNDS = 17;  // offsets of a claim completion against a fence

  function automatic void put_bytes(logic [ADDR_W-1:0] addr, logic [63:0] value, int bytes);
    for (int k = 0; k < bytes; k++) mem[addr+ADDR_W'(k)] = value[8*k+:8];
  endfunction

  function automatic logic [63:0] get_bytes(logic [ADDR_W-1:0] addr, int bytes);
    logic [63:0] value;
    value = '0;
    for (int k = 0; k < bytes; k++) value[8*k+:8] = mem_byte(addr + ADDR_W'(k));
    return value;
  endfunction

  function automatic logic [ADDR_W-1:0] count_addr(int frame);
    return CL_COUNT + ADDR_W'(2 * frame);
  endfunction

  function automatic logic [ADDR_W-1:0] entry_addr(int block);
    return CL_BT + ADDR_W'(8 * block);
  endfunction

  function automatic logic [ADDR_W-1:0] frame_addr(int frame);
    return ADDR_W'(frame) << CL_SHIFT;
  endfunction

  function automatic logic [ADDR_W-1:0] line_of(logic [ADDR_W-1:0] addr);
    return {addr[ADDR_W-1:6], 6'd0};
  endfunction

  function automatic logic [63:0] make_entry(int frame, bit valid);
    return {16'h1234, 16'h5678, valid, 3'b101, FRAME_W'(frame)};
  endfunction

  function automatic void expect_value(string what, logic [63:0] got, logic [63:0] want);
    if (got !== want) fail($sformatf("%s: %h, expected %h", what, got, want));
  endfunction

  // Old frame f with random bytes, its entry and count, the new frame g at the ring head, and
  // the neighbours of both counts and of the entry, which must never change.
  task automatic claim_prepare(int block, int frame, int count, int new_frame, int head, int tail,
                               bit valid = 1'b1);
    @(negedge clk);
    put_bytes(entry_addr(block), make_entry(frame, valid), 8);
    put_bytes(entry_addr(block ^ 1), make_entry(frame + 1, 1'b1), 8);
    put_bytes(count_addr(frame), 64'(count), 2);
    put_bytes(count_addr(frame ^ 1), 64'h7777, 2);
    put_bytes(count_addr(new_frame), 64'h0, 2);
    put_bytes(count_addr(new_frame ^ 1), 64'h5555, 2);
    put_bytes(CL_FREE + ADDR_W'(4 * head), {32'd0, 4'ha, FRAME_W'(new_frame)}, 4);
    for (int k = 0; k < (1 << CL_SHIFT); k++) begin
      mem[frame_addr(frame)+ADDR_W'(k)] = 8'($urandom);
    end
    claim_regs.count_base = CL_COUNT[ADDR_W-1:6];
    claim_regs.free_base  = CL_FREE[ADDR_W-1:6];
    claim_regs.free_size  = FREE_IDX_W'(CL_RING);
    claim_regs.free_head  = FREE_IDX_W'(head);
    claim_regs.free_tail  = FREE_IDX_W'(tail);
    claim_rd_err_addr     = '1;
    claim_wr_err_addr     = '1;
  endtask

  // Bits other than the token are set in the word, because a CLAIM ignores them.
  task automatic claim_issue(input int ctx, input int token, input int seq, input int len,
                             output int c_rob, output int c_inum);
    elk_uop_t u;
    c_rob  = new_rob();
    c_inum = inum[ctx];
    u      = make_uop(ctx, OP_CLAIM, {32'h0, 16'h5a5a, 16'(token)}, 0, 0, c_rob);
    u.dec.cfg.seq.id = SEQ_ID_W'(seq);
    u.dec.cfg.seq.len = TOKEN_W'(len);
    u.dec.cfg.seq.bt_base = CL_BT[ADDR_W-1:6];
    u.dec.cfg.geom.page_shift = 5'(CL_SHIFT);
    inum[ctx]++;
    issue_si(u);
  endtask

  function automatic int find_cpl(int ctx, int c_rob, int from);
    for (int i = from; i < cpls.size(); i++) begin
      if (cpls[i].ctx == CTX_W'(ctx) && cpls[i].rob == ROB_W'(c_rob)) return i;
    end
    return -1;
  endfunction

  task automatic claim_wait(input int ctx, input int c_rob, input int from, output int idx);
    int start;
    start = cycle;
    idx   = find_cpl(ctx, c_rob, from);
    while (idx < 0 && cycle - start < 20000) begin
      @(negedge clk);
      idx = find_cpl(ctx, c_rob, from);
    end
    if (idx < 0) fail("claim never completed");
  endtask

  task automatic claim_drain();
    int start;
    start = cycle;
    @(negedge clk);
    while (claim_busy && cycle - start < 20000) @(negedge clk);
    if (claim_busy) fail("claim engine never went idle");
  endtask

  task automatic claim_commit(int ctx, int c_rob, int c_inum, int frame, bit copied);
    int n;
    n = results.size();
    commit(ctx, OP_CLAIM, c_rob, c_inum);
    repeat (2) @(negedge clk);
    if (results.size() != n + 1) begin
      fail($sformatf("%0d claim results after one commit", results.size() - n));
    end else begin
      if (results[n].cycle != claim_cmt_at[$] + 1) begin
        fail("claim result not in the cycle after commit");
      end
      expect_value("result context", 64'(results[n].result.ctx), 64'(ctx));
      expect_value("result number", 64'(results[n].result.inum), 64'(c_inum));
      expect_value("result frame", 64'(results[n].result.frame), 64'(frame));
      expect_value("result copied", 64'(results[n].result.copied), 64'(copied));
      expect_value("copy event", 64'(results[n].copy), 64'(copied));
    end
  endtask

  // A precise trap of the claim, taken as commit would take it.
  task automatic claim_trap(int ctx, int token, int len, int c_inum, elk_trap_e cause, int info,
                            int reads, int from_reads, int from_writes, int from_cpl,
                            int head);
    int c_rob;
    int my_inum;
    int idx;
    claim_issue(ctx, token, 9, len, c_rob, my_inum);
    claim_wait(ctx, c_rob, from_cpl, idx);
    if (idx >= 0) begin
      expect_value($sformatf("trap cause of %s", cause.name()), 64'(cpls[idx].trap), 64'(cause));
      expect_value($sformatf("trap information of %s", cause.name()), 64'(cpls[idx].info),
                   64'(info));
    end
    claim_drain();
    if (claim_reads.size() - from_reads != reads) begin
      fail($sformatf("%s: %0d claim reads, expected %0d", cause.name(),
                     claim_reads.size() - from_reads, reads));
    end
    if (claim_writes.size() != from_writes) fail($sformatf("%s: claim wrote", cause.name()));
    expect_value("head after a trap", 64'(claim_regs.free_head), 64'(head));
    do_flush(ctx);
    inum[ctx] = my_inum;
    if (my_inum != c_inum) fail("claim numbered out of turn");
  endtask

  // Every copy line in order with a full strobe, from the first copy write on.
  function automatic void expect_copy(int frame, int new_frame, int first, int lines);
    if (claim_writes.size() < first + lines) begin
      fail($sformatf("%0d copy writes, expected %0d", claim_writes.size() - first, lines));
      return;
    end
    for (int i = 0; i < lines; i++) begin
      if (claim_writes[first+i].addr != frame_addr(new_frame) + ADDR_W'(64 * i) ||
          claim_writes[first+i].strb != '1) begin
        fail($sformatf("copy write %0d to %h with strobe %h", i, claim_writes[first+i].addr,
                       claim_writes[first+i].strb));
        return;
      end
    end
    for (int k = 0; k < 64 * lines; k++) begin
      logic [ADDR_W-1:0] offset;
      offset = ADDR_W'(k);
      if (mem_byte(frame_addr(new_frame) + offset) != mem_byte(frame_addr(frame) + offset)) begin
        fail($sformatf("byte %0d of the new frame differs from the old frame", k));
        return;
      end
    end
  endfunction

  // Claim reads from a given one on: entry, count and ring lines, then the copy lines in order.
  function automatic void expect_reads(int first, logic [ADDR_W-1:0] singles[$], int frame,
                                       int lines);
    if (claim_reads.size() - first != singles.size() + lines) begin
      fail($sformatf("%0d claim reads, expected %0d", claim_reads.size() - first,
                     singles.size() + lines));
      return;
    end
    foreach (singles[i]) begin
      if (claim_reads[first+i].addr != line_of(singles[i]) || claim_reads[first+i].slot != 0) begin
        fail($sformatf("claim read %0d of %h on slot %0d, expected %h", i,
                       claim_reads[first+i].addr, claim_reads[first+i].slot, line_of(singles[i])));
      end
    end
    for (int i = 0; i < lines; i++) begin
      claim_rd_t rd;
      rd = claim_reads[first+singles.size()+i];
      if (rd.addr != frame_addr(frame) + ADDR_W'(64 * i) || rd.slot != i % CLAIM_SLOTS) begin
        fail($sformatf("copy read %0d of %h on slot %0d", i, rd.addr, rd.slot));
        return;
      end
    end
  endfunction

  // Updates after the copy: the new count, the entry and the old count, one at a time.
  function automatic void expect_updates(int first, int block, int frame, int new_frame,
                                         int count, int done);
    logic [ADDR_W-1:0] addr[3];
    logic [63:0] strb[3];
    addr[0] = line_of(count_addr(new_frame));
    strb[0] = 64'h3 << (count_addr(new_frame) % 64);
    addr[1] = line_of(entry_addr(block));
    strb[1] = 64'hff << (entry_addr(block) % 64);
    addr[2] = line_of(count_addr(frame));
    strb[2] = 64'h3 << (count_addr(frame) % 64);
    if (claim_writes.size() - first != done) begin
      fail($sformatf("%0d update writes, expected %0d", claim_writes.size() - first, done));
      return;
    end
    for (int u = 0; u < done; u++) begin
      if (claim_writes[first+u].addr != addr[u] || claim_writes[first+u].strb != strb[u]) begin
        fail($sformatf("update write %0d to %h with strobe %h, expected %h with %h", u,
                       claim_writes[first+u].addr, claim_writes[first+u].strb, addr[u], strb[u]));
      end
      if (claim_writes[first+u].aw_at <= claim_writes[first+u-1].b_at) begin
        fail($sformatf("update write %0d sent before the B of the write before it", u));
      end
    end
  endfunction

  task automatic claim_cases();
    int c_rob;
    int c_inum;
    int idx;
    int n_rd;
    int n_wr;
    int n_cpl;
    int n_inv;
    int n_err;
    int n_head;
    int fence_done;
    logic [ADDR_W-1:0] singles[$];

    // COUNT 1, HELD OFF FIRST
    // The claim waits while hold is set, then reads the entry and the count and writes nothing.
    n_rd  = claim_reads.size();
    n_wr  = claim_writes.size();
    n_cpl = cpls.size();
    n_inv = inv_at.size();
    claim_prepare(2, 'h1000, 1, 'h1100, 0, 3);
    claim_regs.hold = 1'b1;
    claim_issue(0, 37, 5, 100, c_rob, c_inum);
    repeat (100) @(negedge clk);
    if (claim_reads.size() != n_rd || !fence_busy[0]) fail("claim started while held");
    claim_regs.hold = 1'b0;
    claim_wait(0, c_rob, n_cpl, idx);
    if (idx >= 0) expect_value("count 1 trap", 64'(cpls[idx].trap), 64'(TRAP_NONE));
    singles = '{entry_addr(2), count_addr('h1000)};
    expect_reads(n_rd, singles, 0, 0);
    if (claim_writes.size() != n_wr) fail("claim of count 1 wrote");
    if (inv_at.size() != n_inv) fail("claim of count 1 invalidated");
    claim_commit(0, c_rob, c_inum, 'h1000, 1'b0);
    expect_value("head after count 1", 64'(claim_regs.free_head), 0);
    $display("claim of count 1: completed at %0d", cpl_at[idx]);

    // COUNT 2, COPY OF A 4 KIB FRAME
    // Behind a committed store of the context, whose partial line must be written first. The
    // ring head wraps from 7 to 0 and the ring word has bits 31:28 set.
    begin
      logic [ADDR_W-1:0] store_base;
      int block;
      int frame;
      int new_frame;
      block      = 9;
      frame      = 'h1203;
      new_frame  = 'h1342;
      store_base = 40'hd0000;
      n_rd       = claim_reads.size();
      n_wr       = claim_writes.size();
      n_cpl      = cpls.size();
      n_inv      = inv_at.size();
      n_head     = head_adv_at.size();
      claim_prepare(block, frame, 2, new_frame, 7, 2);
      do_store(0, store_base, 4096, 0, 16, 12, 1);
      claim_issue(1, 16 * block + 6, 6, 200, c_rob, c_inum);
      claim_wait(1, c_rob, n_cpl, idx);
      if (idx >= 0) expect_value("copy trap", 64'(cpls[idx].trap), 64'(TRAP_NONE));
      if (!b_cycle.exists(store_base) || claim_reads.size() == n_rd ||
          claim_reads[n_rd].due <= b_cycle[store_base]) begin
        fail("claim read before the B of an older store line");
      end
      singles = '{entry_addr(block), count_addr(frame), CL_FREE + ADDR_W'(4 * 7)};
      expect_reads(n_rd, singles, frame, CL_LINES);
      expect_copy(frame, new_frame, n_wr, CL_LINES);
      expect_updates(n_wr + CL_LINES, block, frame, new_frame, 2, 3);
      if (claim_writes.size() >= n_wr + CL_LINES + 1 &&
          claim_writes[n_wr+CL_LINES].aw_at <= claim_writes[n_wr+CL_LINES-1].b_at) begin
        fail("update written before the last copy B");
      end
      expect_value("new count", get_bytes(count_addr(new_frame), 2), 1);
      expect_value("old count", get_bytes(count_addr(frame), 2), 1);
      expect_value("entry", get_bytes(entry_addr(block), 8), make_entry(new_frame, 1'b1));
      expect_value("other entry", get_bytes(entry_addr(block ^ 1), 8), make_entry(frame + 1, 1'b1));
      expect_value("neighbour of the old count", get_bytes(count_addr(frame ^ 1), 2), 'h7777);
      expect_value("neighbour of the new count", get_bytes(count_addr(new_frame ^ 1), 2), 'h5555);
      expect_value("head after the copy", 64'(claim_regs.free_head), 0);
      if (head_adv_at.size() != n_head + 1 || claim_writes.size() < n_wr + CL_LINES + 1 ||
          head_adv_at[$] != claim_writes[n_wr+CL_LINES].b_at) begin
        fail("head not advanced exactly in the cycle of the new count's B");
      end
      if (inv_at.size() != n_inv + 1 || inv_seq[$] != 6) begin
        fail("copy not followed by one invalidate of its sequence");
      end else begin
        if (inv_at[$] <= claim_writes[$].b_at) fail("invalidate before the last B");
        if (idx >= 0 && cpl_at[idx] <= inv_at[$]) fail("claim completed before its invalidate");
      end
      claim_commit(1, c_rob, c_inum, new_frame, 1'b1);
      do_fence(fence_done, 1);
      $display("claim with copy: reads from %0d, completed at %0d", claim_reads[n_rd].due,
               cpl_at[idx]);
    end

    // PRECISE TRAPS
    // Count 0, an empty ring, an invalid entry and bounds, each with the accesses it needs.
    n_rd  = claim_reads.size();
    n_wr  = claim_writes.size();
    n_cpl = cpls.size();
    claim_prepare(3, 'h1400, 0, 'h1480, 1, 4);
    claim_trap(0, 16 * 3 + 1, 100, inum[0], TRAP_COUNT, 3, 2, n_rd, n_wr, n_cpl, 1);

    n_rd = claim_reads.size();
    claim_prepare(21, 'h1500, 3, 'h1580, 4, 4);
    claim_trap(1, 16 * 21, 400, inum[1], TRAP_NO_FRAME, 21, 2, n_rd, n_wr, n_cpl, 4);

    n_rd = claim_reads.size();
    claim_prepare(4, 'h1600, 2, 'h1680, 2, 5, 1'b0);
    claim_trap(0, 16 * 4 + 15, 100, inum[0], TRAP_BT_FAULT, 4, 1, n_rd, n_wr, n_cpl, 2);

    n_rd = claim_reads.size();
    claim_prepare(5, 'h1700, 2, 'h1780, 2, 5);
    claim_trap(1, 90, 90, inum[1], TRAP_BOUNDS, 90, 0, n_rd, n_wr, n_cpl, 2);
    $display("claim traps: count 0, no free frame, invalid entry and bounds taken");

    // READ ERROR ON THE COPY
    // The sixth copy read answers SLVERR. It is a bus error of the context with the line address,
    // the claim never completes, and nothing of the tables changes.
    begin
      int my_inum;
      n_rd   = claim_reads.size();
      n_wr   = claim_writes.size();
      n_cpl  = cpls.size();
      n_inv  = inv_at.size();
      n_err  = wr_errs.size();
      n_head = head_adv_at.size();
      claim_prepare(6, 'h1800, 2, 'h1880, 3, 6);
      claim_rd_err_addr = frame_addr('h1800) + 40'd320;
      claim_issue(0, 16 * 6, 7, 100, c_rob, my_inum);
      claim_drain();
      if (wr_errs.size() != n_err + 1) begin
        fail("copy read error not reported once");
      end else begin
        expect_value("read error context", 64'(wr_errs[$].ctx), 0);
        expect_value("read error address", 64'(wr_errs[$].info), 64'(claim_rd_err_addr));
      end
      if (!fence_busy[0]) fail("failed claim left its fence slot before the flush");
      do_flush(0);
      inum[0] = my_inum;
      repeat (4) @(negedge clk);
      if (fence_busy[0]) fail("fence slot held after the flush");
      if (find_cpl(0, c_rob, n_cpl) >= 0) fail("claim completed after a read error");
      foreach (claim_writes[i]) begin
        if (i >= n_wr && (claim_writes[i].addr >> CL_SHIFT) != ADDR_W'('h1880)) begin
          fail("claim wrote outside the new frame after a read error");
        end
      end
      expect_value("old count after a read error", get_bytes(count_addr('h1800), 2), 2);
      expect_value("new count after a read error", get_bytes(count_addr('h1880), 2), 0);
      expect_value("entry after a read error", get_bytes(entry_addr(6), 8),
                   make_entry('h1800, 1'b1));
      if (head_adv_at.size() != n_head || inv_at.size() != n_inv) begin
        fail("head advanced or invalidate sent after a read error");
      end
      $display("claim read error: reported at %0d", wr_errs[$].cycle);
    end

    // WRITE ERROR ON THE ENTRY
    // The new count is written and the head advances with its B. The entry write answers
    // SLVERR, so the old count is never written, and the invalidate still goes out.
    begin
      int my_inum;
      n_rd   = claim_reads.size();
      n_wr   = claim_writes.size();
      n_cpl  = cpls.size();
      n_inv  = inv_at.size();
      n_err  = wr_errs.size();
      n_head = head_adv_at.size();
      claim_prepare(13, 'h1900, 4, 'h1980, 5, 1);
      claim_wr_err_addr = line_of(entry_addr(13));
      claim_issue(1, 16 * 13 + 2, 8, 300, c_rob, my_inum);
      claim_drain();
      if (wr_errs.size() != n_err + 1) begin
        fail("entry write error not reported once");
      end else begin
        expect_value("write error context", 64'(wr_errs[$].ctx), 1);
        expect_value("write error address", 64'(wr_errs[$].info), 64'(claim_wr_err_addr));
      end
      do_flush(1);
      inum[1] = my_inum;
      repeat (4) @(negedge clk);
      if (find_cpl(1, c_rob, n_cpl) >= 0) fail("claim completed after a write error");
      expect_copy('h1900, 'h1980, n_wr, CL_LINES);
      expect_updates(n_wr + CL_LINES, 13, 'h1900, 'h1980, 4, 2);
      expect_value("new count after an entry error", get_bytes(count_addr('h1980), 2), 1);
      expect_value("old count after an entry error", get_bytes(count_addr('h1900), 2), 4);
      expect_value("entry after its write error", get_bytes(entry_addr(13), 8),
                   make_entry('h1900, 1'b1));
      expect_value("head after an entry error", 64'(claim_regs.free_head), 6);
      if (head_adv_at.size() != n_head + 1) fail("head not advanced once by the new count's B");
      if (inv_at.size() != n_inv + 1 || inv_seq[$] != 8) fail("no invalidate after an entry error");
      $display("claim write error: reported at %0d", wr_errs[$].cycle);
    end

    // FLUSH DURING THE COPY
    // Nothing is written after the flush, no table changes and no invalidate is sent.
    begin
      int my_inum;
      n_rd   = claim_reads.size();
      n_wr   = claim_writes.size();
      n_cpl  = cpls.size();
      n_inv  = inv_at.size();
      n_err  = wr_errs.size();
      n_head = head_adv_at.size();
      claim_prepare(30, 'h1a00, 2, 'h1a80, 6, 2);
      claim_issue(0, 16 * 30 + 9, 10, 1000, c_rob, my_inum);
      while (claim_writes.size() < n_wr + 10) @(negedge clk);
      do_flush(0);
      inum[0] = my_inum;
      claim_drain();
      repeat (4) @(negedge clk);
      if (find_cpl(0, c_rob, n_cpl) >= 0) fail("flushed claim completed");
      foreach (claim_writes[i]) begin
        if (i >= n_wr && (claim_writes[i].addr >> CL_SHIFT) != ADDR_W'('h1a80)) begin
          fail("flushed claim wrote outside the new frame");
        end
      end
      if (claim_writes.size() >= n_wr + CL_LINES) fail("flushed claim finished its copy");
      expect_value("old count after a flush", get_bytes(count_addr('h1a00), 2), 2);
      expect_value("new count after a flush", get_bytes(count_addr('h1a80), 2), 0);
      expect_value("entry after a flush", get_bytes(entry_addr(30), 8), make_entry('h1a00, 1'b1));
      expect_value("head after a flush", 64'(claim_regs.free_head), 6);
      if (head_adv_at.size() != n_head || inv_at.size() != n_inv || wr_errs.size() != n_err) begin
        fail("flush during the copy advanced the head, invalidated or reported an error");
      end
      $display("claim flushed during the copy: %0d lines written", claim_writes.size() - n_wr);
    end

    // FLUSH AFTER THE NEW COUNT IS SENT
    // The head still advances with that write's B and the invalidate still goes out.
    begin
      int my_inum;
      n_rd   = claim_reads.size();
      n_wr   = claim_writes.size();
      n_cpl  = cpls.size();
      n_inv  = inv_at.size();
      n_err  = wr_errs.size();
      n_head = head_adv_at.size();
      claim_prepare(40, 'h1b00, 3, 'h1b80, 6, 2);
      claim_issue(1, 16 * 40 + 3, 11, 1000, c_rob, my_inum);
      @(negedge clk);
      while (!(awvalid && awid == AXI_ID_W'(NUM_LINES) &&
               awaddr == line_of(count_addr('h1b80)))) begin
        @(negedge clk);
      end
      do_flush(1);
      inum[1] = my_inum;
      claim_drain();
      repeat (4) @(negedge clk);
      if (find_cpl(1, c_rob, n_cpl) >= 0) fail("claim flushed in its updates completed");
      expect_updates(n_wr + CL_LINES, 40, 'h1b00, 'h1b80, 3, 1);
      expect_value("new count after a flush in the updates", get_bytes(count_addr('h1b80), 2), 1);
      expect_value("old count after a flush in the updates", get_bytes(count_addr('h1b00), 2), 3);
      expect_value("entry after a flush in the updates", get_bytes(entry_addr(40), 8),
                   make_entry('h1b00, 1'b1));
      expect_value("head after a flush in the updates", 64'(claim_regs.free_head), 7);
      if (head_adv_at.size() != n_head + 1) fail("head not advanced after a flushed count write");
      if (inv_at.size() != n_inv + 1 || inv_seq[$] != 11) begin
        fail("no invalidate after a flush in the updates");
      end
      if (wr_errs.size() != n_err) fail("flush in the updates reported an error");
      $display("claim flushed in its updates: head advanced at %0d", head_adv_at[$]);
    end

    // TWO CONTEXTS CLAIM BLOCKS OF ONE FRAME
    // Blocks 50 and 51 map one frame with count 2. The claim served first copies, and the other
    // waits for the engine, then finds count 1 and keeps the frame.
    begin
      int rob_of[2];
      int inum_of[2];
      int idx_of[2];
      int first;
      n_cpl = cpls.size();
      n_inv = inv_at.size();
      claim_prepare(50, 'h1c00, 2, 'h1c80, 1, 5);
      put_bytes(entry_addr(51), make_entry('h1c00, 1'b1), 8);
      fork
        claim_issue(0, 16 * 50, 12, 1000, rob_of[0], inum_of[0]);
        claim_issue(1, 16 * 51, 12, 1000, rob_of[1], inum_of[1]);
      join
      claim_wait(0, rob_of[0], n_cpl, idx_of[0]);
      claim_wait(1, rob_of[1], n_cpl, idx_of[1]);
      if (idx_of[0] >= 0 && idx_of[1] >= 0) begin
        first = (cpl_at[idx_of[0]] < cpl_at[idx_of[1]]) ? 0 : 1;
        expect_value("entry of the first claim", get_bytes(entry_addr(50 + first), 8),
                     make_entry('h1c80, 1'b1));
        expect_value("entry of the second claim", get_bytes(entry_addr(51 - first), 8),
                     make_entry('h1c00, 1'b1));
        expect_value("shared frame's count", get_bytes(count_addr('h1c00), 2), 1);
        expect_value("copied frame's count", get_bytes(count_addr('h1c80), 2), 1);
        if (inv_at.size() != n_inv + 1) fail("two claims of one frame sent not one invalidate");
        claim_commit(first, rob_of[first], inum_of[first], 'h1c80, 1'b1);
        claim_commit(1 - first, rob_of[1-first], inum_of[1-first], 'h1c00, 1'b0);
        $display("two claims of one frame: context %0d copied", first);
      end
    end

    // CLAIM WRITE BESIDE A STORE LINE
    // AW is held with a copy write in its register until context 1's full store line and the
    // next copy write both wait. The line goes next, because a claim write went last, then the
    // copy write, and both the copy and the ring must be whole.
    begin
      logic [ADDR_W-1:0] store_base;
      int held;
      bit store_done;
      store_base = 40'he0000;
      n_wr       = claim_writes.size();
      n_cpl      = cpls.size();
      claim_prepare(60, 'h1d00, 2, 'h1d80, 2, 5);
      claim_issue(0, 16 * 60 + 4, 13, 1000, c_rob, c_inum);
      @(negedge clk);
      while (!(awvalid && awid == AXI_ID_W'(NUM_LINES))) @(negedge clk);
      awready <= 1'b0;
      held = aw_log.size();
      store_done = 1'b0;
      fork
        begin
          do_store(0, store_base, 4096, 0, 64, 14, 1);
          store_done = 1'b1;
        end
      join_none
      repeat (150) @(negedge clk);
      awready <= 1'b1;
      wait (store_done);
      claim_wait(0, c_rob, n_cpl, idx);
      if (aw_log.size() < held + 3) begin
        fail("too few writes after AW was let go");
      end else begin
        if (aw_log[held].id != int'(NUM_LINES)) fail("held write is not the claim's");
        if (aw_log[held+1].id == int'(NUM_LINES) || aw_log[held+1].addr != store_base) begin
          fail("store line not sent after the held claim write");
        end
        if (aw_log[held+2].id != int'(NUM_LINES)) fail("claim write not sent after the line");
      end
      expect_copy('h1d00, 'h1d80, n_wr, CL_LINES);
      claim_commit(0, c_rob, c_inum, 'h1d80, 1'b1);
      do_fence(fence_done, 1);
      expect_ring(store_base, 4096, 0, 14, 64);
      $display("claim write beside a store line: line sent at %0d, next claim write at %0d",
               aw_log[held+1].aw_at, aw_log[held+2].aw_at);
    end

    // CLAIM ERROR BESIDE A LINE ERROR
    // The entry write of context 0's claim and context 1's store line both answer SLVERR, on B
    // in consecutive cycles. The engine's error waits one cycle behind the line's, and each is
    // reported once, the line's first.
    begin
      logic [ADDR_W-1:0] store_base;
      int my_inum;
      bit store_done;
      store_base = 40'he1000;
      n_err      = wr_errs.size();
      claim_prepare(61, 'h1e00, 2, 'h1e80, 3, 6);
      claim_wr_err_addr = line_of(entry_addr(61));
      line_wr_err_addr  = store_base;
      claim_issue(0, 16 * 61 + 1, 14, 1000, c_rob, my_inum);
      @(negedge clk);
      while (!(awvalid && awid == AXI_ID_W'(NUM_LINES) && awaddr == claim_wr_err_addr)) begin
        @(negedge clk);
      end
      b_hold     = 1'b1;
      store_done = 1'b0;
      fork
        begin
          do_store(1, store_base, 4096, 0, 64, 15, 1);
          store_done = 1'b1;
        end
      join_none
      for (int n = 0; n < 2000 && b_q.size() < 2; n++) @(negedge clk);
      if (b_q.size() != 2) fail($sformatf("%0d writes wait for B, expected 2", b_q.size()));

      // Claim write first, the line in the next cycle
      @(posedge clk);
      if (b_q[0].id != int'(NUM_LINES)) begin
        wr_t w;
        w      = b_q[0];
        b_q[0] = b_q[1];
        b_q[1] = w;
      end
      b_q[0].due = cycle;
      b_q[1].due = cycle;
      b_hold     = 1'b0;
      wait (store_done);
      claim_drain();
      if (wr_errs.size() != n_err + 2) begin
        fail($sformatf("%0d write errors reported, expected 2", wr_errs.size() - n_err));
      end else begin
        expect_value("first error context", 64'(wr_errs[n_err].ctx), 1);
        expect_value("first error address", 64'(wr_errs[n_err].info), 64'(store_base));
        expect_value("second error context", 64'(wr_errs[n_err+1].ctx), 0);
        expect_value("second error address", 64'(wr_errs[n_err+1].info), 64'(claim_wr_err_addr));
        expect_value("cycles between the errors",
                     64'(wr_errs[n_err+1].cycle - wr_errs[n_err].cycle), 1);
      end
      do_flush(0);
      inum[0] = my_inum;
      expect_value("entry after its write error", get_bytes(entry_addr(61), 8),
                   make_entry('h1e00, 1'b1));
      expect_value("old count after an entry error", get_bytes(count_addr('h1e00), 2), 2);
      line_wr_err_addr = '1;
      $display("claim error beside a line error: reported at %0d and %0d", wr_errs[$-1].cycle,
               wr_errs[$].cycle);
    end

    // CLAIM COMPLETION BESIDE A FENCE
    // Context 1's fence waits for the B of its store line, and context 0's claim of count 1 for
    // its count read. The two are let go at offsets from -8 to 8 cycles, so that in some round
    // the fence is ready in the cycle the claim completes. The claim then goes first and the
    // fence in the next cycle, and no fence waits longer than that.
    begin
      int fence_at[ROUNDS];
      int claim_at[ROUNDS];
      int b_at[ROUNDS];
      int fastest;
      int delayed;
      for (int r = 0; r < ROUNDS; r++) begin
        logic [ADDR_W-1:0] store_base;
        elk_uop_t u;
        int frame;
        int fence_rob;
        int fence_inum;
        int offset;
        int fence_idx;
        offset     = r - ROUNDS / 2;
        store_base = 40'he2000 + ADDR_W'(r) * 40'h1000;
        frame      = 'h2000 + 16 * r;
        n_rd       = claim_reads.size();
        n_cpl      = cpls.size();
        claim_prepare(64 + 2 * r, frame, 1, 'h2800, 4, 1);

        b_hold = 1'b1;
        do_store(1, store_base, 4096, 0, 64, 16, 1);
        for (int n = 0; n < 2000 && b_q.size() == 0; n++) @(negedge clk);
        fence_rob  = new_rob();
        fence_inum = inum[1];
        u          = make_uop(1, OP_FENCE, '0, 0, 0, fence_rob);
        inum[1]++;
        issue_si(u);

        claim_issue(0, 16 * (64 + 2 * r) + 5, 15, 2000, c_rob, c_inum);
        for (int n = 0; n < 2000 && claim_reads.size() < n_rd + 2; n++) @(negedge clk);
        if (claim_reads.size() < n_rd + 2) fail("count read of a claim beside a fence not sent");
        cr_hold   = 1'b1;
        cr_steady = 1'b1;
        while (claim_rd_open.size() == 0 || cycle < claim_rd_open[0].due + 1) @(posedge clk);
        fork
          begin
            repeat ((offset > 0) ? offset : 0) @(posedge clk);
            b_q[0].due = cycle;
            b_hold     = 1'b0;
          end
          begin
            repeat ((offset < 0) ? -offset : 0) @(posedge clk);
            cr_hold = 1'b0;
          end
        join

        claim_wait(0, c_rob, n_cpl, idx);
        claim_at[r] = (idx >= 0) ? cpl_at[idx] : 0;
        fence_idx   = find_cpl(1, fence_rob, n_cpl);
        for (int n = 0; n < 2000 && fence_idx < 0; n++) begin
          @(negedge clk);
          fence_idx = find_cpl(1, fence_rob, n_cpl);
        end
        if (fence_idx < 0) fail("fence beside a claim never completed");
        fence_at[r] = (fence_idx >= 0) ? cpl_at[fence_idx] : 0;
        b_at[r]     = b_cycle[store_base];
        cr_steady   = 1'b0;
        claim_commit(0, c_rob, c_inum, frame, 1'b0);
        commit(1, OP_FENCE, fence_rob, fence_inum);
        expect_value("count after a claim beside a fence", get_bytes(count_addr(frame), 2), 1);
      end

      fastest = fence_at[0] - b_at[0];
      for (int r = 1; r < ROUNDS; r++) begin
        if (fence_at[r] - b_at[r] < fastest) fastest = fence_at[r] - b_at[r];
      end
      delayed = 0;
      for (int r = 0; r < ROUNDS; r++) begin
        if (fence_at[r] == claim_at[r]) fail("fence and claim completed in one cycle");
        if (fence_at[r] - b_at[r] > fastest + 1) fail("fence waited more than a cycle for a claim");
        if (fence_at[r] - b_at[r] == fastest + 1) begin
          delayed++;
          if (claim_at[r] != fence_at[r] - 1) fail("fence delayed with no claim completion");
        end
      end
      if (delayed == 0) fail("no fence was ready in the cycle of a claim completion");
      $display("claim completion beside a fence: %0d of %0d fences waited a cycle", delayed,
               ROUNDS);
    end

    if (claim_busy || fence_busy != '0 || !s_idle) fail("claim engine or fence busy at the end");
    if (copy_pulses != 3) fail($sformatf("%0d copy events, expected 3", copy_pulses));
  endtask

  function automatic void expect_bytes(logic [ADDR_W-1:0] addr, int preg, int first, int count);
    for (int k = 0; k < count; k++) begin
      int b;
      logic [7:0] want;
      b    = first + k;
      want = reg_group(preg, b / GB)[8*(b%GB)+:8];
      if (mem_byte(addr + ADDR_W'(k)) != want) begin
        fail($sformatf(
             "memory %h holds %h, expected %h (register byte %0d)",
             addr + ADDR_W'(k),
             mem_byte(
                 addr + ADDR_W'(k)
             ),
             want,
             b
             ));
        break;
      end
    end
  endfunction

  // Check that ring bytes from wptr onward hold the register's first bytes.
  function automatic void expect_ring(logic [ADDR_W-1:0] base, int size, int wptr, int preg,
                                      int count);
    for (int k = 0; k < count; k++) begin
      logic [ADDR_W-1:0] addr;
      logic [7:0] want;
      addr = base + ADDR_W'((wptr + k) % size);
      want = reg_group(preg, k / GB) [8*(k%GB)+:8];
      if (mem_byte(addr) != want) begin
        fail($sformatf("ring byte %0d at %h holds %h, expected %h", k, addr, mem_byte(addr), want));
        break;
      end
    end
  endfunction

  // QUANTIZE-ON-WRITE REFERENCE
  // Worked in real arithmetic from the format definitions, independently of the converter. A
  // product of two BF16 values is exact in a double.
  int qsat_total = 0;

  always @(posedge clk) qsat_total <= qsat_total + int'(s_qsat);

  // Powers of two are built by hand, because the coverage build rejects a real raised to an
  // integer power.
  function automatic real pow2(int n);
    real v = 1.0;
    repeat (n < 0 ? -n : n) v = (n < 0) ? v / 2.0 : v * 2.0;
    return v;
  endfunction

  function automatic real bf16_real(logic [15:0] h);
    real v;
    v = (1.0 + real'(h[6:0]) / 128.0) * pow2(int'(h[14:7]) - 127);
    return h[15] ? -v : v;
  endfunction

  function automatic real fp8_real(logic [6:0] c);
    if (c[6:3] == 4'd0) return real'(c[2:0]) * pow2(-9);
    return (1.0 + real'(c[2:0]) / 8.0) * pow2(int'(c[6:3]) - 7);
  endfunction

  function automatic real round_even(real y);
    real f;
    f = $floor(y);
    if (y - f > 0.5) return f + 1.0;
    if (y - f < 0.5) return f;
    return ($floor(f / 2.0) * 2.0 == f) ? f : f + 1.0;
  endfunction

  function automatic void ref_quant(input logic [15:0] x, input logic [15:0] qm, input bit int8,
                                    output logic [7:0] q, output bit sat);
    bit  x_nan;
    bit  x_inf;
    bit  x_zero;
    bit  m_nan;
    bit  m_inf;
    bit  m_zero;
    bit  sign;
    real p;
    real r;
    int  e;
    x_nan  = (x[14:7] == 8'hff) && (x[6:0] != 0);
    x_inf  = (x[14:7] == 8'hff) && (x[6:0] == 0);
    x_zero = (x[14:7] == 8'h00);
    m_nan  = (qm[14:7] == 8'hff) && (qm[6:0] != 0);
    m_inf  = (qm[14:7] == 8'hff) && (qm[6:0] == 0);
    m_zero = (qm[14:7] == 8'h00);
    sign   = x[15] ^ qm[15];
    if (x_nan || m_nan || (x_inf && m_zero) || (x_zero && m_inf)) begin
      q   = int8 ? 8'h00 : 8'h7f;
      sat = 1'b1;
      return;
    end
    if (x_inf || m_inf) begin
      q   = int8 ? (sign ? 8'h81 : 8'h7f) : {sign, 7'h7e};
      sat = 1'b1;
      return;
    end
    if (x_zero || m_zero) begin
      q   = int8 ? 8'h00 : {sign, 7'h00};
      sat = 1'b0;
      return;
    end
    p = bf16_real({1'b0, x[14:0]}) * bf16_real({1'b0, qm[14:0]});
    if (int8) begin
      r   = round_even(p);
      sat = r > 127.0;
      if (sat) r = 127.0;
      q = sign ? 8'(-int'(r)) : 8'(int'(r));
      return;
    end
    e = 0;
    while (p >= pow2(e + 1)) e++;
    while (p < pow2(e)) e--;
    if (e < -6) e = -6;
    r   = round_even(p / pow2(e - 3)) * pow2(e - 3);
    sat = r > 448.0;
    if (sat) r = 448.0;
    q = {sign, 7'h00};
    for (int c = 1; c < 127; c++) begin
      if (fp8_real(7'(c)) == r) q = {sign, 7'(c)};
    end
  endfunction

  // Issue a QSCATTER and commit it once it has completed. Returns the saturations it should
  // count, and writes the expected bytes into ref_mem.
  task automatic do_qstore(input int ring, input logic [ADDR_W-1:0] base, input int size,
                           input int wptr, input int vl, input int preg, input bit int8,
                           input logic [15:0] qm, output int sat_count, input int ctx = 0);
    int my_rob;
    int my_inum;
    elk_uop_t u;
    my_rob = new_rob();
    my_inum = inum[ctx];
    u = make_uop(ctx, OP_QSCATTER, {28'd0, 2'(ring), int8 ? 2'd2 : 2'd1, 16'd0, qm}, 1, preg,
                 my_rob);
    u.dec.cfg.vl = VL_W'(vl);
    u.dec.cfg.ring.base = base;
    u.dec.cfg.ring.size = RING_SIZE_W'(size);
    u.dec.cfg.ring.wptr = RING_SIZE_W'(wptr);
    inum[ctx]++;
    sat_count = 0;
    for (int k = 0; k < vl; k++) begin
      logic [7:0] q;
      bit         sat;
      ref_quant(reg_group(preg, k / (GB / 2))[16*(k%(GB/2))+:16], qm, int8, q, sat);
      ref_mem[base+ADDR_W'((wptr+k)%size)] = q;
      sat_count += int'(sat);
    end
    issue_si(u);
    while (!(s_cpl_valid && s_cpl.rob == ROB_W'(my_rob) && s_cpl.ctx == CTX_W'(ctx))) begin
      @(posedge clk);
    end
    commit(ctx, OP_QSCATTER, my_rob, my_inum);
  endtask

  function automatic void expect_ref_ring(logic [ADDR_W-1:0] base, int size, int wptr, int count,
                                          string what);
    for (int k = 0; k < count; k++) begin
      logic [ADDR_W-1:0] addr;
      addr = base + ADDR_W'((wptr + k) % size);
      if (mem_byte(addr) != ref_byte(addr)) begin
        fail($sformatf("%s: byte %0d at %h holds %h, expected %h", what, k, addr, mem_byte(addr),
                       ref_byte(addr)));
        break;
      end
    end
  endfunction

  // CONVERTER ALONE
  // Random groups of both formats go straight into a second converter, one a cycle, and every
  // byte and saturation bit is compared with ref_quant.
  localparam int unsigned CONV_GROUPS = 3000;

  logic                          qc_valid = 1'b0;
  logic           [ GROUP_W-1:0] qc_data = '0;
  elk_kv_fmt_e                   qc_fmt = KV_INT8;
  logic           [        15:0] qc_qmul = '0;
  elk_quant_tag_t                qc_tag = '0;
  logic                          qc_out_valid;
  logic           [8*QELEMS-1:0] qc_out;
  logic           [  QELEMS-1:0] qc_sat;
  elk_quant_tag_t                qc_out_tag;
  logic           [8*QELEMS-1:0] qc_want_bytes[$];
  logic           [  QELEMS-1:0] qc_want_sat  [$];
  int                            qc_checked = 0;
  bit                            qc_done = 1'b0;

  /* verilator lint_off PINCONNECTEMPTY */
  elk_scatter_quant u_quant_alone (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_valid_i   (qc_valid),
      .in_data_i    (qc_data),
      .in_fmt_i     (qc_fmt),
      .in_qmul_i    (qc_qmul),
      .in_tag_i     (qc_tag),
      .flush_valid_i(1'b0),
      .flush_ctx_i  ('0),
      .out_valid_o  (qc_out_valid),
      .out_data_o   (qc_out),
      .out_sat_o    (qc_sat),
      .out_tag_o    (qc_out_tag),
      .busy_o       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  function automatic logic [15:0] random_bf16(int low, int high);
    if ($urandom_range(0, 9) == 0) return 16'($urandom);
    return {1'($urandom), 8'($urandom_range(low, high)), 7'($urandom)};
  endfunction

  initial begin
    wait (rst_n);
    repeat (3) @(posedge clk);
    for (int n = 0; n < CONV_GROUPS; n++) begin
      logic [8*QELEMS-1:0] want_bytes;
      logic [  QELEMS-1:0] want_sat;
      @(negedge clk);
      qc_valid       <= 1'b1;
      qc_fmt         <= (n % 2 == 0) ? KV_FP8 : KV_INT8;
      qc_qmul        <= random_bf16(117, 137);
      qc_tag         <= '0;
      qc_tag.elems   <= QELEM_W'($urandom_range(1, QELEMS));
      qc_tag.sid     <= SID_W'(n);
      for (int e = 0; e < QELEMS; e++) qc_data[16*e+:16] <= random_bf16(110, 140);
      @(posedge clk);
      want_sat = '0;
      for (int e = 0; e < QELEMS; e++) begin
        bit sat;
        ref_quant(qc_data[16*e+:16], qc_qmul, qc_fmt == KV_INT8, want_bytes[8*e+:8], sat);
        if (e < int'(qc_tag.elems)) want_sat[e] = sat;
      end
      qc_want_bytes.push_back(want_bytes);
      qc_want_sat.push_back(want_sat);
    end
    @(negedge clk);
    qc_valid <= 1'b0;
    repeat (6) @(posedge clk);
    if (qc_checked != CONV_GROUPS) fail($sformatf("converter gave %0d of %0d groups", qc_checked,
                                                  CONV_GROUPS));
    $display("converter alone: %0d groups checked", qc_checked);
    qc_done = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && qc_out_valid) begin
      logic [8*QELEMS-1:0] want_bytes;
      logic [  QELEMS-1:0] want_sat;
      want_bytes = qc_want_bytes.pop_front();
      want_sat   = qc_want_sat.pop_front();
      for (int e = 0; e < QELEMS; e++) begin
        if (e < int'(qc_out_tag.elems) && qc_out[8*e+:8] !== want_bytes[8*e+:8]) begin
          fail($sformatf("converter group %0d element %0d: %h, expected %h", qc_checked, e,
                         qc_out[8*e+:8], want_bytes[8*e+:8]));
        end
      end
      if (qc_sat !== want_sat) begin
        fail($sformatf("converter group %0d saturation %h, expected %h", qc_checked, qc_sat,
                       want_sat));
      end
      qc_checked <= qc_checked + 1;
    end
  end

  // RANDOM TRAFFIC
  // Every context stores to its own rings and loads lines of them, one instruction at a time.
  // Loads check against a reference memory updated in program order at each store's commit.
  logic [7:0] ref_mem        [logic [ADDR_W-1:0]];
  int         n_squashed = 0;

  function automatic logic [7:0] ref_byte(logic [ADDR_W-1:0] addr);
    if (ref_mem.exists(addr)) return ref_mem[addr];
    return addr[7:0] ^ addr[15:8] ^ 8'h3c;
  endfunction

  task automatic check_load(int preg, logic [GROUP_W-1:0] want[4], logic [ADDR_W-1:0] addr);
    int start;
    start = cycle;
    while (vrf_cnt[preg] < 4 && cycle - start < 5000) @(posedge clk);
    if (vrf_cnt[preg] != 4) fail($sformatf("load of %h never completed its writes", addr));
    for (int g = 0; g < 4; g++) begin
      if (vrf_written[preg][g] != want[g]) begin
        fail($sformatf("load of %h group %0d returned the wrong bytes", addr, g));
        break;
      end
    end
  endtask

  task automatic random_ctx(int c, int ops);
    logic [ADDR_W-1:0] base     [NUM_RINGS];
    int                size     [NUM_RINGS];
    int                wptr     [NUM_RINGS];
    bit                busy     [        4];
    int                fence_at;
    for (int r = 0; r < NUM_RINGS; r++) begin
      base[r] = 40'h100000 * (c + 1) + 40'h4000 * r;
      size[r] = 64 * $urandom_range(1, 16);
      wptr[r] = 0;
    end
    for (int k = 0; k < 4; k++) busy[k] = 1'b0;
    for (int k = 0; k < ops; k++) begin
      int r;
      r = $urandom_range(0, NUM_RINGS - 1);
      if ($urandom_range(0, 9) < 6) begin
        int vl;
        int src;
        vl  = $urandom_range(1, (size[r] < RB) ? size[r] : RB);
        src = $urandom_range(0, NUM_PREGS - 17);
        if ($urandom_range(0, 7) == 0) begin
          do_store(r, base[r], size[r], wptr[r], vl, src, c, 1'b1);
          n_squashed++;
          continue;
        end
        do_store(r, base[r], size[r], wptr[r], vl, src, c);
        for (int b = 0; b < vl; b++) begin
          ref_mem[base[r]+ADDR_W'((wptr[r]+b)%size[r])] = reg_group(src, b / GB) [8*(b%GB)+:8];
        end
        wptr[r] = (wptr[r] + vl) % size[r];
      end else begin
        int slot;
        int preg;
        logic [ADDR_W-1:0] addr;
        logic [GROUP_W-1:0] want[4];
        slot = k % 4;
        preg = NUM_PREGS - 16 + 4 * c + slot;
        while (busy[slot]) @(posedge clk);
        addr = base[r] + ADDR_W'(64 * $urandom_range(0, size[r] / 64 - 1));
        for (int g = 0; g < 4; g++) begin
          for (int b = 0; b < GB; b++) want[g][8*b+:8] = ref_byte(addr + ADDR_W'(g * GB + b));
        end
        vrf_cnt[preg] = 0;
        busy[slot] = 1'b1;
        if ($urandom_range(0, 7) == 0) begin
          // a squashed load's register is reused only once no burst targets it
          do_load(c, addr, preg, 1'b1);
          n_squashed++;
          fork
            automatic int p = preg;
            automatic int sl = slot;
            begin
              @(posedge clk);
              while (preg_pending[p]) @(posedge clk);
              busy[sl] = 1'b0;
            end
          join_none
          continue;
        end
        do_load(c, addr, preg);
        fork
          automatic int p = preg;
          automatic int sl = slot;
          automatic logic [ADDR_W-1:0] a = addr;
          automatic logic [GROUP_W-1:0] w[4] = want;
          begin
            check_load(p, w, a);
            busy[sl] = 1'b0;
          end
        join_none
      end
      repeat ($urandom_range(0, 40)) @(posedge clk);
    end
    do_fence(fence_at, c);
    for (int k = 0; k < 4; k++) while (busy[k]) @(posedge clk);
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int b = 0; b < size[r]; b++) begin
        if (mem_byte(base[r] + ADDR_W'(b)) != ref_byte(base[r] + ADDR_W'(b))) begin
          fail($sformatf("context %0d ring %0d byte %0d differs after the fence", c, r, b));
          break;
        end
      end
    end
  endtask

  // SEQUENCE
  initial begin
    int fence_done;
    for (int c = 0; c < NUM_CTX; c++) inum[c] = 0;
    gi_valid    = 1'b0;
    gi          = '0;
    si_valid    = 1'b0;
    si          = '0;
    cmt_valid   = 1'b0;
    cmt         = '0;
    grant_valid = 1'b0;
    grant       = '0;
    rvalid      = 1'b0;
    rid         = '0;
    rdata       = '0;
    rlast       = 1'b0;
    bvalid      = 1'b0;
    bresp       = '0;
    bid         = '0;
    rd_pipe_v   = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // RING WRAP INSIDE ONE STORE
    // 64 bytes at write pointer 224 of a 256-byte ring: 32 bytes end the ring, 32 start it.
    begin
      logic [ADDR_W-1:0] base;
      base = 40'h10000;
      do_store(1, base, 256, 224, 64, 10);
      do_fence(fence_done);
      expect_bytes(base + 40'd224, 10, 0, 32);
      expect_bytes(base, 10, 32, 32);
      if (!b_cycle.exists(base + 40'd192) || !b_cycle.exists(base)) begin
        fail("wrapped store not written as two lines");
      end else begin
        if (strb_seen[base+40'd192] != 64'hffffffff_00000000) fail("strobes of the ring end line");
        if (strb_seen[base] != 64'h00000000_ffffffff) fail("strobes of the ring base line");
        if (fence_done <= b_cycle[base] || fence_done <= b_cycle[base+40'd192]) begin
          fail("fence completed before the writes were acknowledged");
        end
      end
      $display("ring wrap: lines written at %0d and %0d, fence at %0d", b_cycle[base+40'd192],
               b_cycle[base], fence_done);
    end

    // STORE, THEN A YOUNGER LOAD OF THE SAME BYTES
    // The partial line is closed by the probe and the load's burst waits for its B.
    begin
      logic [ADDR_W-1:0] base;
      int store_done;
      base = 40'h20000;
      do_store(0, base, 4096, 0, 32, 20);
      store_done = cycle;
      do_load(0, base, 40);
      repeat (2 * R_LAT) @(posedge clk);
      if (!b_cycle.exists(base)) begin
        fail("partial line not written for the younger load");
      end else begin
        if (b_cycle[base] - store_done >= 64) fail("partial line waited for the idle timeout");
        if (bq_cycle[40] <= b_cycle[base]) fail("load burst sent before the line's B");
      end
      for (int b = 0; b < 32; b++) begin
        if (vrf_written[40][0][8*b+:8] != reg_group(20, 0) [8*b+:8]) begin
          fail("load did not return the older store's bytes");
          break;
        end
      end
      $display("store then load: line B at %0d, load burst at %0d", b_cycle[base], bq_cycle[40]);
    end

    // LOAD, THEN A YOUNGER STORE TO THE SAME LINE
    // The full line is held until the committed load's beats have drained.
    begin
      logic [ ADDR_W-1:0] base;
      logic [GROUP_W-1:0] old_data;
      base = 40'h30000;
      old_data = mem_group(base);
      r_hold_until = cycle + 300;
      do_load(0, base, 50);
      do_store(2, base, 4096, 0, 64, 30);
      repeat (20) @(posedge clk);
      if (b_cycle.exists(base)) fail("line written while an older load was in flight");
      do_fence(fence_done);
      if (!aw_cycle.exists(base)) begin
        fail("line never written");
      end else if (aw_cycle[base] <= vrf_write_cycle[50]) begin
        fail("line written before the older load drained");
      end
      if (vrf_written[50][0] != old_data) fail("older load returned the younger store's bytes");
      expect_bytes(base, 30, 0, 64);
      if (fence_done <= vrf_write_cycle[50]) fail("fence completed before the load's data");
      $display("load then store: load written at %0d, line AW at %0d, fence at %0d",
               vrf_write_cycle[50], aw_cycle[base], fence_done);
    end

    // UNALIGNED MULTI-GROUP STORES WITH A WRAP, THEN A CONTIGUOUS ONE
    begin
      logic [ADDR_W-1:0] base;
      int first;
      base  = 40'h40000;
      first = (RB >= 128) ? 128 : RB;
      do_store(3, base, 320, 288, first, 60);
      do_store(3, base, 320, (288 + first) % 320, 64, 61);
      do_fence(fence_done);
      expect_ring(base, 320, 288, 60, first);
      expect_ring(base, 320, (288 + first) % 320, 61, 64);
    end

    // TWO STORES TO ONE LINE ADDRESS, WRITTEN IN ORDER
    begin
      logic [ADDR_W-1:0] base;
      base = 40'h50000;
      do_store(1, base, 64, 0, 64, 70);
      do_store(1, base, 64, 0, 64, 71);
      do_fence(fence_done);
      expect_ring(base, 64, 0, 71, 64);
      $display("same line twice: last AW at %0d, last B at %0d", aw_cycle[base], b_cycle[base]);
    end

    // TWO RINGS OVER ONE LINE ADDRESS
    // Ring 1 opens a second line at the address of ring 2's open line. Ring 2's next store must
    // not merge into its older line, which is written first, or ring 1's line puts back older
    // bytes. Ring 1 meets the line directly, then through a ring wrap, and the last store is
    // also tried as a QSCATTER.
    begin
      logic [ADDR_W-1:0] base;
      int sat_one;
      base = 40'hc0000;
      do_store(2, base, 4096, 'h30, 48, 72);
      do_store(1, base, 4096, 'h34, 48, 73);
      do_store(2, base, 4096, 'h60, 48, 74);
      do_fence(fence_done);
      expect_ring(base, 4096, 'h30, 72, 4);
      expect_ring(base, 4096, 'h34, 73, 'h2c);
      expect_ring(base, 4096, 'h60, 74, 48);

      base = 40'hc1000;
      do_store(2, base, 4096, 0, 32, 75);
      do_store(1, base, 128, 'h70, 64, 76);
      do_store(2, base, 4096, 'h20, 32, 77);
      do_fence(fence_done);
      expect_ring(base, 128, 'h70, 76, 48);
      expect_ring(base, 4096, 'h20, 77, 32);

      base = 40'hc2000;
      do_store(2, base, 4096, 'h30, 48, 72);
      do_store(1, base, 4096, 'h34, 48, 73);
      do_qstore(2, base, 4096, 'h60, RB / 2, 74, 1'b1, 16'h3f80, sat_one);
      do_fence(fence_done);
      expect_ring(base, 4096, 'h34, 73, 'h2c);
      expect_ref_ring(base, 4096, 'h60, RB / 2, "QSCATTER after a store of another ring");
      $display("two rings over one line: last B at %0d, fence at %0d", b_cycle[base], fence_done);
    end

    // FLUSH OF AN UNCOMMITTED STORE, QUIESCENCE
    // The squashed store is never written, the context restarts from its number, and a partial
    // line of a committed store is written on quiescence well before the idle time.
    begin
      logic [ADDR_W-1:0] base;
      int my_rob;
      int my_inum;
      int start;
      elk_uop_t u;
      base = 40'h60000;
      my_rob = new_rob();
      my_inum = inum[1];
      u = make_uop(1, OP_SCATTER, {28'd0, 2'd0, 2'd0, 32'd0}, 1, 80 % NUM_PREGS, my_rob);
      u.dec.cfg.vl = VL_W'(48);
      u.dec.cfg.ring.base = base;
      u.dec.cfg.ring.size = RING_SIZE_W'(1024);
      u.dec.cfg.ring.wptr = '0;
      issue_si(u);
      while (!(s_cpl_valid && s_cpl.rob == ROB_W'(my_rob))) @(posedge clk);
      @(negedge clk);
      flush_valid <= 1'b1;
      flush_ctx   <= CTX_W'(1);
      @(negedge clk);
      flush_valid <= 1'b0;
      do_store(0, base, 1024, 0, 16, 5, 1);
      start = cycle;
      @(negedge clk);
      quiesce <= 1'b1;
      while (!b_cycle.exists(base) && cycle - start < 60) @(posedge clk);
      @(negedge clk);
      quiesce <= 1'b0;
      if (!b_cycle.exists(base)) fail("quiescence did not write the open line");
      do_fence(fence_done, 1);
      expect_ring(base, 1024, 0, 5, 16);
      for (int b = 16; b < 48; b++) begin
        if (mem.exists(base + ADDR_W'(b))) begin
          fail("bytes of a squashed store reached memory");
          break;
        end
      end
      $display("flush and quiescence: line B at %0d, fence at %0d", b_cycle[base], fence_done);
    end

    // STORE-DATA CAP OF ONE CONTEXT
    // A store that is not committed keeps its data, so two full-register stores fill the cap
    // of eight entries. The third is offered at once and must be taken only after a commit.
    begin
      logic     [ADDR_W-1:0] base;
      elk_uop_t              u        [3];
      int                    my_rob   [3];
      int                    my_inum  [3];
      bit                    taken    [3];
      bit                    done     [3];
      int                    taken_at [3];
      int                    first_commit;
      base = 40'h70000;
      for (int k = 0; k < 3; k++) begin
        my_rob[k]  = new_rob();
        my_inum[k] = inum[0];
        u[k] = make_uop(0, OP_SCATTER, {28'd0, 2'd2, 2'd0, 32'd0}, 1, 24 + k, my_rob[k]);
        u[k].dec.cfg.vl = VL_W'(RB);
        u[k].dec.cfg.ring.base = base;
        u[k].dec.cfg.ring.size = RING_SIZE_W'(4 * RB);
        u[k].dec.cfg.ring.wptr = RING_SIZE_W'(k * RB);
        inum[0]++;
        taken[k] = 1'b0;
        done[k]  = 1'b0;
      end

      for (int k = 0; k < 3; k++) begin
        fork
          automatic int kk = k;
          begin
            issue_si(u[kk]);
            taken[kk]    = 1'b1;
            taken_at[kk] = cycle;
            while (!(s_cpl_valid && s_cpl.rob == ROB_W'(my_rob[kk]) && s_cpl.ctx == '0)) begin
              @(posedge clk);
            end
            done[kk] = 1'b1;
          end
        join_none
        for (int n = 0; n < 200 && !done[k]; n++) @(posedge clk);
      end

      if (!done[0]) fail("first store of the cap check never completed");
      if (!taken[1]) fail("second store refused while its context held four of eight entries");
      if (taken[2]) fail("third store taken while its context held its cap of eight entries");

      // Commits free the entries in order
      for (int k = 0; k < 3; k++) begin
        for (int n = 0; n < 400 && !done[k]; n++) @(posedge clk);
        if (!done[k]) begin
          fail($sformatf("store %0d of the cap check never completed after the commits", k));
          break;
        end
        if (k == 0) first_commit = cycle;
        commit(0, OP_SCATTER, my_rob[k], my_inum[k]);
      end

      do_fence(fence_done);
      for (int k = 0; k < 3; k++) expect_ring(base, 4 * RB, k * RB, 24 + k, RB);
      $display("store-data cap: second store taken at %0d, first commit at %0d, third taken at %0d",
               taken_at[1], first_commit, taken_at[2]);
    end

    // QUANTIZE-ON-WRITE
    // Edge values of both formats with a multiplier of 1.0, then random elements and
    // multipliers, a short vl that wraps the ring, and a QSCATTER followed at once by a SCATTER
    // of another context. Bytes and the saturation count come from ref_quant.
    begin
      logic [ADDR_W-1:0] base;
      logic [    15:0] edge_values [$];
      int              sat_want;
      int              sat_one;
      int              sat_start;
      int              fmt_int8;
      base = 40'h80000;
      edge_values = '{
          16'h4020, 16'h4030, 16'h42fd, 16'h42ff, 16'hc2ff, 16'h43e0, 16'h43e8, 16'h43ec,
          16'h3a80, 16'h3ac0, 16'hba00, 16'h8000, 16'h0000, 16'h7fc0, 16'hffc1, 16'h7f80,
          16'hff80, 16'h0001, 16'h8040, 16'h3f00, 16'h3fc0, 16'hc020, 16'h0080, 16'h3b00,
          16'hc300, 16'h42fe, 16'h4300, 16'hc2fd, 16'h43f0, 16'h3c00, 16'hbb40, 16'h4400
      };
      for (int g = 0; g < 4; g++) begin
        for (int e = 0; e < GB / 2; e++) begin
          int k;
          k = g * GB / 2 + e;
          qreg[90][g][16*e+:16] = (k < edge_values.size()) ? edge_values[k] :
                                  16'($urandom_range(0, 16'hffff));
          qreg[91][g][16*e+:16] = {1'($urandom_range(0, 1)), 8'($urandom_range(115, 140)),
                                   7'($urandom)};
        end
      end
      sat_start = qsat_total;
      sat_want  = 0;
      for (fmt_int8 = 0; fmt_int8 < 2; fmt_int8++) begin
        logic [15:0] qm;
        do_qstore(0, base, 4 * RB, fmt_int8 * RB, RB / 2, 90, fmt_int8[0], 16'h3f80, sat_one);
        sat_want += sat_one;
        qm = {1'b0, 8'($urandom_range(122, 134)), 7'($urandom)};
        do_qstore(1, base + 40'h1000, 4 * RB, fmt_int8 * RB, RB / 2, 91, fmt_int8[0], qm, sat_one);
        sat_want += sat_one;
      end
      do_qstore(2, base + 40'h2000, 192, 176, RB / 2 - 5, 91, 1'b1, 16'h4100, sat_one);
      sat_want += sat_one;
      do_fence(fence_done);
      expect_ref_ring(base, 4 * RB, 0, RB / 2, "QSCATTER to FP8, edge values");
      expect_ref_ring(base, 4 * RB, RB, RB / 2, "QSCATTER to INT8, edge values");
      expect_ref_ring(base + 40'h1000, 4 * RB, 0, RB / 2, "QSCATTER to FP8, random");
      expect_ref_ring(base + 40'h1000, 4 * RB, RB, RB / 2, "QSCATTER to INT8, random");
      expect_ref_ring(base + 40'h2000, 192, 176, RB / 2 - 5, "QSCATTER with a ring wrap");
      repeat (4) @(posedge clk);
      if (qsat_total - sat_start != sat_want) begin
        fail($sformatf("saturation count %0d, expected %0d", qsat_total - sat_start, sat_want));
      end
      $display("quantize-on-write: %0d saturated elements counted", qsat_total - sat_start);

      fork
        do_qstore(3, base + 40'h3000, 4 * RB, 0, RB / 2, 91, 1'b0, 16'h3f80, sat_one, 0);
        begin
          do_store(3, base + 40'h4000, 4 * RB, 0, RB, 92, 1);
          for (int b = 0; b < RB; b++) begin
            ref_mem[base+40'h4000+ADDR_W'(b)] = reg_group(92, b / GB) [8*(b%GB)+:8];
          end
        end
      join
      do_fence(fence_done, 0);
      do_fence(fence_done, 1);
      expect_ref_ring(base + 40'h3000, 4 * RB, 0, RB / 2, "QSCATTER beside a SCATTER");
      expect_ref_ring(base + 40'h4000, 4 * RB, 0, RB, "SCATTER beside a QSCATTER");
    end

    // FLUSH OF A HALF-PACKED QSCATTER
    // Context 0's QSCATTER is flushed a few cycles after its first source read, with groups in
    // the converter or a lower half in the packer. Context 1's QSCATTER, offered at once, takes
    // the freed record and entries and must be written whole, and context 0's ring stays empty.
    for (int delay = 0; delay < 10; delay++) begin
      logic [ADDR_W-1:0] base_a;
      logic [ADDR_W-1:0] base_b;
      int my_rob;
      int my_inum;
      int sat_one;
      int sat_start;
      elk_uop_t u;
      base_a = 40'h90000 + ADDR_W'(delay) * 40'h1000;
      base_b = 40'ha0000 + ADDR_W'(delay) * 40'h1000;
      my_rob = new_rob();
      my_inum = inum[0];
      u = make_uop(0, OP_QSCATTER, {28'd0, 2'd0, 2'd2, 16'd0, 16'h3f80}, 1, 90, my_rob);
      u.dec.cfg.vl = VL_W'(RB / 2);
      u.dec.cfg.ring.base = base_a;
      u.dec.cfg.ring.size = RING_SIZE_W'(4 * RB);
      u.dec.cfg.ring.wptr = '0;
      sat_start = qsat_total;
      issue_si(u);
      while (!(vrf_rd_valid && vrf_rd_addr.preg == PREG_W'(90))) @(posedge clk);
      repeat (delay) @(posedge clk);
      do_flush(0);
      inum[0] = my_inum;
      do_qstore(0, base_b, 4 * RB, 0, RB / 2, 91, 1'b0, 16'h3f80, sat_one, 1);
      do_fence(fence_done, 1);
      expect_ref_ring(base_b, 4 * RB, 0, RB / 2, "QSCATTER after a flushed one");
      for (int b = 0; b < 4 * RB; b++) begin
        if (mem.exists(base_a + ADDR_W'(b))) begin
          fail($sformatf("bytes of a flushed QSCATTER reached memory (delay %0d)", delay));
          break;
        end
      end
      repeat (4) @(posedge clk);
      if (qsat_total - sat_start != sat_one) begin
        fail($sformatf("flushed QSCATTER counted: %0d saturations, expected %0d",
                       qsat_total - sat_start, sat_one));
      end
    end
    qreg.delete();

    // FLUSH OF A STORE WAITING FOR ITS BANK
    // The register file refuses context 0's source read until context 0 is flushed, so the read
    // is withdrawn while refused. It must never be issued, and context 1's store that follows
    // must be written whole.
    begin
      logic [ADDR_W-1:0] base_a;
      logic [ADDR_W-1:0] base_b;
      int my_rob;
      int my_inum;
      int preg;
      int issued;
      elk_uop_t u;
      base_a = 40'hb0000;
      base_b = 40'hb1000;
      preg = 93 % NUM_PREGS;
      my_rob = new_rob();
      my_inum = inum[0];
      u = make_uop(0, OP_SCATTER, {28'd0, 2'd0, 2'd0, 32'd0}, 1, preg, my_rob);
      u.dec.cfg.vl = VL_W'(RB);
      u.dec.cfg.ring.base = base_a;
      u.dec.cfg.ring.size = RING_SIZE_W'(4 * RB);
      u.dec.cfg.ring.wptr = '0;
      issued = 0;
      fork
        begin : count_reads
          forever begin
            @(posedge clk);
            if (vrf_rd_valid && vrf_rd_ready && vrf_rd_addr.preg == PREG_W'(preg)) issued++;
          end
        end
      join_none
      @(negedge clk);
      vrf_rd_ready <= 1'b0;
      issue_si(u);
      while (!vrf_rd_valid) @(posedge clk);
      repeat (3) @(posedge clk);
      do_flush(0);
      inum[0] = my_inum;
      vrf_rd_ready <= 1'b1;
      do_store(0, base_b, 4 * RB, 0, RB, (preg + 1) % NUM_PREGS, 1);
      do_fence(fence_done, 1);
      disable count_reads;
      expect_ring(base_b, 4 * RB, 0, (preg + 1) % NUM_PREGS, RB);
      if (issued != 0) fail("a read withdrawn by its flush was issued later");
      for (int b = 0; b < 4 * RB; b++) begin
        if (mem.exists(base_a + ADDR_W'(b))) begin
          fail("bytes of a store flushed while waiting for its bank reached memory");
          break;
        end
      end
      $display("flush of a refused read: store behind it written, fence at %0d", fence_done);
    end

    // CLAIMS
    claim_cases();

    // RANDOM PHASE
    for (int p = 0; p < NUM_PREGS; p++) vrf_cnt[p] = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      fork
        automatic int cc = c;
        random_ctx(cc, 150);
      join_none
    end
    wait fork;
    wait (qc_done);
    $display("random phase done at cycle %0d, %0d instructions squashed", cycle, n_squashed);

    repeat (20) @(posedge clk);
    if (!g_idle || !s_idle) fail("units not idle at the end");
    if (errors == 0) $display("PASS tb_scatter");
    else $display("FAIL tb_scatter: %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG);
    $display("FAIL tb_scatter: watchdog at cycle %0d", cycle);
    $fatal(1, "watchdog");
  end

endmodule
