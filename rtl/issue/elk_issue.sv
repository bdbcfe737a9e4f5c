// Load, store and arithmetic issue queues, stream credits and class room.
module elk_issue
  import elk_pkg::*;
  import elk_issue_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 dsp_valid_i,
    input  elk_uop_t                                             dsp_i,
    output logic                                                 dsp_ready_o,
    output logic                                                 gi_valid_o,
    output elk_uop_t                                             gi_o,
    input  logic                                                 gi_ready_i,
    output logic                                                 si_valid_o,
    output elk_uop_t                                             si_o,
    input  logic                                                 si_ready_i,
    input  logic     [     NUM_CTX-1:0]                          fence_busy_i,
    output logic                                                 mi_valid_o,
    output elk_uop_t                                             mi_o,
    input  logic     [     NUM_CTX-1:0]                          mi_credit_i,
    output logic                                                 ai_valid_o,
    output elk_uop_t                                             ai_o,
    input  logic     [     NUM_CTX-1:0]                          ai_credit_i,
    input  logic                                                 flush_valid_i,
    input  logic     [       CTX_W-1:0]                          flush_ctx_i,
    input  logic     [     NUM_CTX-1:0][      INUM_W-1:0]        cmt_inum_i,
    input  logic     [     NUM_CTX-1:0][      INUM_W-1:0]        safe_inum_i,
    input  logic     [   NUM_PREGS-1:0]                          reg_written_i,
    output logic                                                 vrf_clr_valid_o,
    output logic     [MAX_GROUP_REGS-1:0]                        vrf_clr_mask_o,
    output logic     [MAX_GROUP_REGS-1:0][      PREG_W-1:0]      vrf_clr_preg_o,
    input  logic     [ NUM_CLASSES-1:0][CLASS_FREE_W-1:0]        class_free_i,
    input  logic                                                 gq_done_valid_i,
    input  logic     [     CLASS_W-1:0]                          gq_done_class_i,
    input  logic                                                 hold_i,
    input  logic     [     NUM_CTX-1:0][           7:0]          cap_iq_i,
    output logic     [     NUM_CTX-1:0]                          load_room_o,
    output logic     [     NUM_CTX-1:0]                          store_room_o,
    output logic     [     NUM_CTX-1:0]                          arith_room_o,
    output logic                                                 iq_empty_o
);

  `include "elk_assert.svh"

  localparam int unsigned WINDOW_W = IQ_WINDOW_W;
  localparam int unsigned ALU_PORT = 0;
  localparam int unsigned MAC_PORT = 1;
  localparam int unsigned SLOT_DEPTH_MAX = (MAC_SLOT_DEPTH > ALU_SLOT_DEPTH) ?
      MAC_SLOT_DEPTH : ALU_SLOT_DEPTH;
  localparam int unsigned CREDIT_W = $clog2(SLOT_DEPTH_MAX + 1);
  localparam int unsigned PAST_W = CLASS_FREE_W;  // gathers of a class past the room check
  localparam int unsigned ROOM_NEED_W = PAST_W + $clog2(MAX_GATHER_BURSTS) + 2;

  function automatic logic is_read(input elk_op_e op);
    return (op == OP_GATHER) || (op == OP_LOAD);
  endfunction

  // DISPATCH
  logic                                      dsp_drop;
  logic                                      dsp_go;
  logic                                      load_ready;
  logic                                      store_ready;
  logic                                      arith_ready;
  logic                                      load_ins;
  logic                                      store_ins;
  logic                                      arith_ins;
  logic     [         CTX_W-1:0]             dsp_ctx;
  logic     [MAX_GROUP_REGS-1:0]             dsp_dst_mask;

  // YOUNGEST STORE PER CONTEXT
  logic     [       NUM_CTX-1:0]             store_seen_q;
  logic     [       NUM_CTX-1:0][INUM_W-1:0] store_num_q;
  logic     [       NUM_CTX-1:0]             store_open;
  logic                                      dsp_wait;

  // COMMIT AND SAFE NUMBERS
  logic     [       NUM_CTX-1:0][INUM_W-1:0] cmt_inum_q;
  logic     [       NUM_CTX-1:0][INUM_W-1:0] safe_inum_q;

  // QUEUE PORTS
  logic                                      load_empty;
  logic                                      store_empty;
  logic                                      arith_empty;
  logic     [               1:0]             arith_valid;
  elk_uop_t [               1:0]             arith_out;
  logic     [               1:0]             arith_iss_valid;
  elk_uop_t [               1:0]             arith_iss;
  logic     [               1:0]             arith_kill;
  logic                                      load_iss_valid;
  elk_uop_t                                  load_iss;
  logic                                      load_kill;
  logic                                      store_iss_valid;
  elk_uop_t                                  store_iss;
  logic                                      store_kill;
  logic                                      unused_iss;

  // DISPATCH ROUTING
  // A uop of the context being flushed is taken and dropped in the flush cycle.
  assign dsp_ctx  = dsp_i.dec.ctx;
  assign dsp_drop = flush_valid_i && (dsp_ctx == flush_ctx_i);

  always_comb begin
    unique case (dsp_i.dec.queue)
      Q_LOAD:  dsp_ready_o = load_ready || dsp_drop;
      Q_STORE: dsp_ready_o = store_ready || dsp_drop;
      Q_ARITH: dsp_ready_o = arith_ready || dsp_drop;
      default: dsp_ready_o = 1'b1;
    endcase
  end

  assign dsp_go = dsp_valid_i && dsp_ready_o && !dsp_drop;
  assign load_ins = dsp_go && (dsp_i.dec.queue == Q_LOAD);
  assign store_ins = dsp_go && (dsp_i.dec.queue == Q_STORE);
  assign arith_ins = dsp_go && (dsp_i.dec.queue == Q_ARITH);

  always_comb begin
    for (int k = 0; k < MAX_GROUP_REGS; k++) begin
      dsp_dst_mask[k] = dsp_i.dec.dst.valid && (3'(k) < dsp_i.dec.dst.n);
    end
  end

  // YOUNGEST STORE PER CONTEXT
  // A fence or claim counts as a store here, so younger gathers wait until it has committed.
  // Every uncommitted store of a flushed context is squashed, so its record is cleared.
  logic store_counted;

  assign store_counted = store_ins &&
                         (dsp_i.dec.op inside {OP_SCATTER, OP_QSCATTER, OP_FENCE, OP_CLAIM});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_seen_q <= '0;
      store_num_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (flush_valid_i && (flush_ctx_i == CTX_W'(c))) begin
          store_seen_q[c] <= 1'b0;
        end else if (store_counted && (dsp_ctx == CTX_W'(c))) begin
          store_seen_q[c] <= 1'b1;
          store_num_q[c]  <= dsp_i.dec.inum;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      store_open[c] = store_seen_q[c] && ($signed(store_num_q[c] - cmt_inum_q[c]) >= 0);
    end
  end

  assign dsp_wait = store_open[dsp_ctx] && is_read(dsp_i.dec.op);

  // COMMIT AND SAFE NUMBERS
  // Both numbers are registered before the entry compares and lag the commit unit by a cycle.
  // Each only grows between flushes. A flushed context's first new uop is in a queue entry one
  // cycle after the flush at the earliest, when the registers already hold the flushed values.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmt_inum_q  <= '0;
      safe_inum_q <= '0;
    end else begin
      cmt_inum_q  <= cmt_inum_i;
      safe_inum_q <= safe_inum_i;
    end
  end

  // REGISTER CLEARS
  // The written bits of a new producer's registers are cleared in the register file two cycles
  // after dispatch. A consumer is dispatched a cycle later at the earliest and spends a cycle
  // in its queue and one in the port register before a stream slot sees it.
  logic                                      vrf_clr_valid_q;
  logic     [MAX_GROUP_REGS-1:0]             vrf_clr_mask_q;
  logic     [MAX_GROUP_REGS-1:0][PREG_W-1:0] vrf_clr_preg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vrf_clr_valid_q <= 1'b0;
      vrf_clr_mask_q  <= '0;
    end else begin
      vrf_clr_valid_q <= dsp_go && (dsp_dst_mask != '0);
      vrf_clr_mask_q  <= dsp_go ? dsp_dst_mask : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dsp_go) begin
      vrf_clr_preg_q <= dsp_i.pdst;
    end
  end

  assign vrf_clr_valid_o = vrf_clr_valid_q;
  assign vrf_clr_mask_o  = vrf_clr_mask_q;
  assign vrf_clr_preg_o  = vrf_clr_preg_q;

  // STREAM CREDITS
  // One credit is spent when an instruction moves into the MAC or ALU port register, and one
  // comes back for each slot entry the unit frees. A flush refills the context's credits. The
  // pick is registered before it is taken off the count, and the check subtracts it meanwhile.
  logic [1:0][NUM_CTX-1:0][CREDIT_W-1:0] credit_q;
  logic [1:0][NUM_CTX-1:0]               spend_q;
  logic [1:0][NUM_CTX-1:0]               credit_ret;
  logic [1:0][NUM_CTX-1:0]               credit_ok;
  logic [1:0][CREDIT_W-1:0]              credit_full;

  assign credit_full[ALU_PORT] = CREDIT_W'(ALU_SLOT_DEPTH);
  assign credit_full[MAC_PORT] = CREDIT_W'(MAC_SLOT_DEPTH);
  assign credit_ret[ALU_PORT]  = ai_credit_i;
  assign credit_ret[MAC_PORT]  = mi_credit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spend_q <= '0;
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          credit_q[p][c] <= credit_full[p];
        end
      end
    end else begin
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          spend_q[p][c] <= arith_iss_valid[p] && (arith_iss[p].dec.ctx == CTX_W'(c));
          if (flush_valid_i && (flush_ctx_i == CTX_W'(c))) begin
            credit_q[p][c] <= credit_full[p];
          end else begin
            credit_q[p][c] <= credit_q[p][c] + CREDIT_W'(credit_ret[p][c]) -
                              CREDIT_W'(spend_q[p][c]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        credit_ok[p][c] = (credit_q[p][c] > CREDIT_W'(spend_q[p][c]));
      end
    end
  end

  // CLASS ROOM
  // Every gather or load past the check counts as MAX_GATHER_BURSTS bursts of its class until
  // the gather unit reports it ended. The pick is registered before it enters the count, to
  // keep the pick out of the count's adder, and the check adds the registered pick itself.
  // One leaves the count early if a flush drops it from the port register.
  logic [NUM_CLASSES-1:0][PAST_W-1:0] past_q;
  logic [NUM_CLASSES-1:0]             class_ok;
  logic                               read_in;
  logic                               read_in_q;
  logic [CLASS_W-1:0]                 read_class_q;
  logic                               read_drop;

  assign read_in   = load_iss_valid && is_read(load_iss.dec.op);
  assign read_drop = load_kill && is_read(gi_o.dec.op);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q       <= '0;
      read_in_q    <= 1'b0;
      read_class_q <= '0;
    end else begin
      read_in_q    <= read_in;
      read_class_q <= load_iss.dec.cfg.qos_class;
      for (int k = 0; k < NUM_CLASSES; k++) begin
        past_q[k] <= past_q[k] +
                     PAST_W'(read_in_q && (read_class_q == CLASS_W'(k))) -
                     PAST_W'(read_drop && (gi_o.dec.cfg.qos_class == CLASS_W'(k))) -
                     PAST_W'(gq_done_valid_i && (gq_done_class_i == CLASS_W'(k)));
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_CLASSES; k++) begin
      class_ok[k] = ROOM_NEED_W'(class_free_i[k]) >=
                    ROOM_NEED_W'(MAX_GATHER_BURSTS) * (ROOM_NEED_W'(past_q[k]) +
                    ROOM_NEED_W'(read_in_q && (read_class_q == CLASS_W'(k))) + ROOM_NEED_W'(1));
    end
  end

  // LOAD QUEUE
  elk_issue_queue #(
      .KIND     (IQ_LOAD),
      .NUM_PORTS(1),
      .NUM_SRC  (0),
      .MEM_CHECK(1'b1),
      .WINDOW_W (WINDOW_W)
  ) u_load_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ins_valid_i  (load_ins),
      .ins_i        (dsp_i),
      .ins_wait_i   (dsp_wait),
      .ins_store_i  (store_num_q[dsp_ctx][WINDOW_W-1:0]),
      .ins_ready_o  (load_ready),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .cmt_inum_i   (cmt_inum_q),
      .safe_inum_i  (safe_inum_q),
      .class_room_i (class_ok),
      .reg_ready_i  (reg_written_i),
      .port_ok_i    ('1),
      .fence_busy_i ('0),
      .hold_i       (hold_i),
      .out_valid_o  (gi_valid_o),
      .out_o        (gi_o),
      .out_ready_i  (gi_ready_i),
      .iss_valid_o  (load_iss_valid),
      .iss_o        (load_iss),
      .slot_kill_o  (load_kill),
      .cap_i        (cap_iq_i),
      .room_o       (load_room_o),
      .empty_o      (load_empty)
  );

  // STORE QUEUE
  elk_issue_queue #(
      .KIND     (IQ_STORE),
      .NUM_PORTS(1),
      .NUM_SRC  (1),
      .ORDER_ALL(1'b1),
      .WINDOW_W (WINDOW_W)
  ) u_store_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ins_valid_i  (store_ins),
      .ins_i        (dsp_i),
      .ins_wait_i   (1'b0),
      .ins_store_i  ('0),
      .ins_ready_o  (store_ready),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .cmt_inum_i   (cmt_inum_q),
      .safe_inum_i  (safe_inum_q),
      .class_room_i (class_ok),
      .reg_ready_i  (reg_written_i),
      .port_ok_i    ('1),
      .fence_busy_i (fence_busy_i),
      .hold_i       (hold_i),
      .out_valid_o  (si_valid_o),
      .out_o        (si_o),
      .out_ready_i  (si_ready_i),
      .iss_valid_o  (store_iss_valid),
      .iss_o        (store_iss),
      .slot_kill_o  (store_kill),
      .cap_i        (cap_iq_i),
      .room_o       (store_room_o),
      .empty_o      (store_empty)
  );

  // ARITHMETIC QUEUE
  // Sources are not checked here: the MAC and ALU stream slots wait on the written bits. The
  // port registers have no ready, since a credit was spent when each one was loaded.
  elk_issue_queue #(
      .KIND      (IQ_ARITH),
      .NUM_PORTS (2),
      .NUM_SRC   (0),
      .ORDER_ALL (1'b1),
      .SAFE_CHECK(1'b1),
      .WINDOW_W  (WINDOW_W)
  ) u_arith_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ins_valid_i  (arith_ins),
      .ins_i        (dsp_i),
      .ins_wait_i   (1'b0),
      .ins_store_i  ('0),
      .ins_ready_o  (arith_ready),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .cmt_inum_i   (cmt_inum_q),
      .safe_inum_i  (safe_inum_q),
      .class_room_i (class_ok),
      .reg_ready_i  (reg_written_i),
      .port_ok_i    (credit_ok),
      .fence_busy_i ('0),
      .hold_i       (hold_i),
      .out_valid_o  (arith_valid),
      .out_o        (arith_out),
      .out_ready_i  ('1),
      .iss_valid_o  (arith_iss_valid),
      .iss_o        (arith_iss),
      .slot_kill_o  (arith_kill),
      .cap_i        (cap_iq_i),
      .room_o       (arith_room_o),
      .empty_o      (arith_empty)
  );

  assign ai_valid_o = arith_valid[ALU_PORT];
  assign ai_o       = arith_out[ALU_PORT];
  assign mi_valid_o = arith_valid[MAC_PORT];
  assign mi_o       = arith_out[MAC_PORT];

  assign iq_empty_o = load_empty && store_empty && arith_empty;
  assign unused_iss = ^{store_iss_valid, store_iss, store_kill, arith_kill, load_iss};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic     [      1:0][NUM_CTX-1:0]               arith_seen_q;
  logic     [      1:0][NUM_CTX-1:0][  INUM_W-1:0] arith_last_q;
  logic     [      1:0][     INUM_W-1:0]           arith_num;  // whole numbers on mi and ai
  elk_uop_t                                        dispatched_q [NUM_ROB];
  logic     [NUM_CTX-1:0]                          st_seen_q;
  logic     [NUM_CTX-1:0][ INUM_W-1:0]             st_last_q;
  logic     [      1:0]                            arith_take;
  logic                                            store_take;

  assign arith_take = arith_valid;
  assign store_take = si_valid_o && si_ready_i;

  // The order checks compare whole numbers from the dispatch copy. The ports carry only the low
  // eight bits, and the last MAC or ALU instruction of a context can be any distance back.
  assign arith_num[ALU_PORT] = dispatched_q[ai_o.rob].dec.inum;
  assign arith_num[MAC_PORT] = dispatched_q[mi_o.rob].dec.inum;

  // Program order per context and port, independent of the queue's own bookkeeping.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arith_seen_q <= '0;
      arith_last_q <= '0;
      st_seen_q    <= '0;
      st_last_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (flush_valid_i && (flush_ctx_i == CTX_W'(c))) begin
          for (int p = 0; p < 2; p++) arith_seen_q[p][c] <= 1'b0;
          st_seen_q[c] <= 1'b0;
        end else begin
          for (int p = 0; p < 2; p++) begin
            if (arith_take[p] && (arith_out[p].dec.ctx == CTX_W'(c))) begin
              arith_seen_q[p][c] <= 1'b1;
              arith_last_q[p][c] <= arith_num[p];
            end
          end
          if (store_take && (si_o.dec.ctx == CTX_W'(c))) begin
            st_seen_q[c] <= 1'b1;
            st_last_q[c] <= si_o.dec.inum;
          end
        end
      end
    end
  end

  // Whole uops by reorder-buffer entry, for the fields that the queue entries leave out.
  always_ff @(posedge clk_i) begin
    if (dsp_go) begin
      dispatched_q[dsp_i.rob] <= dsp_i;
    end
  end

  // A source register of an instruction on the MAC or ALU port still waiting for its clear.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic clear_pending(input elk_uop_t u, input logic clr_valid,
                                         input logic [MAX_GROUP_REGS-1:0] clr_mask,
                                         input logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] clr_preg);
    clear_pending = 1'b0;
    for (int k = 0; k < MAX_GROUP_REGS; k++) begin
      for (int j = 0; j < MAX_GROUP_REGS; j++) begin
        if (clr_valid && clr_mask[k]) begin
          if (u.dec.src_a.valid && (3'(j) < u.dec.src_a.n) && (u.psrc_a[j] == clr_preg[k])) begin
            clear_pending = 1'b1;
          end
          if (u.dec.src_b.valid && (3'(j) < u.dec.src_b.n) && (u.psrc_b[j] == clr_preg[k])) begin
            clear_pending = 1'b1;
          end
        end
      end
      if (clr_valid && clr_mask[k] && u.dec.src_c.valid && (u.psrc_c == clr_preg[k])) begin
        clear_pending = 1'b1;
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Commit withdraws a dispatch in the flush cycle of its context. A refused dispatch leaves
  // no state here.
  `ELK_ASSERT_HS_DROP(a_dsp_hold, dsp_valid_i, dsp_ready_o, dsp_i,
                      flush_valid_i && flush_ctx_i == $past(dsp_i.dec.ctx))
  `ELK_ASSERT(a_dsp_queue, dsp_valid_i |-> dsp_i.dec.queue != Q_NONE)
  `ELK_ASSERT(
      a_store_sources,
      dsp_valid_i && (dsp_i.dec.queue == Q_STORE) |-> !dsp_i.dec.src_b.valid && !dsp_i.dec.src_c.valid && (!dsp_i.dec.src_a.valid || (dsp_i.dec.src_a.n == 3'd1)))
  `ELK_ASSERT(
      a_load_sources,
      dsp_valid_i && (dsp_i.dec.queue == Q_LOAD) |-> !dsp_i.dec.src_a.valid && !dsp_i.dec.src_b.valid && !dsp_i.dec.src_c.valid)
  `ELK_ASSERT(a_mac_port, mi_valid_o |-> mi_o.dec.is_mac)
  `ELK_ASSERT(a_alu_port, ai_valid_o |-> !ai_o.dec.is_mac)
  `ELK_ASSERT(a_scatter_written, store_take && dispatched_q[si_o.rob].dec.src_a.valid |->
                                 reg_written_i[si_o.psrc_a[0]])
  `ELK_ASSERT(a_mac_clear_first, mi_valid_o |-> !clear_pending(
              dispatched_q[mi_o.rob], vrf_clr_valid_q, vrf_clr_mask_q, vrf_clr_preg_q))
  `ELK_ASSERT(a_alu_clear_first, ai_valid_o |-> !clear_pending(
              dispatched_q[ai_o.rob], vrf_clr_valid_q, vrf_clr_mask_q, vrf_clr_preg_q))
  `ELK_ASSERT(a_mac_order, arith_take[MAC_PORT] && arith_seen_q[MAC_PORT][mi_o.dec.ctx] |-> $signed
              (arith_num[MAC_PORT] - arith_last_q[MAC_PORT][mi_o.dec.ctx]) > 0)
  `ELK_ASSERT(a_alu_order, arith_take[ALU_PORT] && arith_seen_q[ALU_PORT][ai_o.dec.ctx] |-> $signed
              (arith_num[ALU_PORT] - arith_last_q[ALU_PORT][ai_o.dec.ctx]) > 0)
  `ELK_ASSERT(a_mac_fields, mi_valid_o |-> (mi_o.pdst == dispatched_q[mi_o.rob].pdst) &&
                            (mi_o.dec.inum == INUM_W'(arith_num[MAC_PORT][WINDOW_W-1:0])))
  `ELK_ASSERT(a_alu_fields, ai_valid_o |-> (ai_o.psrc_b == dispatched_q[ai_o.rob].psrc_b) &&
                            (ai_o.dec.inum == INUM_W'(arith_num[ALU_PORT][WINDOW_W-1:0])))
  `ELK_ASSERT(a_gather_fields, gi_valid_o |-> gi_o.dec.cfg.seq == dispatched_q[gi_o.rob].dec.cfg.seq)
  `ELK_ASSERT(a_scatter_fields, si_valid_o && (si_o.dec.op != OP_CLAIM) |->
                               si_o.dec.cfg.ring == dispatched_q[si_o.rob].dec.cfg.ring)
  `ELK_ASSERT(a_claim_fields, si_valid_o && (si_o.dec.op == OP_CLAIM) |->
              (si_o.dec.cfg.seq == dispatched_q[si_o.rob].dec.cfg.seq) &&
              (si_o.dec.cfg.geom.page_shift == dispatched_q[si_o.rob].dec.cfg.geom.page_shift) &&
              (si_o.dec.word[15:0] == dispatched_q[si_o.rob].dec.word[15:0]))
  `ELK_ASSERT(a_one_fence_held, store_take && (si_o.dec.op inside {OP_FENCE, OP_CLAIM}) |->
                                !fence_busy_i[si_o.dec.ctx])
  `ELK_ASSERT(a_store_order, store_take && st_seen_q[si_o.dec.ctx] |-> $signed
                             (si_o.dec.inum - st_last_q[si_o.dec.ctx]) > 0)
  `ELK_ASSERT(
      a_lane_safe,
      mi_valid_o && ((mi_o.dec.op == OP_QLOAD) || (mi_o.dec.op == OP_PV) || (mi_o.dec.op == OP_RESCALE) || (mi_o.dec.op == OP_ACCCLR)) |-> $signed
      (WINDOW_W'(safe_inum_i[mi_o.dec.ctx]) - WINDOW_W'(mi_o.dec.inum)) >= 0)
  `ELK_ASSERT(a_class_room, read_in |-> class_ok[load_iss.dec.cfg.qos_class])
  `ELK_ASSERT(
      a_read_after_store,
      load_iss_valid && store_seen_q[load_iss.dec.ctx] && is_read(load_iss.dec.op) && ($signed
      (WINDOW_W'(store_num_q[load_iss.dec.ctx]) - WINDOW_W'(load_iss.dec.inum)) < 0) |-> $signed
      (cmt_inum_i[load_iss.dec.ctx] - store_num_q[load_iss.dec.ctx]) > 0)
  `ELK_ASSERT(a_hold_quiet, hold_i |-> !gi_valid_o && !si_valid_o && !mi_valid_o && !ai_valid_o)
  `ELK_ASSERT(a_no_flushed_send,
              flush_valid_i |-> !(mi_valid_o && (mi_o.dec.ctx == flush_ctx_i)) &&
                                !(ai_valid_o && (ai_o.dec.ctx == flush_ctx_i)))

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_credit_check
    for (genvar p = 0; p < 2; p++) begin : g_port
      `ELK_ASSERT(a_credit_range, credit_q[p][c] <= credit_full[p])
      `ELK_ASSERT(a_credit_return,
                  credit_ret[p][c] |-> credit_q[p][c] - CREDIT_W'(spend_q[p][c]) < credit_full[p])
      `ELK_ASSERT(a_no_credit_in_flush,
                  flush_valid_i && (flush_ctx_i == CTX_W'(c)) |-> !credit_ret[p][c])
    end
  end

  for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_class_check
    `ELK_ASSERT(a_past_no_underflow,
                gq_done_valid_i && (gq_done_class_i == CLASS_W'(k)) |-> past_q[k] != '0)
  end

  `ELK_ASSERT_KNOWN(a_dsp_valid_known, dsp_valid_i)
  `ELK_ASSERT_KNOWN(a_vrf_clr_known, vrf_clr_valid_o)
  `ELK_ASSERT_KNOWN(a_credit_known, {mi_credit_i, ai_credit_i})
  `ELK_ASSERT_KNOWN(a_hold_known, hold_i)
  `ELK_ASSERT_KNOWN(a_gq_done_known, gq_done_valid_i)
  `ELK_ASSERT_KNOWN(a_fence_busy_known, fence_busy_i)

  `ELK_COVER(c_all_ports, gi_valid_o && si_valid_o && mi_valid_o && ai_valid_o)
  `ELK_COVER(c_read_waits, load_ins && dsp_wait)
  `ELK_COVER(c_two_reads_past, past_q[0] == PAST_W'(2))
  `ELK_COVER(c_mac_credits_out, credit_q[MAC_PORT][0] == '0)
`endif

endmodule
