module tb_commit;
  import elk_pkg::*;

  localparam int NUM_WORDS = 6000;
  localparam int WATCHDOG_CYCLES = 200_000;

  // Kinds of instruction words the front end sends
  localparam int K_CFG = 0;
  localparam int K_ILLEGAL = 1;
  localparam int K_RING = 2;
  localparam int K_GATHER = 3;
  localparam int K_STORE = 4;
  localparam int K_MAC = 5;
  localparam int K_ALU = 6;
  localparam int NUM_KINDS = 7;

  localparam int P_LOAD = 0;
  localparam int P_STORE = 1;
  localparam int P_MAC = 2;
  localparam int P_ALU = 3;

  // Steps of the full reorder-buffer case
  localparam int F_OFF = 0;
  localparam int F_FILL = 1;
  localparam int F_FULL = 2;
  localparam int F_OLDEST = 3;
  localparam int F_DONE = 4;
  localparam int FULL_HOLD = 16;  // cycles a word waits at a full buffer before the oldest completes

  typedef struct {
    elk_uop_t          uop;
    int                kind;
    int                alloc_cycle;
    int                rob;          // -1 until dispatched
    bit                complete;
    int                cpl_cycle;
    elk_trap_e         trap;
    logic [ADDR_W-1:0] info;
  } inst_t;

  typedef struct {
    int ctx;
    int inum;
    int rob;
    int due;
    elk_trap_e trap;
    logic [ADDR_W-1:0] info;
  } job_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic                                    ren_valid;
  elk_uop_t                                ren;
  logic                                    ren_ready;
  logic                                    dsp_valid;
  elk_uop_t                                dsp;
  logic                                    dsp_ready;
  elk_ren_t                                ren_port;
  elk_dsp_t                                dsp_port;
  logic          [        3:0]             cpl_valid;
  elk_cpl_t      [        3:0]             cpl;
  logic                                    rd_err_valid;
  logic          [  CTX_W-1:0]             rd_err_ctx;
  logic          [ ADDR_W-1:0]             rd_err_info;
  logic                                    wr_err_valid;
  logic          [  CTX_W-1:0]             wr_err_ctx;
  logic          [ ADDR_W-1:0]             wr_err_info;
  logic                                    cmt_valid;
  elk_cmt_t                                cmt;
  logic                                    flush_valid;
  logic          [  CTX_W-1:0]             flush_ctx;
  logic                                    trap_valid;
  logic          [  CTX_W-1:0]             trap_ctx;
  elk_trap_rec_t                           trap_rec;
  logic          [NUM_CTX-1:0]             resume;
  logic          [NUM_CTX-1:0][INUM_W-1:0] cmt_inum;
  logic          [NUM_CTX-1:0][INUM_W-1:0] safe_inum;
  logic          [NUM_CTX-1:0][       7:0] cap_rob;
  logic          [NUM_CTX-1:0]             rob_room;
  logic                                    rob_empty;
  logic          [NUM_CTX-1:0][EPOCH_W-1:0] epoch;
  logic          [        1:0]             slot_valid;
  logic          [        1:0][  ROB_W-1:0] slot_rob;
  logic                                    map_valid;
  elk_cmt_t                                map;
  logic          [        3:0]             read_done_valid;
  elk_srcs_t     [        3:0]             read_done;

  // The bench drives and checks whole uops, and the ports carry their renamed fields.
  assign ren_port = ren_pack(ren);
  assign dsp      = dsp_unpack(dsp_port);

  elk_commit dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ren_valid_i      (ren_valid),
      .ren_i            (ren_port),
      .ren_ready_o      (ren_ready),
      .dsp_valid_o      (dsp_valid),
      .dsp_o            (dsp_port),
      .dsp_ready_i      (dsp_ready),
      .cpl_load_valid_i (cpl_valid[P_LOAD]),
      .cpl_load_i       (cpl[P_LOAD]),
      .cpl_store_valid_i(cpl_valid[P_STORE]),
      .cpl_store_i      (cpl[P_STORE]),
      .cpl_mac_valid_i  (cpl_valid[P_MAC]),
      .cpl_mac_i        (cpl[P_MAC]),
      .cpl_alu_valid_i  (cpl_valid[P_ALU]),
      .cpl_alu_i        (cpl[P_ALU]),
      .slot_valid_i     (slot_valid),
      .slot_rob_i       (slot_rob),
      .rd_err_valid_i   (rd_err_valid),
      .rd_err_ctx_i     (rd_err_ctx),
      .rd_err_info_i    (rd_err_info),
      .wr_err_valid_i   (wr_err_valid),
      .wr_err_ctx_i     (wr_err_ctx),
      .wr_err_info_i    (wr_err_info),
      .cmt_valid_o      (cmt_valid),
      .cmt_o            (cmt),
      .map_valid_o      (map_valid),
      .map_o            (map),
      .read_done_valid_o(read_done_valid),
      .read_done_o      (read_done),
      .flush_valid_o    (flush_valid),
      .flush_ctx_o      (flush_ctx),
      .trap_valid_o     (trap_valid),
      .trap_ctx_o       (trap_ctx),
      .trap_rec_o       (trap_rec),
      .resume_i         (resume),
      .cmt_inum_o       (cmt_inum),
      .safe_inum_o      (safe_inum),
      .cap_rob_i        (cap_rob),
      .rob_room_o       (rob_room),
      .rob_empty_o      (rob_empty),
      .epoch_o          (epoch)
  );

  // MODEL STATE
  int map_next[NUM_CTX];  // next number whose mapping commits
  job_t slot_q[2][$];  // dispatched MAC and ALU instructions, to enter their slots
  bit exp_read_valid[4];
  elk_srcs_t exp_read[4];
  int n_map_ahead;
  inst_t ins[NUM_CTX][$];  // accepted and not yet committed, program order
  elk_uop_t fwd[NUM_CTX][$];  // accepted words still to be dispatched
  job_t jobs[4][$];  // dispatched and not yet completed, per completion port
  bit rob_used[NUM_ROB];
  int next_inum[NUM_CTX];
  int committed[NUM_CTX];
  bit fe_trapped[NUM_CTX];
  int resume_at[NUM_CTX];
  int last_cmt_cycle[NUM_CTX];
  bit err_seen[NUM_CTX];
  int err_cycle[NUM_CTX];
  logic [ADDR_W-1:0] err_info[NUM_CTX];
  int sent;
  int cycle;
  int errors;
  bit draining;

  // Statistics of the cases covered
  int n_commits;
  int n_precise;
  int n_imprecise;
  int n_err_ignored;
  int n_back_to_back_flush;
  int n_err_with_commit;
  int n_safe_ahead;
  int n_err_at_due;
  int n_err_after_due;
  int n_two_errors;
  int last_flush_cycle;
  bit reset_done;
  int exp_epoch[NUM_CTX];  // flushes seen, before this cycle
  int n_epoch_wraps;

  // Full reorder buffer
  int fill_state;
  int fill_sent;
  int fill_ctx;  // context of the oldest entry
  int fill_held[NUM_CTX];  // entries of each context when the buffer filled
  int full_start;
  int n_full_cycles;
  int oldest_cpl_cycle;
  int first_cmt_cycle;
  int resume_cycle;
  int oldest_commits;

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // STIMULUS HELPERS
  function automatic elk_uop_t make_word(input int ctx, input int kind);
    elk_uop_t u;
    u = '0;
    u.dec.ctx = CTX_W'(ctx);
    u.dec.inum = INUM_W'(next_inum[ctx]);
    u.dec.word = {$urandom(), $urandom()};
    u.dec.trap = TRAP_NONE;
    u.dec.queue = Q_ARITH;
    u.dec.dst.valid = ($urandom_range(0, 1) == 1);
    u.dec.dst.base = AREG_W'($urandom_range(0, 28));
    u.dec.dst.n = 3'($urandom_range(1, 4));
    for (int k = 0; k < MAX_GROUP_REGS; k++) begin
      u.pdst[k] = PREG_W'($urandom_range(0, NUM_PREGS - 1));
      u.pold[k] = PREG_W'($urandom_range(0, NUM_PREGS - 1));
    end
    case (kind)
      K_CFG: begin
        u.dec.op = OP_CFG_VL;
        u.dec.queue = Q_NONE;
        u.dec.dst.valid = 1'b0;
      end
      K_ILLEGAL: begin
        u.dec.op = OP_QK;
        u.dec.queue = Q_NONE;
        u.dec.trap = TRAP_ILLEGAL;
      end
      K_RING: begin
        u.dec.op = OP_SCATTER;
        u.dec.queue = Q_NONE;
        u.dec.trap = TRAP_RING;
        u.dec.dst.valid = 1'b0;
      end
      K_GATHER: begin
        u.dec.op = OP_GATHER;
        u.dec.queue = Q_LOAD;
        u.dec.dst.valid = 1'b1;
      end
      K_STORE: begin
        u.dec.op = OP_SCATTER;
        u.dec.queue = Q_STORE;
        u.dec.dst.valid = 1'b0;
      end
      K_MAC: begin
        u.dec.op = OP_PV;
        u.dec.is_mac = 1'b1;
      end
      default: begin
        u.dec.op = OP_VADD;
      end
    endcase
    return u;
  endfunction

  function automatic int pick_kind();
    int r;
    r = $urandom_range(0, 99);
    if (r < 8) return K_CFG;
    if (r < 10) return K_ILLEGAL;
    if (r < 11) return K_RING;
    if (r < 40) return K_GATHER;
    if (r < 52) return K_STORE;
    if (r < 75) return K_MAC;
    return K_ALU;
  endfunction

  function automatic int port_of(input elk_uop_t u);
    if (u.dec.queue == Q_LOAD) return P_LOAD;
    if (u.dec.queue == Q_STORE) return P_STORE;
    if (u.dec.is_mac) return P_MAC;
    return P_ALU;
  endfunction

  function automatic logic [ADDR_W-1:0] expected_decode_info(input elk_uop_t u);
    if (u.dec.trap == TRAP_RING) return ADDR_W'(u.dec.word[35:34]);
    return '0;
  endfunction

  function automatic int find_inst(input int ctx, input int inum);
    for (int i = 0; i < ins[ctx].size(); i++) begin
      if (ins[ctx][i].uop.dec.inum == INUM_W'(inum)) return i;
    end
    return -1;
  endfunction

  // Cycle in which the DUT sees the context's oldest instruction as complete and oldest.
  function automatic int due_cycle(input int ctx);
    int d;
    d = ins[ctx][0].alloc_cycle + 1;
    if (ins[ctx][0].cpl_cycle + 1 > d) d = ins[ctx][0].cpl_cycle + 1;
    if (last_cmt_cycle[ctx] > d) d = last_cmt_cycle[ctx];
    return d;
  endfunction

  // CHECKS OF ONE CYCLE
  // Outputs are sampled at the rising edge, so they belong to the cycle that ends there,
  // together with the inputs driven for it.
  task automatic check_cycle();
    // reads ended by last cycle's completions
    for (int p = 0; p < 4; p++) begin
      if (read_done_valid[p] != exp_read_valid[p])
        fail($sformatf("read_done_valid[%0d] %0d, expected %0d", p, read_done_valid[p],
                       exp_read_valid[p]));
      else if (read_done_valid[p] && (read_done[p] != exp_read[p]))
        fail($sformatf("read_done[%0d] names other sources", p));
      exp_read_valid[p] = 1'b0;
    end

    // map commits in program order, only past every trap point
    if (map_valid) begin
      int c;
      int i;
      c = int'(map.ctx);
      i = find_inst(c, int'(map.inum));
      if (int'(map.inum) != map_next[c]) begin
        fail($sformatf("map commit ctx %0d inum %0d, expected %0d", c, map.inum, map_next[c]));
      end else if (i < 0) begin
        fail($sformatf("map commit ctx %0d inum %0d unknown", c, map.inum));
      end else begin
        for (int k = 0; k <= i; k++) begin
          bit past;
          past = (ins[c][k].complete && (ins[c][k].trap == TRAP_NONE)) ||
                 ((ins[c][k].uop.dec.queue == Q_ARITH) && (ins[c][k].rob >= 0));
          if (!past) fail($sformatf("map commit ctx %0d inum %0d before inum %0d is past its trap",
                                    c, map.inum, ins[c][k].uop.dec.inum));
        end
        if ((map.pdst != ins[c][i].uop.pdst) || (map.pold != ins[c][i].uop.pold) ||
            (map.dst != ins[c][i].uop.dec.dst))
          fail($sformatf("map commit ctx %0d inum %0d fields differ", c, map.inum));
        if (!ins[c][i].complete) n_map_ahead++;
        map_next[c]++;
      end
    end
    if (cmt_valid && (int'(cmt.inum) >= map_next[int'(cmt.ctx)]))
      fail($sformatf("commit ctx %0d inum %0d before its map commit", cmt.ctx, cmt.inum));

    // allocation (a word of a context trapped in the DUT is dropped, and the flush clears it)
    if (ren_valid && ren_ready) begin
      inst_t r;
      int c;
      c = int'(ren.dec.ctx);
      r.uop = ren;
      r.kind = 0;
      r.alloc_cycle = cycle;
      r.rob = -1;
      r.complete = (ren.dec.queue == Q_NONE);
      r.cpl_cycle = cycle;
      r.trap = ren.dec.trap;
      r.info = expected_decode_info(ren);
      ins[c].push_back(r);
      if (ren.dec.queue != Q_NONE) fwd[c].push_back(ren);
    end

    // dispatch
    if (dsp_valid && dsp_ready) begin
      int c;
      int i;
      elk_uop_t expect_uop;
      c = int'(dsp.dec.ctx);
      if (fwd[c].size() == 0) begin
        fail($sformatf("dispatch of ctx %0d inum %0d not expected", c, dsp.dec.inum));
      end else begin
        expect_uop = fwd[c].pop_front();
        if (dsp_port != dsp_pack(ren_pack(expect_uop), dsp.rob))
          fail($sformatf("dispatch ctx %0d inum %0d differs", c, dsp.dec.inum));
        if (rob_used[dsp.rob]) fail($sformatf("entry %0d given twice", dsp.rob));
        rob_used[dsp.rob] = 1'b1;
        i = find_inst(c, int'(dsp.dec.inum));
        if (i < 0) begin
          fail("dispatched instruction unknown");
        end else begin
          job_t j;
          ins[c][i].rob = int'(dsp.rob);
          j.ctx = c;
          j.inum = int'(dsp.dec.inum);
          j.rob = int'(dsp.rob);
          j.due = cycle + $urandom_range(1, 24);
          j.trap = TRAP_NONE;
          j.info = '0;
          if ((dsp.dec.queue == Q_LOAD) && ($urandom_range(0, 99) < 6)) begin
            j.trap = ($urandom_range(0, 1) == 1) ? TRAP_BT_FAULT : TRAP_BOUNDS;
            j.info = ADDR_W'($urandom_range(0, 65535));
          end
          jobs[port_of(dsp)].push_back(j);
          if (dsp.dec.queue == Q_ARITH) slot_q[dsp.dec.is_mac ? 0 : 1].push_back(j);
        end
      end
    end

    // completion
    for (int p = 0; p < 4; p++) begin
      if (cpl_valid[p]) begin
        int c;
        int i;
        c = int'(cpl[p].ctx);
        for (i = 0; i < ins[c].size(); i++) begin
          if (ins[c][i].rob == int'(cpl[p].rob)) break;
        end
        if (!(flush_valid && (flush_ctx == cpl[p].ctx))) begin
          exp_read_valid[p] = 1'b1;
          exp_read[p] = (i < ins[c].size()) ? ren_srcs(ren_pack(ins[c][i].uop)) : '0;
        end
        if (i < ins[c].size()) begin
          ins[c][i].complete = 1'b1;
          ins[c][i].cpl_cycle = cycle;
          ins[c][i].trap = cpl[p].trap;
          ins[c][i].info = cpl[p].info;
        end
      end
    end

    // bus errors
    if (rd_err_valid && wr_err_valid && (rd_err_ctx != wr_err_ctx)) n_two_errors++;
    if (rd_err_valid || wr_err_valid) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        bit rd;
        bit wr;
        rd = rd_err_valid && (int'(rd_err_ctx) == c);
        wr = wr_err_valid && (int'(wr_err_ctx) == c);
        if ((rd || wr) && !err_seen[c]) begin
          err_seen[c]  = 1'b1;
          err_cycle[c] = cycle;
          err_info[c]  = rd ? rd_err_info : wr_err_info;
        end else if (rd || wr) begin
          n_err_ignored++;
        end
      end
    end

    // commit
    if (cmt_valid) begin
      int c;
      c = int'(cmt.ctx);
      n_commits++;
      if (ins[c].size() == 0) begin
        fail($sformatf("commit of ctx %0d with nothing outstanding", c));
      end else begin
        inst_t h;
        h = ins[c][0];
        if (cmt.inum != h.uop.dec.inum || cmt.inum != INUM_W'(committed[c]))
          fail($sformatf("commit ctx %0d inum %0d, expected %0d", c, cmt.inum, committed[c]));
        if (!h.complete || (h.cpl_cycle + 2 > cycle))
          fail($sformatf("commit ctx %0d inum %0d before completion", c, cmt.inum));
        if (h.trap != TRAP_NONE) fail($sformatf("commit of trapping inum %0d", cmt.inum));
        if ((cmt.op != h.uop.dec.op) || (cmt.dst != h.uop.dec.dst) || (cmt.pdst != h.uop.pdst) ||
            (cmt.pold != h.uop.pold))
          fail($sformatf("commit ctx %0d inum %0d fields differ", c, cmt.inum));
        if ((h.rob >= 0) && (int'(cmt.rob) != h.rob))
          fail($sformatf(
               "commit ctx %0d inum %0d entry %0d, expected %0d", c, cmt.inum, cmt.rob, h.rob));
        if (err_seen[c] && (cycle > err_cycle[c] + 1))
          fail($sformatf("ctx %0d committed %0d cycles after a bus error", c, cycle - err_cycle[c]
               ));
        if (err_seen[c] && (cycle == err_cycle[c] + 1)) n_err_with_commit++;
        if (h.rob >= 0) rob_used[h.rob] = 1'b0;
        void'(ins[c].pop_front());
        committed[c]++;
        last_cmt_cycle[c] = cycle;
      end
    end

    // flush epochs count the flushes of each context before this cycle
    for (int c = 0; c < NUM_CTX; c++) begin
      if (epoch[c] != EPOCH_W'(exp_epoch[c]))
        fail($sformatf("ctx %0d epoch %0d, expected %0d", c, epoch[c], exp_epoch[c] % (1 << EPOCH_W)));
    end
    if (flush_valid) begin
      exp_epoch[int'(flush_ctx)]++;
      if (exp_epoch[int'(flush_ctx)] % (1 << EPOCH_W) == 0) n_epoch_wraps++;
    end

    // trap and flush
    if (trap_valid != flush_valid || (flush_valid && (trap_ctx != flush_ctx)))
      fail("trap and flush outputs disagree");
    if (flush_valid) begin
      int c;
      c = int'(flush_ctx);
      if (cmt_valid && (cmt.ctx == flush_ctx)) fail("commit and flush of one context together");
      if (trap_rec.inum != INUM_W'(committed[c]))
        fail($sformatf(
             "ctx %0d record inum %0d, oldest uncommitted %0d", c, trap_rec.inum, committed[c]));
      if (trap_rec.imprecise) begin
        n_imprecise++;
        if (!err_seen[c]) fail($sformatf("ctx %0d imprecise record with no error", c));
        if ((trap_rec.cause != TRAP_BUS) || (trap_rec.info != err_info[c]))
          fail($sformatf("ctx %0d bus error record differs", c));
        if ((ins[c].size() > 0) && ins[c][0].complete && (ins[c][0].trap != TRAP_NONE) &&
            (due_cycle(
                c
            ) < err_cycle[c]))
          fail($sformatf("ctx %0d precise trap overtaken by a later bus error", c));
        if (cycle > err_cycle[c] + NUM_CTX + 1) fail($sformatf("ctx %0d flush late", c));
      end else begin
        n_precise++;
        if (ins[c].size() == 0) begin
          fail($sformatf("ctx %0d precise record with nothing outstanding", c));
        end else begin
          inst_t h;
          h = ins[c][0];
          if (!h.complete || (h.trap == TRAP_NONE))
            fail($sformatf("ctx %0d precise record but oldest does not trap", c));
          if ((trap_rec.cause != h.trap) || (trap_rec.info != h.info))
            fail($sformatf(
                 "ctx %0d record cause %0d info %0h, expected %0d %0h",
                 c,
                 trap_rec.cause,
                 trap_rec.info,
                 h.trap,
                 h.info
                 ));
          if (err_seen[c] && (err_cycle[c] <= due_cycle(c)))
            fail($sformatf("ctx %0d bus error lost to a later precise trap", c));
          if ((cycle <= due_cycle(c)) || (cycle > due_cycle(c) + NUM_CTX))
            fail($sformatf("ctx %0d flush at %0d, trap due at %0d", c, cycle, due_cycle(c)));
        end
      end
      if (last_flush_cycle == cycle - 1) n_back_to_back_flush++;
      last_flush_cycle = cycle;

      // squash the context everywhere
      for (int i = 0; i < ins[c].size(); i++) begin
        if (ins[c][i].rob >= 0) rob_used[ins[c][i].rob] = 1'b0;
      end
      ins[c].delete();
      fwd[c].delete();
      map_next[c] = int'(trap_rec.inum);
      for (int s = 0; s < 2; s++) begin
        for (int k = slot_q[s].size() - 1; k >= 0; k--) begin
          if (slot_q[s][k].ctx == c) slot_q[s].delete(k);
        end
      end
      for (int p = 0; p < 4; p++) begin
        for (int k = jobs[p].size() - 1; k >= 0; k--) begin
          if (jobs[p][k].ctx == c) jobs[p].delete(k);
        end
      end
      fe_trapped[c] = 1'b1;
      next_inum[c]  = int'(trap_rec.inum);
      resume_at[c]  = cycle + $urandom_range(2, 40);
    end

    // a trap that is due must be flushed within the bound
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!fe_trapped[c] && err_seen[c] && (cycle > err_cycle[c] + NUM_CTX + 1))
        fail($sformatf("ctx %0d bus error never flushed", c));
      if (!fe_trapped[c] && !err_seen[c] && (ins[c].size() > 0) && ins[c][0].complete &&
          (ins[c][0].trap != TRAP_NONE) && (cycle > due_cycle(
              c
          ) + NUM_CTX))
        fail($sformatf("ctx %0d precise trap never flushed", c));
    end

    // commit numbers
    for (int c = 0; c < NUM_CTX; c++) begin
      if (cmt_inum[c] != INUM_W'(committed[c]))
        fail($sformatf("ctx %0d cmt_inum %0d, expected %0d", c, cmt_inum[c], committed[c]));
    end

    // safe numbers: everything below may no longer trap
    for (int c = 0; c < NUM_CTX; c++) begin
      // The safe number can trail the commit number by one while no hazard is held.
      if ($signed(safe_inum[c] - cmt_inum[c]) < -1)
        fail($sformatf("ctx %0d safe_inum behind cmt_inum", c));
      if (safe_inum[c] != cmt_inum[c]) n_safe_ahead++;
      for (int i = 0; i < ins[c].size(); i++) begin
        if ($signed(ins[c][i].uop.dec.inum - safe_inum[c]) < 0) begin
          bit may_trap;
          may_trap = (ins[c][i].uop.dec.trap != TRAP_NONE) ||
                     ((ins[c][i].uop.dec.queue == Q_LOAD) &&
                      (!ins[c][i].complete || (ins[c][i].trap != TRAP_NONE) ||
                       (ins[c][i].cpl_cycle + 2 > cycle)));
          if (may_trap)
            fail($sformatf(
                 "ctx %0d inum %0d below safe_inum %0d may still trap",
                 c,
                 ins[c][i].uop.dec.inum,
                 safe_inum[c]
                 ));
        end
      end
    end

    if (fill_state != F_OFF) check_full();
  endtask

  function automatic int entries_held();
    int n;
    n = 0;
    for (int c = 0; c < NUM_CTX; c++) n += ins[c].size();
    return n;
  endfunction

  // A full buffer takes no word and commits nothing until the oldest instruction completes.
  // That commit frees the entry the waiting word takes, in the cycle the commit is shown.
  task automatic check_full();
    case (fill_state)
      F_FULL: begin
        n_full_cycles++;
        if (ren_valid && ren_ready) fail("word taken while the reorder buffer is full");
        if (cmt_valid) fail("commit while the reorder buffer is full and no head is complete");
        if ((cycle > full_start + 1) && (rob_room != '0))
          fail($sformatf("rob_room %b while the reorder buffer is full", rob_room));
        if (rob_empty) fail("rob_empty while the reorder buffer is full");
      end
      F_OLDEST: begin
        if (cmt_valid) begin
          if (int'(cmt.ctx) != fill_ctx)
            fail($sformatf("ctx %0d committed before the oldest context %0d", cmt.ctx, fill_ctx));
          else oldest_commits++;
          if (first_cmt_cycle < 0) begin
            first_cmt_cycle = cycle;
            if (cycle > oldest_cpl_cycle + 2)
              fail($sformatf("oldest committed at %0d, completed at %0d", cycle, oldest_cpl_cycle));
          end
        end
        if (ren_valid && ren_ready) begin
          resume_cycle = cycle;
          if (first_cmt_cycle < 0) fail("word taken before any entry was freed");
          else if (cycle != first_cmt_cycle)
            fail($sformatf("word taken at %0d, first commit shown at %0d", cycle, first_cmt_cycle));
        end
        if ((first_cmt_cycle >= 0) && (resume_cycle < 0) && (cycle > first_cmt_cycle))
          fail("allocation did not resume after the oldest committed");
        if (cycle > oldest_cpl_cycle + fill_held[fill_ctx] + 8) begin
          fail($sformatf("ctx %0d committed %0d of %0d completed entries", fill_ctx,
                         oldest_commits, fill_held[fill_ctx]));
          fill_state = F_DONE;
        end
        if ((oldest_commits == fill_held[fill_ctx]) && (resume_cycle >= 0)) fill_state = F_DONE;
      end
      default: ;
    endcase
  endtask

  // NEXT INPUTS
  task automatic drive_next();
    bit resuming [NUM_CTX];
    bit take_new;

    // resume
    for (int c = 0; c < NUM_CTX; c++) begin
      resume[c] <= 1'b0;
      resuming[c] = 1'b0;
      if (fe_trapped[c] && (cycle >= resume_at[c])) begin
        resume[c] <= 1'b1;
        resuming[c] = 1'b1;
        fe_trapped[c] = 1'b0;
        err_seen[c] = 1'b0;
        last_cmt_cycle[c] = 0;
      end
    end

    if ((fill_state != F_OFF) && (fill_state != F_DONE)) begin
      drive_full();
      return;
    end

    // the rename stage drops a word of a flushed context, else holds it until taken
    take_new = !ren_valid || ren_ready || (flush_valid && (ren.dec.ctx == flush_ctx));
    if (take_new) begin
      int c;
      ren_valid <= 1'b0;
      c = $urandom_range(0, NUM_CTX - 1);
      if (!draining && ($urandom_range(
              0, 3
          ) != 0) && !fe_trapped[c] && !resuming[c] && rob_room[c] && (sent < NUM_WORDS)) begin
        ren_valid <= 1'b1;
        ren <= make_word(c, pick_kind());
        next_inum[c]++;
        sent++;
      end
    end

    dsp_ready <= ($urandom_range(0, 4) != 0);

    // MAC and ALU instructions enter their stream slots a little after dispatch
    for (int s = 0; s < 2; s++) begin
      slot_valid[s] <= 1'b0;
      if ((slot_q[s].size() > 0) && ($urandom_range(0, 1) == 0)) begin
        job_t j;
        int i;
        j = slot_q[s].pop_front();
        i = find_inst(j.ctx, j.inum);
        if ((i >= 0) && !ins[j.ctx][i].complete && (ins[j.ctx][i].rob == j.rob)) begin
          slot_valid[s] <= 1'b1;
          slot_rob[s]   <= ROB_W'(j.rob);
        end
      end
    end

    // execution units complete in any order once due
    for (int p = 0; p < 4; p++) begin
      cpl_valid[p] <= 1'b0;
      if (jobs[p].size() > 0) begin
        int k;
        k = $urandom_range(0, jobs[p].size() - 1);
        if (jobs[p][k].due <= cycle) begin
          cpl_valid[p] <= 1'b1;
          cpl[p].ctx   <= CTX_W'(jobs[p][k].ctx);
          cpl[p].rob   <= ROB_W'(jobs[p][k].rob);
          cpl[p].trap  <= jobs[p][k].trap;
          cpl[p].info  <= jobs[p][k].info;
          jobs[p].delete(k);
        end
      end
    end

    // bus errors, now and then on any context, sometimes two at once
    rd_err_valid <= !draining && ($urandom_range(0, 299) == 0);
    rd_err_ctx   <= CTX_W'($urandom_range(0, NUM_CTX - 1));
    rd_err_info  <= ADDR_W'({$urandom(), $urandom()});
    wr_err_valid <= !draining && ($urandom_range(0, 299) == 0);
    wr_err_ctx   <= CTX_W'($urandom_range(0, NUM_CTX - 1));
    wr_err_info  <= ADDR_W'({$urandom(), $urandom()});
    if (!draining && ($urandom_range(0, 199) == 0)) begin
      int a;
      a = $urandom_range(0, NUM_CTX - 1);
      rd_err_valid <= 1'b1;
      rd_err_ctx   <= CTX_W'(a);
      wr_err_valid <= 1'b1;
      wr_err_ctx   <= CTX_W'((a + 1) % NUM_CTX);
    end

    // and aimed at the cycle a precise trap becomes due, or the one after
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!draining && !fe_trapped[c] && !err_seen[c] && (ins[c].size() > 0) &&
          ins[c][0].complete && (ins[c][0].trap != TRAP_NONE) &&
          ((due_cycle(
              c
          ) == cycle + 1) || (due_cycle(
              c
          ) == cycle)) && ($urandom_range(
              0, 2
          ) == 0)) begin
        rd_err_valid <= 1'b1;
        rd_err_ctx   <= CTX_W'(c);
        if (due_cycle(c) == cycle + 1) n_err_at_due++;
        else n_err_after_due++;
      end
    end
  endtask

  // FULL REORDER BUFFER
  function automatic bit is_head(input job_t j);
    return (ins[j.ctx].size() > 0) && (int'(ins[j.ctx][0].uop.dec.inum) == j.inum);
  endfunction

  task automatic offer_word(input int ctx, input int kind);
    ren_valid <= 1'b1;
    ren <= make_word(ctx, kind);
    next_inum[ctx]++;
    sent++;
  endtask

  // Words of every context without traps, then completions of everything but the heads.
  // The word offered after the 64th waits at ren until the oldest commits.
  task automatic drive_full();
    int waiting;

    dsp_ready <= 1'b1;
    rd_err_valid <= 1'b0;
    wr_err_valid <= 1'b0;
    cpl_valid <= '0;

    if ((fill_state == F_FILL) && (entries_held() == NUM_ROB)) begin
      fill_state = F_FULL;
      full_start = cycle + 1;
      for (int c = 0; c < NUM_CTX; c++) fill_held[c] = ins[c].size();
    end

    // words
    if (!ren_valid || ren_ready) begin
      ren_valid <= 1'b0;
      if (fill_state == F_FILL) begin
        offer_word(fill_sent % NUM_CTX, (fill_sent % 2 == 0) ? K_ALU : K_MAC);
        fill_sent++;
      end else if ((fill_state == F_FULL) && !ren_valid) begin
        offer_word((fill_ctx + 1) % NUM_CTX, K_ALU);
      end
    end

    // completions
    waiting = 0;
    for (int c = 0; c < NUM_CTX; c++) waiting += fwd[c].size();
    if (fill_state == F_FULL) begin
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < jobs[p].size(); k++) begin
          if (!is_head(jobs[p][k])) begin
            cpl_valid[p] <= 1'b1;
            cpl[p].ctx   <= CTX_W'(jobs[p][k].ctx);
            cpl[p].rob   <= ROB_W'(jobs[p][k].rob);
            cpl[p].trap  <= TRAP_NONE;
            cpl[p].info  <= '0;
            jobs[p].delete(k);
            waiting++;
            break;
          end
        end
      end
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < jobs[p].size(); k++) if (!is_head(jobs[p][k])) waiting++;
      end
      if ((waiting == 0) && (cycle + 1 >= full_start + FULL_HOLD)) begin
        for (int p = 0; p < 4; p++) begin
          for (int k = 0; k < jobs[p].size(); k++) begin
            if (jobs[p][k].ctx == fill_ctx) begin
              cpl_valid[p] <= 1'b1;
              cpl[p].ctx   <= CTX_W'(fill_ctx);
              cpl[p].rob   <= ROB_W'(jobs[p][k].rob);
              cpl[p].trap  <= TRAP_NONE;
              cpl[p].info  <= '0;
              jobs[p].delete(k);
              break;
            end
          end
        end
        fill_state = F_OLDEST;
        oldest_cpl_cycle = cycle + 1;
      end
    end
  endtask

  // MAIN
  always @(posedge clk) begin
    if (rst_n) begin
      check_cycle();
      drive_next();
      cycle++;
    end
  end

  // Reset in the middle of traffic, with a word offered in the first cycle after it.
  task automatic reset_in_traffic();
    rst_n <= 1'b0;
    @(posedge clk);
    for (int c = 0; c < NUM_CTX; c++) begin
      ins[c].delete();
      fwd[c].delete();
      next_inum[c] = 0;
      committed[c] = 0;
      fe_trapped[c] = 1'b0;
      err_seen[c] = 1'b0;
      last_cmt_cycle[c] = 0;
      exp_epoch[c] = 0;
      map_next[c] = 0;
    end
    for (int p = 0; p < 4; p++) begin
      exp_read_valid[p] = 1'b0;
      slot_q[p%2].delete();
    end
    slot_valid <= '0;
    for (int p = 0; p < 4; p++) jobs[p].delete();
    foreach (rob_used[e]) rob_used[e] = 1'b0;
    ren_valid <= 1'b0;
    dsp_ready <= 1'b0;
    cpl_valid <= '0;
    rd_err_valid <= 1'b0;
    wr_err_valid <= 1'b0;
    resume <= '0;
    @(posedge clk);
    if (!rob_empty || dsp_valid || cmt_valid || flush_valid) fail("outputs active in reset");
    rst_n <= 1'b1;
    ren_valid <= 1'b1;
    ren <= make_word(0, K_ALU);
    next_inum[0]++;
    sent++;
    dsp_ready <= 1'b1;
  endtask

  initial begin
    bit done;
    errors = 0;
    cycle = 0;
    sent = 0;
    draining = 1'b0;
    reset_done = 1'b0;
    fill_state = F_OFF;
    last_flush_cycle = -10;
    for (int c = 0; c < NUM_CTX; c++) begin
      next_inum[c] = 0;
      committed[c] = 0;
      fe_trapped[c] = 1'b0;
      err_seen[c] = 1'b0;
      last_cmt_cycle[c] = 0;
      cap_rob[c] = 8'd48;
      map_next[c] = 0;
    end
    for (int p = 0; p < 4; p++) exp_read_valid[p] = 1'b0;
    n_map_ahead = 0;
    slot_valid = '0;
    slot_rob = '0;
    foreach (rob_used[e]) rob_used[e] = 1'b0;
    ren_valid = 1'b0;
    ren = '0;
    dsp_ready = 1'b0;
    cpl_valid = '0;
    cpl = '0;
    rd_err_valid = 1'b0;
    rd_err_ctx = '0;
    rd_err_info = '0;
    wr_err_valid = 1'b0;
    wr_err_ctx = '0;
    wr_err_info = '0;
    resume = '0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // run, then drain and let every trapped context resume
    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog after %0d cycles", cycle);
      if (!reset_done && (sent >= NUM_WORDS / 2)) begin
        reset_in_traffic();
        reset_done = 1'b1;
      end
      if (sent >= NUM_WORDS) draining = 1'b1;
      if (draining && !ren_valid && rob_empty && (resume == '0)) begin
        done = 1'b1;
        for (int c = 0; c < NUM_CTX; c++) begin
          if (fe_trapped[c] || ins[c].size() != 0) done = 1'b0;
        end
        for (int p = 0; p < 4; p++) begin
          if (jobs[p].size() != 0) done = 1'b0;
        end
      end
    end

    // fill every entry from an empty buffer, with the caps out of the way
    for (int c = 0; c < NUM_CTX; c++) cap_rob[c] = 8'(NUM_ROB);
    fill_ctx = 0;
    fill_sent = 0;
    first_cmt_cycle = -1;
    resume_cycle = -1;
    oldest_commits = 0;
    n_full_cycles = 0;
    fill_state = F_FILL;
    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog after %0d cycles", cycle);
      done = (fill_state == F_DONE) && !ren_valid && rob_empty;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ins[c].size() != 0) done = 1'b0;
      end
      for (int p = 0; p < 4; p++) begin
        if (jobs[p].size() != 0) done = 1'b0;
      end
    end
    repeat (4) @(posedge clk);

    if (!rob_empty) fail("reorder buffer not empty at the end");
    if (n_precise == 0 || n_imprecise == 0) fail("no trap of some kind was taken");
    $display(
        "commits %0d, precise %0d, imprecise %0d, errors ignored %0d, back-to-back flushes %0d",
        n_commits, n_precise, n_imprecise, n_err_ignored, n_back_to_back_flush);
    $display("commits in the cycle after an error %0d, cycles with safe_inum ahead %0d",
             n_err_with_commit, n_safe_ahead);
    $display("errors aimed at a trap: same cycle %0d, cycle after %0d; two errors at once %0d",
             n_err_at_due, n_err_after_due, n_two_errors);
    $display("epoch wraps %0d", n_epoch_wraps);
    $display("mappings committed ahead of completion %0d", n_map_ahead);
    if (n_map_ahead == 0) fail("no mapping committed ahead of its completion");
    $display("full reorder buffer: %0d cycles, ctx %0d committed %0d entries, word taken at %0d",
             n_full_cycles, fill_ctx, oldest_commits, resume_cycle);
    if (n_full_cycles < FULL_HOLD) fail("the reorder buffer was not held full");
    if (resume_cycle < 0) fail("allocation never resumed after the buffer was full");
    if (errors == 0) $display("PASS tb_commit");
    else $display("FAIL tb_commit: %0d errors, first ones above", errors);
    $finish;
  end

endmodule
