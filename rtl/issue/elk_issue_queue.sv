// Issue queue with oldest-ready selection by age matrix.
module elk_issue_queue
  import elk_pkg::*;
  import elk_issue_pkg::*;
#(
    parameter elk_iq_kind_e KIND      = IQ_LOAD,  // fields kept in an entry
    parameter int unsigned NUM_PORTS  = 1,     // 2: port 1 takes dec.is_mac entries
    parameter int unsigned NUM_SRC    = 0,     // source registers checked: 0 or 1 (src_a)
    parameter bit          ORDER_ALL  = 1'b0,  // a context's entries of one port in program order
    parameter bit          SAFE_CHECK = 1'b0,  // lane-state instructions wait for safe_inum
    parameter bit          MEM_CHECK  = 1'b0,  // older stores and class room for reads
    parameter int unsigned WINDOW_W   = IQ_WINDOW_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ins_valid_i,
    input elk_uop_t ins_i,
    input logic ins_wait_i,  // an older store is uncommitted
    input logic [WINDOW_W-1:0] ins_store_i,  // youngest older store
    output logic ins_ready_o,
    input logic flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,
    input logic [NUM_CTX-1:0][INUM_W-1:0] cmt_inum_i,
    input logic [NUM_CTX-1:0][INUM_W-1:0] safe_inum_i,
    input logic [NUM_CLASSES-1:0] class_room_i,
    input logic [NUM_PREGS-1:0] reg_ready_i,
    input logic [NUM_PORTS-1:0][NUM_CTX-1:0] port_ok_i,  // the port can take the context now
    input logic [NUM_CTX-1:0] fence_busy_i,  // the unit holds a FENCE or CLAIM of the context
    input logic hold_i,
    output logic [NUM_PORTS-1:0] out_valid_o,
    output elk_uop_t [NUM_PORTS-1:0] out_o,
    input logic [NUM_PORTS-1:0] out_ready_i,
    output logic [NUM_PORTS-1:0] iss_valid_o,  // entry moved to the port this cycle
    output elk_uop_t [NUM_PORTS-1:0] iss_o,
    output logic [NUM_PORTS-1:0] slot_kill_o,  // port register dropped by a flush
    input logic [NUM_CTX-1:0][7:0] cap_i,
    output logic [NUM_CTX-1:0] room_o,
    output logic empty_o
);

  `include "elk_assert.svh"

  localparam int unsigned IDX_W = $clog2(IQ_DEPTH);
  localparam int unsigned FILL_W = IDX_W + 1;
  localparam int unsigned ROOM_W = 9;
  localparam int unsigned SRC_SLOTS = (NUM_SRC == 0) ? 1 : NUM_SRC;
  localparam int unsigned ENTRY_W = (KIND == IQ_LOAD) ? IQ_LOAD_W :
      (KIND == IQ_STORE) ? IQ_STORE_W : IQ_ARITH_W;

  // ENTRIES
  logic     [   IQ_DEPTH-1:0]                valid_q;
  logic     [   IQ_DEPTH-1:0]                valid_d;
  logic     [   IQ_DEPTH-1:0][ IQ_DEPTH-1:0] older_q;  // [j][i]: entry j is older than entry i
  logic     [   IQ_DEPTH-1:0][ IQ_DEPTH-1:0] older_d;
  logic     [   IQ_DEPTH-1:0][  ENTRY_W-1:0] entry_q;
  elk_uop_t [   IQ_DEPTH-1:0]                uop_q;  // entries with the fields not kept at zero
  logic     [   IQ_DEPTH-1:0][SRC_SLOTS-1:0] need_q;
  logic     [   IQ_DEPTH-1:0]                lane_q;  // changes MAC lane state
  logic     [   IQ_DEPTH-1:0]                read_q;  // issues read bursts
  logic     [   IQ_DEPTH-1:0]                fence_q;  // FENCE or CLAIM
  logic     [   IQ_DEPTH-1:0]                wait_q;
  logic     [   IQ_DEPTH-1:0]                wait_d;
  logic     [   IQ_DEPTH-1:0][ WINDOW_W-1:0] store_q;

  // READINESS
  logic     [   IQ_DEPTH-1:0]                kill;
  logic     [   IQ_DEPTH-1:0]                src_ok;
  logic     [   IQ_DEPTH-1:0]                order_ok;
  logic     [   IQ_DEPTH-1:0]                safe_ok;
  logic     [   IQ_DEPTH-1:0]                store_clear;
  logic     [   IQ_DEPTH-1:0]                mem_ok;
  logic     [   IQ_DEPTH-1:0]                fence_ok;
  logic     [    NUM_CTX-1:0]                fence_held;
  logic     [   IQ_DEPTH-1:0]                req;
  logic     [   IQ_DEPTH-1:0][ IQ_DEPTH-1:0] same_stream;  // same context and port
  logic     [   IQ_DEPTH-1:0][ IQ_DEPTH-1:0] older_than;  // [i][j]: entry j is older than entry i
  logic     [(1<<PREG_W)-1:0]                ready_all;  // indexable by any register number

  // SELECTION
  logic     [  NUM_PORTS-1:0][ IQ_DEPTH-1:0] port_req;
  logic     [  NUM_PORTS-1:0][ IQ_DEPTH-1:0] port_sel;
  logic     [  NUM_PORTS-1:0][    IDX_W-1:0] port_idx;
  logic     [  NUM_PORTS-1:0][  ENTRY_W-1:0] port_entry;
  logic     [  NUM_PORTS-1:0]                port_load;
  logic     [  NUM_PORTS-1:0]                slot_valid_q;
  logic     [  NUM_PORTS-1:0][  ENTRY_W-1:0] slot_q;
  logic     [  NUM_PORTS-1:0]                slot_fence_q;
  logic     [  NUM_PORTS-1:0]                slot_kill;

  // INSERTION
  logic     [    ENTRY_W-1:0]                ins_entry;
  logic     [      IDX_W-1:0]                ins_idx;
  logic                                      ins_go;
  logic     [  SRC_SLOTS-1:0]                ins_need;
  logic     [   IQ_DEPTH-1:0]                removed;

  // OCCUPANCY
  logic     [    NUM_CTX-1:0][   FILL_W-1:0] ctx_count;
  logic     [     FILL_W-1:0]                used_count;

  // ENTRY FORMAT
  // Uops enter and leave as elk_uop_t. Fields outside the queue's entry read as zero, and
  // dec.queue is rebuilt from the queue.
  if (KIND == IQ_LOAD) begin : g_load
    assign ins_entry = iq_load_pack(ins_i);
    for (genvar i = 0; i < IQ_DEPTH; i++) begin : g_view
      assign uop_q[i] = iq_load_unpack(entry_q[i]);
    end
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign out_o[p] = iq_load_unpack(slot_q[p]);
      assign iss_o[p] = iq_load_unpack(port_entry[p]);
    end
  end else if (KIND == IQ_STORE) begin : g_store
    assign ins_entry = iq_store_pack(ins_i);
    for (genvar i = 0; i < IQ_DEPTH; i++) begin : g_view
      assign uop_q[i] = iq_store_unpack(entry_q[i]);
    end
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign out_o[p] = iq_store_unpack(slot_q[p]);
      assign iss_o[p] = iq_store_unpack(port_entry[p]);
    end
  end else begin : g_arith
    assign ins_entry = iq_arith_pack(ins_i);
    for (genvar i = 0; i < IQ_DEPTH; i++) begin : g_view
      assign uop_q[i] = iq_arith_unpack(entry_q[i]);
    end
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign out_o[p] = iq_arith_unpack(slot_q[p]);
      assign iss_o[p] = iq_arith_unpack(port_entry[p]);
    end
  end

  // FREE ENTRY
  always_comb begin
    ins_idx = '0;
    for (int i = IQ_DEPTH - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        ins_idx = IDX_W'(i);
      end
    end
  end

  assign ins_ready_o = !(&valid_q);
  assign ins_go = ins_valid_i && ins_ready_o && !(flush_valid_i && (ins_i.dec.ctx == flush_ctx_i));

  // SOURCE MASK AT INSERTION
  always_comb begin
    ins_need = '0;
    for (int s = 0; s < SRC_SLOTS; s++) begin
      if (s < MAX_GROUP_REGS) begin
        ins_need[s] = ins_i.dec.src_a.valid && (3'(s) < ins_i.dec.src_a.n);
      end else if (s < 2 * MAX_GROUP_REGS) begin
        ins_need[s] = ins_i.dec.src_b.valid && (3'(s - MAX_GROUP_REGS) < ins_i.dec.src_b.n);
      end else begin
        ins_need[s] = ins_i.dec.src_c.valid;
      end
    end
    if (NUM_SRC == 0) begin
      ins_need = '0;
    end
  end

  // READINESS
  assign ready_all = {{((1 << PREG_W) - NUM_PREGS) {1'b0}}, reg_ready_i};

  always_comb begin
    for (int i = 0; i < IQ_DEPTH; i++) begin
      for (int j = 0; j < IQ_DEPTH; j++) begin
        same_stream[i][j] = (uop_q[i].dec.ctx == uop_q[j].dec.ctx) &&
                            ((NUM_PORTS == 1) || (uop_q[i].dec.is_mac == uop_q[j].dec.is_mac));
      end
    end
  end

  always_comb begin
    for (int i = 0; i < IQ_DEPTH; i++) begin
      kill[i] = valid_q[i] && flush_valid_i && (uop_q[i].dec.ctx == flush_ctx_i);
    end
  end

  for (genvar i = 0; i < IQ_DEPTH; i++) begin : g_entry
    logic [SRC_SLOTS-1:0][PREG_W-1:0] src_reg;
    logic [SRC_SLOTS-1:0]             src_ready;
    logic [ WINDOW_W-1:0]             cmt_low;
    logic [ WINDOW_W-1:0]             safe_low;
    logic [ WINDOW_W-1:0]             num_low;

    always_comb begin
      for (int s = 0; s < SRC_SLOTS; s++) begin
        if (s < MAX_GROUP_REGS) begin
          src_reg[s] = uop_q[i].psrc_a[s%MAX_GROUP_REGS];
        end else if (s < 2 * MAX_GROUP_REGS) begin
          src_reg[s] = uop_q[i].psrc_b[s%MAX_GROUP_REGS];
        end else begin
          src_reg[s] = uop_q[i].psrc_c;
        end
        src_ready[s] = ready_all[src_reg[s]];
      end
    end

    assign src_ok[i] = (NUM_SRC == 0) || ((need_q[i] & ~src_ready) == '0);

    // Numbers of one context in the queue lie within one reorder-buffer window of its
    // commit number, so their low bits compare correctly as signed differences.
    assign cmt_low = cmt_inum_i[uop_q[i].dec.ctx][WINDOW_W-1:0];
    assign safe_low = safe_inum_i[uop_q[i].dec.ctx][WINDOW_W-1:0];
    assign num_low = uop_q[i].dec.inum[WINDOW_W-1:0];

    assign safe_ok[i] = !SAFE_CHECK || !lane_q[i] || ($signed(safe_low - num_low) >= 0);
    assign store_clear[i] = $signed(cmt_low - store_q[i]) > 0;
    assign mem_ok[i] = !MEM_CHECK ||
                       ((!wait_q[i] || store_clear[i]) &&
                        (!read_q[i] || class_room_i[uop_q[i].dec.cfg.qos_class]));

    assign order_ok[i] = !ORDER_ALL || ((valid_q & same_stream[i] & older_than[i]) == '0);
  end

  // A FENCE or CLAIM waits while its unit holds one of the context, so that it never blocks
  // the port for other contexts. The unit's busy bit rises the cycle after it takes one, and
  // the port register covers the cycle between.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      fence_held[c] = fence_busy_i[c];
      for (int p = 0; p < NUM_PORTS; p++) begin
        fence_held[c] |= slot_valid_q[p] && slot_fence_q[p] && (out_o[p].dec.ctx == CTX_W'(c));
      end
    end
    for (int i = 0; i < IQ_DEPTH; i++) begin
      fence_ok[i] = !fence_q[i] || !fence_held[uop_q[i].dec.ctx];
    end
  end

  // Column i of the age matrix: the entries older than entry i.
  always_comb begin
    for (int i = 0; i < IQ_DEPTH; i++) begin
      for (int j = 0; j < IQ_DEPTH; j++) begin
        older_than[i][j] = older_q[j][i];
      end
    end
  end

  assign req = valid_q & ~kill & src_ok & order_ok & safe_ok & mem_ok & fence_ok;

  // OLDEST READY PER PORT
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < IQ_DEPTH; i++) begin
        port_req[p][i] = req[i] && port_ok_i[p][uop_q[i].dec.ctx] &&
                         ((NUM_PORTS == 1) || (uop_q[i].dec.is_mac == p[0]));
      end
      for (int i = 0; i < IQ_DEPTH; i++) begin
        port_sel[p][i] = port_req[p][i] && ((port_req[p] & older_than[i]) == '0);
      end
      // The selection is one-hot, so index and entry are OR-reduced rather than priority-encoded.
      port_idx[p]   = '0;
      port_entry[p] = '0;
      for (int i = 0; i < IQ_DEPTH; i++) begin
        port_idx[p] |= {IDX_W{port_sel[p][i]}} & IDX_W'(i);
        port_entry[p] |= {ENTRY_W{port_sel[p][i]}} & entry_q[i];
      end
    end
  end

  // PORT REGISTERS
  // An entry leaves the queue when it moves into its port register, which holds it until
  // the unit takes it, so a newly ready older entry never changes a uop already offered.
  // A hold hides the offer and stops the pick, and the uop stays in the port register.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      slot_kill[p] = slot_valid_q[p] && flush_valid_i && (out_o[p].dec.ctx == flush_ctx_i);
      out_valid_o[p] = slot_valid_q[p] && !slot_kill[p] && !hold_i;
      port_load[p] = !hold_i && (port_sel[p] != '0) &&
                     (!slot_valid_q[p] || slot_kill[p] || out_ready_i[p]);
      iss_valid_o[p] = port_load[p];
    end
  end

  assign slot_kill_o = slot_kill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_load[p]) begin
          slot_valid_q[p] <= 1'b1;
        end else if ((out_valid_o[p] && out_ready_i[p]) || slot_kill[p]) begin
          slot_valid_q[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_load[p]) begin
        slot_q[p]       <= port_entry[p];
        slot_fence_q[p] <= |(port_sel[p] & fence_q);
      end
    end
  end

  // ENTRY UPDATE
  always_comb begin
    removed = kill;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_load[p]) begin
        removed = removed | port_sel[p];
      end
    end
  end

  always_comb begin
    valid_d = valid_q & ~removed;
    older_d = older_q;
    for (int i = 0; i < IQ_DEPTH; i++) begin
      wait_d[i] = wait_q[i] && !store_clear[i];
    end
    if (ins_go) begin
      valid_d[ins_idx] = 1'b1;
      wait_d[ins_idx]  = ins_wait_i;
      older_d[ins_idx] = '0;
      for (int j = 0; j < IQ_DEPTH; j++) begin
        older_d[j][ins_idx] = valid_q[j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      older_q <= '0;
      wait_q  <= '0;
    end else begin
      valid_q <= valid_d;
      older_q <= older_d;
      wait_q  <= wait_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ins_go) begin
      entry_q[ins_idx] <= ins_entry;
      need_q[ins_idx] <= ins_need;
      lane_q[ins_idx] <= (ins_i.dec.op == OP_QLOAD) || (ins_i.dec.op == OP_PV) ||
                         (ins_i.dec.op == OP_RESCALE) || (ins_i.dec.op == OP_ACCCLR);
      read_q[ins_idx] <= (ins_i.dec.op == OP_GATHER) || (ins_i.dec.op == OP_LOAD);
      fence_q[ins_idx] <= (ins_i.dec.op == OP_FENCE) || (ins_i.dec.op == OP_CLAIM);
      store_q[ins_idx] <= ins_store_i;
    end
  end

  // OCCUPANCY AND ROOM
  always_comb begin
    used_count = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_count[c] = '0;
    end
    for (int i = 0; i < IQ_DEPTH; i++) begin
      used_count = used_count + FILL_W'(valid_q[i]);
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_count[c] = ctx_count[c] + FILL_W'(valid_q[i] && (uop_q[i].dec.ctx == CTX_W'(c)));
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      room_o[c] = (ROOM_W'(ctx_count[c]) + ROOM_W'(ROOM_MARGIN) <= ROOM_W'(cap_i[c])) &&
                  (ROOM_W'(used_count) + ROOM_W'(ROOM_MARGIN) <= ROOM_W'(IQ_DEPTH));
    end
  end

  assign empty_o = (valid_q == '0) && (slot_valid_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  `ELK_ASSERT(a_ins_no_overflow, ins_go |-> !valid_q[ins_idx] && (used_count < FILL_W'(IQ_DEPTH)))

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    `ELK_ASSERT(
        a_out_hold,
        out_valid_o[p] && !out_ready_i[p] |=> (out_valid_o[p] && $stable(out_o[p])) || slot_kill[p] || hold_i)
    `ELK_ASSERT(a_hold_quiet, hold_i |-> !out_valid_o[p] && !port_load[p])
    `ELK_ASSERT(a_one_select, $countones(port_sel[p]) <= 1)
    `ELK_ASSERT(a_select_ready, port_load[p] |-> src_ok[port_idx[p]] && valid_q[port_idx[p]])
    `ELK_ASSERT_KNOWN(a_out_valid_known, out_valid_o[p])
    `ELK_COVER(c_port_busy, out_valid_o[p] && !out_ready_i[p] && (port_req[p] != '0))
  end

  for (genvar i = 0; i < IQ_DEPTH; i++) begin : g_entry_check
    `ELK_ASSERT(a_older_self, valid_q[i] |-> !older_q[i][i])
    for (genvar j = i + 1; j < IQ_DEPTH; j++) begin : g_pair
      `ELK_ASSERT(a_age_total, valid_q[i] && valid_q[j] |-> older_q[i][j] != older_q[j][i])
    end
  end

  `ELK_COVER(c_full, &valid_q)
  `ELK_COVER(c_out_of_order, (port_load[0] && ((valid_q & older_than[port_idx[0]]) != '0)))
`endif

endmodule
