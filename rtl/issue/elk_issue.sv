// Load, store and arithmetic issue queues with the register scoreboard.
module elk_issue
  import elk_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      dsp_valid_i,
    input  elk_uop_t                                  dsp_i,
    output logic                                      dsp_ready_o,
    output logic                                      gi_valid_o,
    output elk_uop_t                                  gi_o,
    input  logic                                      gi_ready_i,
    output logic                                      si_valid_o,
    output elk_uop_t                                  si_o,
    input  logic                                      si_ready_i,
    output logic                                      mi_valid_o,
    output elk_uop_t                                  mi_o,
    input  logic                                      mi_ready_i,
    output logic                                      ai_valid_o,
    output elk_uop_t                                  ai_o,
    input  logic                                      ai_ready_i,
    input  logic                                      flush_valid_i,
    input  logic     [         CTX_W-1:0]             flush_ctx_i,
    input  logic     [       NUM_CTX-1:0][INUM_W-1:0] cmt_inum_i,
    input  logic     [       NUM_CTX-1:0][INUM_W-1:0] safe_inum_i,
    input  logic                                      gdat_valid_i,
    input  logic     [        PREG_W-1:0]             gdat_preg_i,
    output logic                                      vrf_clr_valid_o,
    output logic     [MAX_GROUP_REGS-1:0]             vrf_clr_mask_o,
    output logic     [MAX_GROUP_REGS-1:0][PREG_W-1:0] vrf_clr_preg_o,
    input  logic     [   NUM_CLASSES-1:0]             class_room_i,
    input  logic     [       NUM_CTX-1:0][       7:0] cap_iq_i,
    output logic     [       NUM_CTX-1:0]             load_room_o,
    output logic     [       NUM_CTX-1:0]             store_room_o,
    output logic     [       NUM_CTX-1:0]             arith_room_o,
    output logic                                      iq_empty_o
);

  `include "elk_assert.svh"

  localparam int unsigned WINDOW_W = 8;  // covers the 64 numbers a context can hold
  localparam int unsigned ALU_PORT = 0;
  localparam int unsigned MAC_PORT = 1;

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
  logic                                      dsp_wait;

  // SCOREBOARD
  logic     [     NUM_PREGS-1:0]             reg_ready_q;
  logic     [     NUM_PREGS-1:0]             reg_ready_d;
  logic                                      vrf_clr_valid_q;
  logic     [MAX_GROUP_REGS-1:0]             vrf_clr_mask_q;
  logic     [MAX_GROUP_REGS-1:0][PREG_W-1:0] vrf_clr_preg_q;

  // QUEUE PORTS
  logic                                      load_empty;
  logic                                      store_empty;
  logic                                      arith_empty;
  logic     [               1:0]             arith_valid;
  elk_uop_t [               1:0]             arith_out;
  logic     [               1:0]             arith_ready_out;
  logic     [               1:0]             arith_iss_valid;
  elk_uop_t [               1:0]             arith_iss;
  logic                                      load_iss_valid;
  elk_uop_t                                  load_iss;
  logic                                      unused_load_iss;
  logic                                      store_iss_valid;
  elk_uop_t                                  store_iss;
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
  // A fence counts as a store here, so younger gathers wait until it has committed.
  // Every uncommitted store of a flushed context is squashed, so its record is cleared.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_seen_q <= '0;
      store_num_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (flush_valid_i && (flush_ctx_i == CTX_W'(c))) begin
          store_seen_q[c] <= 1'b0;
        end else if (store_ins && (dsp_i.dec.op inside {OP_SCATTER, OP_FENCE}) && (dsp_ctx == CTX_W'(c))) begin
          store_seen_q[c] <= 1'b1;
          store_num_q[c]  <= dsp_i.dec.inum;
        end
      end
    end
  end

  assign dsp_wait = store_seen_q[dsp_ctx] && ($signed(
      store_num_q[dsp_ctx] - cmt_inum_i[dsp_ctx]
  ) >= 0) && ((dsp_i.dec.op == OP_GATHER) || (dsp_i.dec.op == OP_LOAD));

  // SCOREBOARD
  // A register is ready once its ALU or MAC producer issues, because the register file holds
  // each consumer read until the group is written. Gathered registers wait for gdat.
  always_comb begin
    reg_ready_d = reg_ready_q;
    if (gdat_valid_i) begin
      reg_ready_d[gdat_preg_i] = 1'b1;
    end
    for (int p = 0; p < 2; p++) begin
      if (arith_iss_valid[p] && arith_iss[p].dec.dst.valid) begin
        for (int k = 0; k < MAX_GROUP_REGS; k++) begin
          if (3'(k) < arith_iss[p].dec.dst.n) begin
            reg_ready_d[arith_iss[p].pdst[k]] = 1'b1;
          end
        end
      end
    end
    if (dsp_go) begin
      for (int k = 0; k < MAX_GROUP_REGS; k++) begin
        if (dsp_dst_mask[k]) begin
          reg_ready_d[dsp_i.pdst[k]] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_ready_q <= '1;
      vrf_clr_valid_q <= 1'b0;
      vrf_clr_mask_q <= '0;
    end else begin
      reg_ready_q <= reg_ready_d;
      vrf_clr_valid_q <= dsp_go && (dsp_dst_mask != '0);
      vrf_clr_mask_q <= dsp_go ? dsp_dst_mask : '0;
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

  // LOAD QUEUE
  elk_issue_queue #(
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
      .cmt_inum_i   (cmt_inum_i),
      .safe_inum_i  (safe_inum_i),
      .class_room_i (class_room_i),
      .reg_ready_i  (reg_ready_q),
      .out_valid_o  (gi_valid_o),
      .out_o        (gi_o),
      .out_ready_i  (gi_ready_i),
      .iss_valid_o  (load_iss_valid),
      .iss_o        (load_iss),
      .cap_i        (cap_iq_i),
      .room_o       (load_room_o),
      .empty_o      (load_empty)
  );

  // STORE QUEUE
  elk_issue_queue #(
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
      .cmt_inum_i   (cmt_inum_i),
      .safe_inum_i  (safe_inum_i),
      .class_room_i (class_room_i),
      .reg_ready_i  (reg_ready_q),
      .out_valid_o  (si_valid_o),
      .out_o        (si_o),
      .out_ready_i  (si_ready_i),
      .iss_valid_o  (store_iss_valid),
      .iss_o        (store_iss),
      .cap_i        (cap_iq_i),
      .room_o       (store_room_o),
      .empty_o      (store_empty)
  );

  // ARITHMETIC QUEUE
  elk_issue_queue #(
      .NUM_PORTS (2),
      .NUM_SRC   (2 * MAX_GROUP_REGS + 1),
      .ORDER_MAC (1'b1),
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
      .cmt_inum_i   (cmt_inum_i),
      .safe_inum_i  (safe_inum_i),
      .class_room_i (class_room_i),
      .reg_ready_i  (reg_ready_q),
      .out_valid_o  (arith_valid),
      .out_o        (arith_out),
      .out_ready_i  (arith_ready_out),
      .iss_valid_o  (arith_iss_valid),
      .iss_o        (arith_iss),
      .cap_i        (cap_iq_i),
      .room_o       (arith_room_o),
      .empty_o      (arith_empty)
  );

  assign ai_valid_o = arith_valid[ALU_PORT];
  assign ai_o = arith_out[ALU_PORT];
  assign mi_valid_o = arith_valid[MAC_PORT];
  assign mi_o = arith_out[MAC_PORT];
  assign arith_ready_out[ALU_PORT] = ai_ready_i;
  assign arith_ready_out[MAC_PORT] = mi_ready_i;

  assign iq_empty_o = load_empty && store_empty && arith_empty;
  assign unused_iss = ^{store_iss_valid, store_iss};
  assign unused_load_iss = ^{load_iss_valid, load_iss};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_CTX-1:0]             mac_seen_q;
  logic [NUM_CTX-1:0][INUM_W-1:0] mac_last_q;
  logic [NUM_CTX-1:0]             st_seen_q;
  logic [NUM_CTX-1:0][INUM_W-1:0] st_last_q;
  logic                           mac_take;
  logic                           store_take;
  logic                           alu_take;

  logic                           gdat_hits_dst;

  always_comb begin
    gdat_hits_dst = 1'b0;
    for (int k = 0; k < MAX_GROUP_REGS; k++) begin
      if (dsp_dst_mask[k] && (dsp_i.pdst[k] == gdat_preg_i)) begin
        gdat_hits_dst = 1'b1;
      end
    end
  end

  assign mac_take   = mi_valid_o && mi_ready_i;
  assign store_take = si_valid_o && si_ready_i;
  assign alu_take   = ai_valid_o && ai_ready_i;

  // Program order per context, independent of the queue's own bookkeeping.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_seen_q <= '0;
      mac_last_q <= '0;
      st_seen_q  <= '0;
      st_last_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (flush_valid_i && (flush_ctx_i == CTX_W'(c))) begin
          mac_seen_q[c] <= 1'b0;
          st_seen_q[c]  <= 1'b0;
        end else begin
          if (mac_take && (mi_o.dec.ctx == CTX_W'(c))) begin
            mac_seen_q[c] <= 1'b1;
            mac_last_q[c] <= mi_o.dec.inum;
          end
          if (store_take && (si_o.dec.ctx == CTX_W'(c))) begin
            st_seen_q[c] <= 1'b1;
            st_last_q[c] <= si_o.dec.inum;
          end
        end
      end
    end
  end

  function automatic logic sources_ready(
      input logic a_valid, input logic [2:0] a_n, input logic b_valid, input logic [2:0] b_n,
      input logic c_valid, input logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_a,
      input logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] psrc_b, input logic [PREG_W-1:0] psrc_c,
      input logic [NUM_PREGS-1:0] ready);
    sources_ready = 1'b1;
    for (int k = 0; k < MAX_GROUP_REGS; k++) begin
      if (a_valid && (3'(k) < a_n) && !ready[psrc_a[k]]) begin
        sources_ready = 1'b0;
      end
      if (b_valid && (3'(k) < b_n) && !ready[psrc_b[k]]) begin
        sources_ready = 1'b0;
      end
    end
    if (c_valid && !ready[psrc_c]) begin
      sources_ready = 1'b0;
    end
  endfunction

  `ELK_ASSERT(a_dsp_hold, dsp_valid_i && !dsp_ready_o && !flush_valid_i |=> dsp_valid_i && $stable
                          (dsp_i))
  `ELK_ASSERT(a_dsp_queue, dsp_valid_i |-> dsp_i.dec.queue != Q_NONE)
  `ELK_ASSERT(
      a_store_sources,
      dsp_valid_i && (dsp_i.dec.queue == Q_STORE) |-> !dsp_i.dec.src_b.valid && !dsp_i.dec.src_c.valid && (!dsp_i.dec.src_a.valid || (dsp_i.dec.src_a.n == 3'd1)))
  `ELK_ASSERT(
      a_load_sources,
      dsp_valid_i && (dsp_i.dec.queue == Q_LOAD) |-> !dsp_i.dec.src_a.valid && !dsp_i.dec.src_b.valid && !dsp_i.dec.src_c.valid)
  `ELK_ASSERT(a_mac_port, mi_valid_o |-> mi_o.dec.is_mac)
  `ELK_ASSERT(a_alu_port, ai_valid_o |-> !ai_o.dec.is_mac)
  `ELK_ASSERT(a_alu_ready, alu_take |-> sources_ready(ai_o.dec.src_a.valid, ai_o.dec.src_a.n,
                                                      ai_o.dec.src_b.valid, ai_o.dec.src_b.n,
                                                      ai_o.dec.src_c.valid, ai_o.psrc_a,
                                                      ai_o.psrc_b, ai_o.psrc_c, reg_ready_q))
  `ELK_ASSERT(a_mac_ready, mac_take |-> sources_ready(mi_o.dec.src_a.valid, mi_o.dec.src_a.n,
                                                      mi_o.dec.src_b.valid, mi_o.dec.src_b.n,
                                                      mi_o.dec.src_c.valid, mi_o.psrc_a,
                                                      mi_o.psrc_b, mi_o.psrc_c, reg_ready_q))
  `ELK_ASSERT(a_store_ready, store_take |-> sources_ready(si_o.dec.src_a.valid, si_o.dec.src_a.n,
                                                          si_o.dec.src_b.valid, si_o.dec.src_b.n,
                                                          si_o.dec.src_c.valid, si_o.psrc_a,
                                                          si_o.psrc_b, si_o.psrc_c, reg_ready_q))
  `ELK_ASSERT(a_mac_order, mac_take && mac_seen_q[mi_o.dec.ctx] |-> $signed
                           (mi_o.dec.inum - mac_last_q[mi_o.dec.ctx]) > 0)
  `ELK_ASSERT(a_store_order, store_take && st_seen_q[si_o.dec.ctx] |-> $signed
                             (si_o.dec.inum - st_last_q[si_o.dec.ctx]) > 0)
  `ELK_ASSERT(
      a_lane_safe,
      mac_take && ((mi_o.dec.op == OP_QLOAD) || (mi_o.dec.op == OP_PV) || (mi_o.dec.op == OP_RESCALE) || (mi_o.dec.op == OP_ACCCLR)) |-> $signed
      (safe_inum_i[mi_o.dec.ctx] - mi_o.dec.inum) >= 0)
  `ELK_ASSERT(
      a_class_room,
      load_iss_valid && ((load_iss.dec.op == OP_GATHER) || (load_iss.dec.op == OP_LOAD)) |-> class_room_i[load_iss.dec.cfg.qos_class])
  `ELK_ASSERT(
      a_read_after_store,
      load_iss_valid && store_seen_q[load_iss.dec.ctx] && ((load_iss.dec.op == OP_GATHER) || (load_iss.dec.op == OP_LOAD)) && ($signed
      (store_num_q[load_iss.dec.ctx] - load_iss.dec.inum) < 0) |-> $signed
      (cmt_inum_i[load_iss.dec.ctx] - store_num_q[load_iss.dec.ctx]) > 0)
  `ELK_ASSERT(a_gdat_not_cleared, gdat_valid_i && dsp_go |-> !gdat_hits_dst)
  `ELK_ASSERT_KNOWN(a_dsp_valid_known, dsp_valid_i)
  `ELK_ASSERT_KNOWN(a_vrf_clr_known, vrf_clr_valid_o)
  `ELK_ASSERT_KNOWN(a_gdat_known, gdat_valid_i)

  `ELK_COVER(c_all_ports, gi_valid_o && si_valid_o && mi_valid_o && ai_valid_o)
  `ELK_COVER(c_read_waits, load_ins && dsp_wait)
`endif

endmodule
