module tb_issue;
  import elk_pkg::*;

  localparam int NUM_WORDS = 5000;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int NEVER = 1 << 30;
  localparam int CAP = 12;

  localparam int P_GI = 0;
  localparam int P_SI = 1;
  localparam int P_MI = 2;
  localparam int P_AI = 3;
  localparam int P_NONE = 4;

  typedef struct {
    elk_uop_t uop;
    int       port;
    int       dsp_cycle;   // handshake on dsp, NEVER before
    int       vis_cycle;   // first cycle on its issue port
    int       acc_cycle;   // handshake on its issue port
    int       done_cycle;  // complete from this cycle
    bit       wrote;       // its destination registers are written
  } inst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic                                      dsp_valid;
  elk_uop_t                                  dsp;
  logic                                      dsp_ready;
  logic     [               3:0]             port_valid;
  elk_uop_t [               3:0]             port_uop;
  logic     [               3:0]             port_ready;
  logic                                      flush_valid;
  logic     [         CTX_W-1:0]             flush_ctx;
  logic     [       NUM_CTX-1:0][INUM_W-1:0] cmt_inum;
  logic     [       NUM_CTX-1:0][INUM_W-1:0] safe_inum;
  logic     [       NUM_CTX-1:0]             mi_credit;
  logic     [       NUM_CTX-1:0]             ai_credit;
  logic     [     NUM_PREGS-1:0]             reg_written;
  logic     [   NUM_CLASSES-1:0][CLASS_FREE_W-1:0] class_free;
  logic                                      gq_done_valid;
  logic     [       CLASS_W-1:0]             gq_done_class;
  logic                                      hold;
  logic                                      vrf_clr_valid;
  logic     [MAX_GROUP_REGS-1:0]             vrf_clr_mask;
  logic     [MAX_GROUP_REGS-1:0][PREG_W-1:0] vrf_clr_preg;
  logic     [       NUM_CTX-1:0][       7:0] cap_iq;
  logic     [       NUM_CTX-1:0]             load_room;
  logic     [       NUM_CTX-1:0]             store_room;
  logic     [       NUM_CTX-1:0]             arith_room;
  logic                                      iq_empty;

  elk_issue dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dsp_valid_i    (dsp_valid),
      .dsp_i          (dsp),
      .dsp_ready_o    (dsp_ready),
      .gi_valid_o     (port_valid[P_GI]),
      .gi_o           (port_uop[P_GI]),
      .gi_ready_i     (port_ready[P_GI]),
      .si_valid_o     (port_valid[P_SI]),
      .si_o           (port_uop[P_SI]),
      .si_ready_i     (port_ready[P_SI]),
      .fence_busy_i   ('0),
      .mi_valid_o     (port_valid[P_MI]),
      .mi_o           (port_uop[P_MI]),
      .mi_credit_i    (mi_credit),
      .ai_valid_o     (port_valid[P_AI]),
      .ai_o           (port_uop[P_AI]),
      .ai_credit_i    (ai_credit),
      .flush_valid_i  (flush_valid),
      .flush_ctx_i    (flush_ctx),
      .cmt_inum_i     (cmt_inum),
      .safe_inum_i    (safe_inum),
      .reg_written_i  (reg_written),
      .vrf_clr_valid_o(vrf_clr_valid),
      .vrf_clr_mask_o (vrf_clr_mask),
      .vrf_clr_preg_o (vrf_clr_preg),
      .class_free_i   (class_free),
      .gq_done_valid_i(gq_done_valid),
      .gq_done_class_i(gq_done_class),
      .hold_i         (hold),
      .cap_iq_i       (cap_iq),
      .load_room_o    (load_room),
      .store_room_o   (store_room),
      .arith_room_o   (arith_room),
      .iq_empty_o     (iq_empty)
  );

  // MODEL STATE
  inst_t rob[NUM_CTX][$];  // uncommitted instructions, program order
  int spec_map[NUM_CTX][NUM_AREGS];
  int cmt_map[NUM_CTX][NUM_AREGS];
  int free_regs[$];
  int free_robs[$];  // reorder-buffer entries, unique among the uops in flight
  bit written[NUM_PREGS];  // the register file's written bits, as this testbench keeps them
  logic [NUM_PREGS-1:0] rw_prev;
  int next_inum[NUM_CTX];
  int committed[NUM_CTX];
  int rob_used;
  // stream slots of the MAC array and ALU: cycles at which each held instruction frees its entry
  int slot_free_at[2][NUM_CTX][$];
  int vis_count[2][NUM_CTX];  // instructions received since the last flush of the context
  int ret_count[2][NUM_CTX];  // credits returned since the last flush
  int cred_prev[2][NUM_CTX];  // the issue unit's credits in the cycle before
  // reads past the class-room check and their end reports
  int past_vis[NUM_CLASSES];
  int past_gone[NUM_CLASSES];
  bit class_ok_prev[NUM_CLASSES];
  int gq_due[$];  // class * 1000000 + cycle of the report
  bit hold_prev;
  bit hold_hist[$];  // hold by cycle, for the cycle in which a uop shown after a hold was picked
  bit class_ok_hist[$][NUM_CLASSES];
  logic [NUM_CTX-1:0][INUM_W-1:0] safe_prev;
  logic [NUM_CTX-1:0][INUM_W-1:0] safe_prev2;  // the issue unit registers the number first
  logic [NUM_CTX-1:0][INUM_W-1:0] cmt_prev;
  bit clr_expected;
  logic [MAX_GROUP_REGS-1:0] clr_mask_expected;
  logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] clr_preg_expected;
  int sent;
  int cycle;
  int errors;
  bit draining;
  int n_issued[4];
  int n_flushes;
  int n_out_of_order;
  int n_read_waits;
  int n_full;
  int scatter_cmt_cycle[NUM_CTX];
  bit flush_prev;
  int n_idle_checks;
  bit reset_done;
  int ready_odds[4];  // in tenths, changed every 400 cycles
  int n_credit_stall;
  int n_flush_with_credits_out;
  int n_class_blocked_past2;
  int n_hold_cycles;
  int n_hold_with_offer;
  int n_gq_done;
  int hold_left;
  int directed[$];  // ports of context 0's next words, ahead of the random mix
  int last_num[2][NUM_CTX];  // number last shown on ai or mi, -1 after a flush
  int n_long_gap[2];  // instructions shown 128 or more numbers after the last on their port
  localparam int CREDIT_FULL[2] = '{ALU_SLOT_DEPTH, MAC_SLOT_DEPTH};

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int slot_port(input int p);
    return (p == P_MI) ? 1 : 0;
  endfunction

  function automatic int port_of(input elk_uop_t u);
    if (u.dec.queue == Q_LOAD) return P_GI;
    if (u.dec.queue == Q_STORE) return P_SI;
    if (u.dec.queue == Q_ARITH) return u.dec.is_mac ? P_MI : P_AI;
    return P_NONE;
  endfunction

  function automatic bit lane_op(input elk_op_e op);
    return (op == OP_QLOAD) || (op == OP_PV) || (op == OP_RESCALE) || (op == OP_ACCCLR);
  endfunction

  function automatic bit read_op(input elk_op_e op);
    return (op == OP_GATHER) || (op == OP_LOAD);
  endfunction

  // Ports other than the store port carry the low eight bits of the instruction number, which
  // tell apart the 64 instructions a context can hold.
  function automatic int find_inst(input int c, input logic [INUM_W-1:0] inum);
    for (int i = 0; i < rob[c].size(); i++) begin
      if (rob[c][i].uop.dec.inum[7:0] == inum[7:0]) return i;
    end
    return -1;
  endfunction

  // The fields each port carries. The others are zero, and dec.queue names the port's queue.
  function automatic elk_uop_t port_fields(input int p, input elk_uop_t u);
    elk_uop_t v;
    v = '0;
    v.dec.ctx = u.dec.ctx;
    v.dec.op = u.dec.op;
    v.dec.queue = u.dec.queue;
    v.rob = u.rob;
    case (p)
      P_GI: begin
        v.dec.inum[7:0] = u.dec.inum[7:0];
        v.dec.dst.n = u.dec.dst.n;
        v.dec.word[33:0] = u.dec.word[33:0];
        v.dec.cfg.fmt = u.dec.cfg.fmt;
        v.dec.cfg.seq = u.dec.cfg.seq;
        v.dec.cfg.geom = u.dec.cfg.geom;
        v.dec.cfg.qos_class = u.dec.cfg.qos_class;
        v.pdst = u.pdst;
      end
      P_SI: begin
        v.dec.inum = u.dec.inum;
        v.dec.word[35:32] = u.dec.word[35:32];
        v.dec.word[15:0] = u.dec.word[15:0];
        v.dec.cfg.vl = u.dec.cfg.vl;
        v.dec.cfg.qos_class = u.dec.cfg.qos_class;
        v.dec.cfg.ring = u.dec.cfg.ring;
        v.psrc_a[0] = u.psrc_a[0];
      end
      default: begin
        v.dec.inum[7:0] = u.dec.inum[7:0];
        v.dec.is_mac = u.dec.is_mac;
        v.dec.word[37:0] = u.dec.word[37:0];
        v.dec.cfg.fmt = u.dec.cfg.fmt;
        v.dec.cfg.vl = u.dec.cfg.vl;
        v.psrc_a = u.psrc_a;
        v.psrc_b = u.psrc_b;
        v.psrc_c = u.psrc_c;
        v.pdst = u.pdst;
      end
    endcase
    return v;
  endfunction

  // RENAME OF ONE NEW WORD
  function automatic elk_areg_grp_t group(input int n);
    elk_areg_grp_t g;
    g.valid = 1'b1;
    g.n = 3'(n);
    g.base = AREG_W'($urandom_range(0, NUM_AREGS - n));
    return g;
  endfunction

  function automatic elk_uop_t make_word(input int c);
    elk_uop_t u;
    int r;
    int n;
    u = '0;
    u.dec.ctx = CTX_W'(c);
    u.dec.inum = INUM_W'(next_inum[c]);
    u.dec.word = {$urandom(), $urandom()};
    u.dec.cfg = $bits(elk_cfg_snap_t)'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                                        $urandom(), $urandom(), $urandom()});
    u.dec.cfg.qos_class = CLASS_W'($urandom_range(0, NUM_CLASSES - 1));
    u.rob = ROB_W'(free_robs.pop_front());
    n = $urandom_range(1, 4);
    r = $urandom_range(0, 99);
    if ((c == 0) && (directed.size() > 0)) r = (directed.pop_front() == P_AI) ? 90 : 50;
    if (r < 5) begin
      u.dec.op = OP_CFG_VL;
      u.dec.queue = Q_NONE;
    end else if (r < 25) begin
      u.dec.queue = Q_LOAD;
      case ($urandom_range(
          0, 2
      ))
        0: begin
          u.dec.op  = OP_GATHER;
          u.dec.dst = group(n);
        end
        1: begin
          u.dec.op  = OP_SGATHER;
          u.dec.dst = group(1);
        end
        default: begin
          u.dec.op  = OP_LOAD;
          u.dec.dst = group(n);
        end
      endcase
    end else if (r < 37) begin
      u.dec.queue = Q_STORE;
      if ($urandom_range(0, 4) == 0) begin
        u.dec.op = OP_FENCE;
      end else begin
        u.dec.op = ($urandom_range(0, 3) == 0) ? OP_QSCATTER : OP_SCATTER;
        u.dec.src_a = group(1);
      end
    end else if (r < 67) begin
      u.dec.queue  = Q_ARITH;
      u.dec.is_mac = 1'b1;
      case ($urandom_range(
          0, 5
      ))
        0: begin
          u.dec.op = OP_QLOAD;
          u.dec.src_a = group(n);
        end
        1: begin
          u.dec.op = OP_QK;
          u.dec.dst = group(1);
          u.dec.src_a = group(n);
          if ($urandom_range(0, 1) == 1) u.dec.src_c = group(1);
        end
        2: begin
          u.dec.op = OP_PV;
          u.dec.src_a = group(n);
          u.dec.src_b = group(1);
          if ($urandom_range(0, 1) == 1) u.dec.src_c = group(1);
        end
        3: begin
          u.dec.op = OP_RESCALE;
          u.dec.src_b = group(1);
        end
        4: begin
          u.dec.op  = OP_ACCRD;
          u.dec.dst = group(n);
        end
        default: u.dec.op = OP_ACCCLR;
      endcase
    end else begin
      u.dec.queue = Q_ARITH;
      case ($urandom_range(
          0, 2
      ))
        0: begin
          u.dec.op = OP_VADD;
          u.dec.dst = group(n);
          u.dec.src_a = group(n);
          u.dec.src_b = group(n);
        end
        1: begin
          u.dec.op = OP_EXP2;
          u.dec.dst = group(n);
          u.dec.src_a = group(n);
          u.dec.src_b = group(1);
        end
        default: begin
          u.dec.op = OP_RSUM;
          u.dec.dst = group(n);
          u.dec.src_a = group(n);
        end
      endcase
    end

    // sources read the speculative map, then the destination takes free registers
    for (int k = 0; k < MAX_GROUP_REGS; k++) begin
      u.psrc_a[k] = PREG_W'(spec_map[c][(int'(u.dec.src_a.base)+k)%NUM_AREGS]);
      u.psrc_b[k] = PREG_W'(spec_map[c][(int'(u.dec.src_b.base)+k)%NUM_AREGS]);
    end
    u.psrc_c = PREG_W'(spec_map[c][u.dec.src_c.base]);
    if (u.dec.dst.valid) begin
      for (int k = 0; k < int'(u.dec.dst.n); k++) begin
        int a;
        a = int'(u.dec.dst.base) + k;
        u.pold[k] = PREG_W'(spec_map[c][a]);
        u.pdst[k] = PREG_W'(free_regs.pop_front());
        spec_map[c][a] = int'(u.pdst[k]);
      end
    end
    return u;
  endfunction

  // COMMIT AND FLUSH
  function automatic void release_regs(input elk_uop_t u, input bit committing);
    free_robs.push_back(int'(u.rob));
    if (u.dec.dst.valid) begin
      for (int k = 0; k < int'(u.dec.dst.n); k++) begin
        if (committing) begin
          free_regs.push_back(int'(u.pold[k]));
          cmt_map[int'(u.dec.ctx)][int'(u.dec.dst.base)+k] = int'(u.pdst[k]);
        end else begin
          free_regs.push_back(int'(u.pdst[k]));
        end
      end
    end
  endfunction

  function automatic void flush_model(input int c);
    while (rob[c].size() > 0) begin
      inst_t x;
      x = rob[c].pop_back();
      release_regs(x.uop, 1'b0);
    end
    for (int a = 0; a < NUM_AREGS; a++) spec_map[c][a] = cmt_map[c][a];
    for (int q = 0; q < 2; q++) begin
      if (slot_free_at[q][c].size() > 0) n_flush_with_credits_out++;
      slot_free_at[q][c].delete();
      vis_count[q][c] = 0;
      ret_count[q][c] = 0;
      last_num[q][c] = -1;
    end
    next_inum[c] = committed[c];
  endfunction

  // Whether the model lets an entry be selected in cycle cycle - 1, the cycle before the
  // current sample.
  function automatic bit eligible(input int c, input int i);
    inst_t x;
    int prev;
    prev = cycle - 1;
    x = rob[c][i];
    if (hold_prev) return 0;
    if ((x.port == P_NONE) || (x.dsp_cycle > prev - 1) || (x.vis_cycle <= prev)) return 0;
    for (int j = 0; j < i; j++) begin
      if ((x.port != P_GI) && (rob[c][j].port == x.port) && (rob[c][j].vis_cycle > prev)) return 0;
    end
    if ((x.port == P_SI) && x.uop.dec.src_a.valid && !rw_prev[x.uop.psrc_a[0]]) return 0;
    if (((x.port == P_MI) || (x.port == P_AI)) && (cred_prev[slot_port(x.port)][c] == 0)) return 0;
    if ((x.port == P_MI) && lane_op(x.uop.dec.op) && ($signed(safe_prev2[c] - x.uop.dec.inum) < 0))
      return 0;
    if ((x.port == P_GI) && read_op(x.uop.dec.op)) begin
      if (!class_ok_prev[x.uop.dec.cfg.qos_class]) return 0;
      if ((scatter_cmt_cycle[c] == prev) || (scatter_cmt_cycle[c] == prev - 1)) return 0;
      for (int j = 0; j < i; j++) begin
        if (rob[c][j].uop.dec.op inside {OP_SCATTER, OP_QSCATTER, OP_FENCE}) return 0;
      end
    end
    return 1;
  endfunction

  // The cycle in which a uop first shown in cycle v was picked: the last one before v without
  // a hold.
  function automatic int pick_cycle(input int v);
    int s;
    s = v - 1;
    while ((s > 0) && (s < hold_hist.size()) && hold_hist[s]) s--;
    return s;
  endfunction

  // CHECKS AT ISSUE
  task automatic check_selected(input int p, input int c, input int i);
    inst_t x;
    x = rob[c][i];
    if (x.port != p)
      fail($sformatf("ctx %0d inum %0d on port %0d, expected %0d", c, x.uop.dec.inum, p, x.port));
    if (port_uop[p] != port_fields(p, x.uop))
      fail($sformatf("ctx %0d inum %0d payload differs", c, x.uop.dec.inum));
    if (x.dsp_cycle >= cycle - 1)
      fail($sformatf("ctx %0d inum %0d issued too early", c, x.uop.dec.inum));

    // the scatter's source is written
    if ((p == P_SI) && x.uop.dec.src_a.valid && !rw_prev[x.uop.psrc_a[0]] && !hold_hist[cycle-1])
      fail($sformatf("ctx %0d scatter inum %0d source %0d not written", c, x.uop.dec.inum,
                     x.uop.psrc_a[0]));

    // program order of each context's MAC, ALU and store-queue instructions
    if (p != P_GI) begin
      for (int j = 0; j < i; j++) begin
        if ((rob[c][j].port == p) && (rob[c][j].vis_cycle == NEVER))
          fail($sformatf(
               "ctx %0d inum %0d overtook inum %0d on port %0d",
               c,
               x.uop.dec.inum,
               rob[c][j].uop.dec.inum,
               p
               ));
      end
    end

    // lane state, older stores, class room, as seen when it was selected
    if ((p == P_MI) && lane_op(x.uop.dec.op) && ($signed(safe_prev[c] - x.uop.dec.inum) < 0))
      fail($sformatf("ctx %0d inum %0d changed lane state past safe_inum", c, x.uop.dec.inum));
    if ((p == P_GI) && read_op(x.uop.dec.op)) begin
      if (!class_ok_hist[pick_cycle(cycle)][x.uop.dec.cfg.qos_class])
        fail($sformatf("ctx %0d inum %0d issued without class room", c, x.uop.dec.inum));
      for (int j = 0; j < i; j++) begin
        if ((rob[c][j].uop.dec.op inside {OP_SCATTER, OP_QSCATTER, OP_FENCE}) && rob[c][j].uop.dec.queue == Q_STORE)
          fail($sformatf(
               "ctx %0d read inum %0d before store inum %0d committed",
               c,
               x.uop.dec.inum,
               rob[c][j].uop.dec.inum
               ));
      end
    end

    for (int j = 0; j < i; j++) begin
      if ((rob[c][j].port == p) && (rob[c][j].vis_cycle == NEVER)) n_out_of_order++;
    end
  endtask

  task automatic check_cycle();
    int count[3] [NUM_CTX];
    int used [3];
    bit busy;

    // nothing is offered under a hold
    hold_hist.push_back(hold);
    if (hold) begin
      n_hold_cycles++;
      if (port_valid != '0) fail($sformatf("ports %b offer under hold", port_valid));
    end else if (hold_prev && (port_valid != '0)) begin
      n_hold_with_offer++;
    end

    // work conserving, oldest first: what the model allowed in the cycle before
    if (!flush_valid && !flush_prev && !hold && !hold_prev) begin
      for (int p = 0; p < 4; p++) begin
        int oldest_c;
        int oldest_i;
        int oldest_d;
        oldest_c = -1;
        oldest_i = -1;
        oldest_d = NEVER;
        for (int c = 0; c < NUM_CTX; c++) begin
          for (int i = 0; i < rob[c].size(); i++) begin
            if ((rob[c][i].port == p) && eligible(c, i) && (rob[c][i].dsp_cycle < oldest_d)) begin
              oldest_c = c;
              oldest_i = i;
              oldest_d = rob[c][i].dsp_cycle;
            end
          end
        end
        n_idle_checks++;
        if ((oldest_c >= 0) && !port_valid[p])
          fail($sformatf(
               "port %0d idle while ctx %0d inum %0d could issue",
               p,
               oldest_c,
               rob[oldest_c][oldest_i].uop.dec.inum
               ));
        if ((oldest_c >= 0) && port_valid[p] && (find_inst(
                int'(port_uop[p].dec.ctx), port_uop[p].dec.inum
            ) >= 0)) begin
          int vc;
          int vi;
          vc = int'(port_uop[p].dec.ctx);
          vi = find_inst(vc, port_uop[p].dec.inum);
          if ((rob[vc][vi].vis_cycle == NEVER) && ((vc != oldest_c) || (vi != oldest_i)))
            fail($sformatf(
                 "port %0d took ctx %0d inum %0d before older ctx %0d inum %0d",
                 p,
                 vc,
                 port_uop[p].dec.inum,
                 oldest_c,
                 rob[oldest_c][oldest_i].uop.dec.inum
                 ));
        end
      end
    end
    flush_prev = flush_valid;

    // register clears of the dispatch in the cycle before
    if (vrf_clr_valid != clr_expected)
      fail($sformatf("vrf_clr_valid %0d, expected %0d", vrf_clr_valid, clr_expected));
    if (vrf_clr_valid) begin
      for (int k = 0; k < MAX_GROUP_REGS; k++) begin
        if (vrf_clr_mask[k]) written[vrf_clr_preg[k]] = 1'b0;
      end
    end
    if (vrf_clr_valid && clr_expected) begin
      if (vrf_clr_mask != clr_mask_expected) fail("vrf_clr_mask differs");
      for (int k = 0; k < MAX_GROUP_REGS; k++) begin
        if (clr_mask_expected[k] && (vrf_clr_preg[k] != clr_preg_expected[k]))
          fail("vrf_clr_preg differs");
      end
    end
    clr_expected = 1'b0;

    // dispatch
    if (dsp_valid && dsp_ready) begin
      int c;
      c = int'(dsp.dec.ctx);
      if (flush_valid && (flush_ctx == dsp.dec.ctx)) begin
        release_regs(dsp, 1'b0);
      end else begin
        inst_t x;
        x.uop = dsp;
        x.port = port_of(dsp);
        x.dsp_cycle = cycle;
        x.vis_cycle = NEVER;
        x.acc_cycle = NEVER;
        x.done_cycle = NEVER;
        x.wrote = 1'b0;
        rob[c].push_back(x);
        if (dsp.dec.dst.valid) begin
          clr_expected = 1'b1;
          for (int k = 0; k < MAX_GROUP_REGS; k++) begin
            clr_mask_expected[k] = (k < int'(dsp.dec.dst.n));
            clr_preg_expected[k] = dsp.pdst[k];
          end
        end
        if ((dsp.dec.queue == Q_LOAD) && read_op(dsp.dec.op)) begin
          for (int j = 0; j < rob[c].size() - 1; j++) begin
            if (rob[c][j].uop.dec.op inside {OP_SCATTER, OP_QSCATTER, OP_FENCE}) n_read_waits++;
          end
        end
      end
    end

    // issue ports
    for (int p = 0; p < 4; p++) begin
      if (port_valid[p]) begin
        int c;
        int i;
        c = int'(port_uop[p].dec.ctx);
        i = find_inst(c, port_uop[p].dec.inum);
        if (i < 0) begin
          fail($sformatf(
               "port %0d offers unknown or flushed ctx %0d inum %0d", p, c, port_uop[p].dec.inum));
        end else begin
          if (rob[c][i].vis_cycle == NEVER) begin
            rob[c][i].vis_cycle = cycle;
            check_selected(p, c, i);
            if ((p == P_GI) && read_op(rob[c][i].uop.dec.op)) begin
              past_vis[rob[c][i].uop.dec.cfg.qos_class]++;
            end
            if ((p == P_MI) || (p == P_AI)) begin
              int q;
              q = slot_port(p);
              if (slot_free_at[q][c].size() >= CREDIT_FULL[q])
                fail($sformatf("ctx %0d slot of port %0d overfilled", c, p));
              slot_free_at[q][c].push_back(cycle + (($urandom_range(0, 9) == 0) ?
                                                    $urandom_range(20, 80) : $urandom_range(1, 6)));
              vis_count[q][c]++;
              if ((last_num[q][c] >= 0) && (int'(rob[c][i].uop.dec.inum) - last_num[q][c] >= 128))
                n_long_gap[q]++;
              last_num[q][c] = int'(rob[c][i].uop.dec.inum);
            end
          end
          if (port_ready[p] || (p == P_MI) || (p == P_AI)) begin
            if (rob[c][i].acc_cycle != NEVER) fail("issued twice");
            rob[c][i].acc_cycle = cycle;
            n_issued[p]++;
            rob[c][i].done_cycle = cycle + $urandom_range(1, 20);
            if ((p == P_GI) && read_op(rob[c][i].uop.dec.op)) begin
              gq_due.push_back(int'(rob[c][i].uop.dec.cfg.qos_class) * 1000000 + cycle +
                               $urandom_range(1, 40));
            end
          end
        end
      end
    end

    // credits and class room of this cycle, as the next cycle's check sees them
    for (int q = 0; q < 2; q++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        cred_prev[q][c] = CREDIT_FULL[q] - vis_count[q][c] + ret_count[q][c];
        if (cred_prev[q][c] == 0) n_credit_stall++;
        if ((q == 0) ? ai_credit[c] : mi_credit[c]) ret_count[q][c]++;
      end
    end
    class_ok_hist.push_back(class_ok_prev);
    for (int k = 0; k < NUM_CLASSES; k++) begin
      int past;
      past = past_vis[k] - past_gone[k];
      class_ok_prev[k] = (int'(class_free[k]) >= MAX_GATHER_BURSTS * (past + 1));
      if (!class_ok_prev[k] && (past >= 2)) n_class_blocked_past2++;
      class_ok_hist[cycle][k] = class_ok_prev[k];
    end
    if (gq_done_valid) begin
      past_gone[gq_done_class]++;
      n_gq_done++;
    end
    // a read dropped from the port register by a flush leaves the count
    if (flush_valid) begin
      int c;
      c = int'(flush_ctx);
      for (int i = 0; i < rob[c].size(); i++) begin
        if ((rob[c][i].port == P_GI) && read_op(rob[c][i].uop.dec.op) &&
            (rob[c][i].vis_cycle < cycle) && (rob[c][i].acc_cycle == NEVER)) begin
          past_gone[rob[c][i].uop.dec.cfg.qos_class]++;
        end
      end
    end

    // occupancy, room and empty (a slot killed in a flush cycle is not visible, so skip those)
    for (int q = 0; q < 3; q++) begin
      used[q] = 0;
      for (int c = 0; c < NUM_CTX; c++) count[q][c] = 0;
    end
    busy = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int i = 0; i < rob[c].size(); i++) begin
        int q;
        q = (rob[c][i].port == P_GI) ? 0 : (rob[c][i].port == P_SI) ? 1 : 2;
        if ((rob[c][i].port != P_NONE) && (rob[c][i].dsp_cycle < cycle) && (rob[c][i].vis_cycle == NEVER)) begin
          count[q][c]++;
          used[q]++;
          busy = 1'b1;
        end
        if ((rob[c][i].vis_cycle <= cycle) && (rob[c][i].acc_cycle >= cycle)) busy = 1'b1;
      end
    end
    if (!flush_valid && !hold) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (load_room[c] != ((count[0][c] + 4 <= CAP) && (used[0] + 4 <= IQ_DEPTH)))
          fail($sformatf(
               "load_room[%0d] %0d with %0d of %0d entries", c, load_room[c], count[0][c], used[0]
               ));
        if (store_room[c] != ((count[1][c] + 4 <= CAP) && (used[1] + 4 <= IQ_DEPTH)))
          fail($sformatf(
               "store_room[%0d] %0d with %0d of %0d entries", c, store_room[c], count[1][c], used[1]
               ));
        if (arith_room[c] != ((count[2][c] + 4 <= CAP) && (used[2] + 4 <= IQ_DEPTH)))
          fail($sformatf(
               "arith_room[%0d] %0d with %0d of %0d entries", c, arith_room[c], count[2][c], used[2]
               ));
      end
      if (iq_empty == busy) fail($sformatf("iq_empty %0d", iq_empty));
      for (int q = 0; q < 3; q++) begin
        if (used[q] == IQ_DEPTH) n_full++;
      end
      if (dsp_valid && (port_of(dsp) != P_NONE)) begin
        int q;
        q = (port_of(dsp) == P_GI) ? 0 : (port_of(dsp) == P_SI) ? 1 : 2;
        if (dsp_ready != (used[q] < IQ_DEPTH))
          fail($sformatf("dsp_ready %0d with %0d entries", dsp_ready, used[q]));
      end
    end

    // flush
    if (flush_valid) begin
      n_flushes++;
      flush_model(int'(flush_ctx));
    end
  endtask

  // NEXT INPUTS
  task automatic drive_next();
    int c;
    bit flush_now;
    int flush_target;

    safe_prev2 = safe_prev;
    safe_prev = safe_inum;
    cmt_prev = cmt_inum;
    rw_prev = reg_written;
    hold_prev = hold;

    // producers write their registers when they complete
    for (int cc = 0; cc < NUM_CTX; cc++) begin
      for (int i = 0; i < rob[cc].size(); i++) begin
        if (!rob[cc][i].wrote && (rob[cc][i].done_cycle <= cycle)) begin
          rob[cc][i].wrote = 1'b1;
          if (rob[cc][i].uop.dec.dst.valid) begin
            for (int k = 0; k < int'(rob[cc][i].uop.dec.dst.n); k++) begin
              written[rob[cc][i].uop.pdst[k]] = 1'b1;
            end
          end
        end
      end
    end

    // commit one complete head, round robin from a random context
    c = $urandom_range(0, NUM_CTX - 1);
    for (int k = 0; k < NUM_CTX; k++) begin
      int cc;
      cc = (c + k) % NUM_CTX;
      if ((rob[cc].size() > 0) && (rob[cc][0].done_cycle <= cycle)) begin
        inst_t x;
        x = rob[cc].pop_front();
        release_regs(x.uop, 1'b1);
        if (x.uop.dec.op inside {OP_SCATTER, OP_QSCATTER, OP_FENCE}) scatter_cmt_cycle[cc] = cycle;
        committed[cc]++;
        break;
      end
    end

    // a flush now and then (the committed head above is not affected)
    flush_now = !draining && (directed.size() == 0) && ($urandom_range(0, 99) == 0);
    flush_target = $urandom_range(0, NUM_CTX - 1);
    flush_valid <= flush_now;
    flush_ctx   <= CTX_W'(flush_target);

    for (int r = 0; r < NUM_PREGS; r++) reg_written[r] <= written[r];

    // stream slots free entries and return credits, none for a context in its flush cycle
    for (int q = 0; q < 2; q++) begin
      for (int cc = 0; cc < NUM_CTX; cc++) begin
        bit ret;
        ret = 1'b0;
        if ((slot_free_at[q][cc].size() > 0) && (slot_free_at[q][cc][0] <= cycle) &&
            !(flush_now && (flush_target == cc))) begin
          void'(slot_free_at[q][cc].pop_front());
          ret = 1'b1;
        end
        if (q == 0) ai_credit[cc] <= ret;
        else mi_credit[cc] <= ret;
      end
    end

    // ended reads, one report a cycle, squashed ones included
    gq_done_valid <= 1'b0;
    foreach (gq_due[k]) begin
      if (gq_due[k] % 1000000 <= cycle) begin
        gq_done_valid <= 1'b1;
        gq_done_class <= CLASS_W'(gq_due[k] / 1000000);
        gq_due.delete(k);
        break;
      end
    end

    // holds of a few to a hundred cycles
    if (hold_left > 0) begin
      hold_left--;
    end else if (!draining && ($urandom_range(0, 299) == 0)) begin
      hold_left = ($urandom_range(0, 3) == 0) ? $urandom_range(40, 100) : $urandom_range(1, 8);
    end
    hold <= (hold_left > 0);

    // safe_inum: below the oldest load-queue instruction not yet complete
    for (int cc = 0; cc < NUM_CTX; cc++) begin
      int s;
      s = committed[cc] + rob[cc].size();
      for (int i = rob[cc].size() - 1; i >= 0; i--) begin
        if ((rob[cc][i].port == P_GI) && (rob[cc][i].done_cycle > cycle))
          s = int'(rob[cc][i].uop.dec.inum);
      end
      safe_inum[cc] <= INUM_W'(s);
      cmt_inum[cc]  <= INUM_W'(committed[cc]);
    end

    // dispatch register, like the commit unit's: held until taken, dropped with its context
    if (dsp_valid && (dsp_ready || (flush_valid && (dsp.dec.ctx == flush_ctx)))) begin
      dsp_valid <= 1'b0;
    end
    if (!dsp_valid || dsp_ready || (flush_valid && (dsp.dec.ctx == flush_ctx))) begin
      c = (directed.size() > 0) ? 0 : $urandom_range(0, NUM_CTX - 1);
      rob_used = dsp_valid ? 1 : 0;
      for (int cc = 0; cc < NUM_CTX; cc++) rob_used += rob[cc].size();
      if (!draining && (sent < NUM_WORDS) && (rob_used < NUM_ROB) && (free_regs.size() >= 4) &&
          ($urandom_range(
              0, 3
          ) != 0) && !(flush_now && (flush_target == c))) begin
        elk_uop_t u;
        u = make_word(c);
        next_inum[c]++;
        sent++;
        if (u.dec.queue == Q_NONE) begin
          // complete at allocation and never dispatched
          inst_t x;
          x.uop = u;
          x.port = P_NONE;
          x.dsp_cycle = cycle;
          x.vis_cycle = NEVER;
          x.acc_cycle = NEVER;
          x.done_cycle = cycle + 1;
          x.wrote = 1'b0;
          rob[c].push_back(x);
        end else begin
          dsp_valid <= 1'b1;
          dsp <= u;
        end
      end
    end

    // units take uops now and then, class room comes and goes
    if (cycle % 400 == 0) begin
      for (int p = 0; p < 4; p++) ready_odds[p] = $urandom_range(0, 10);
    end
    for (int p = 0; p < 4; p++) port_ready[p] <= ($urandom_range(0, 9) < ready_odds[p]);
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if ($urandom_range(0, 19) == 0) class_free[k] <= CLASS_FREE_W'($urandom_range(0, CLASS_Q_DEPTH));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_cycle();
      drive_next();
      cycle++;
    end
  end

  // MODEL AT RESET
  function automatic void reset_model();
    clr_expected = 1'b0;
    flush_prev   = 1'b0;
    hold_prev    = 1'b0;
    hold_left    = 0;
    gq_due.delete();
    free_regs.delete();
    free_robs.delete();
    for (int r = 0; r < NUM_ROB; r++) free_robs.push_back(r);
    for (int q = 0; q < 2; q++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        slot_free_at[q][c].delete();
        vis_count[q][c] = 0;
        ret_count[q][c] = 0;
        cred_prev[q][c] = CREDIT_FULL[q];
        last_num[q][c] = -1;
      end
    end
    for (int k = 0; k < NUM_CLASSES; k++) begin
      past_vis[k] = 0;
      past_gone[k] = 0;
      class_ok_prev[k] = 1'b0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      rob[c].delete();
      next_inum[c] = 0;
      committed[c] = 0;
      scatter_cmt_cycle[c] = -10;
      for (int a = 0; a < NUM_AREGS; a++) begin
        spec_map[c][a] = c * NUM_AREGS + a;
        cmt_map[c][a]  = c * NUM_AREGS + a;
      end
    end
    for (int r = 0; r < NUM_PREGS; r++) begin
      written[r] = 1'b1;
      rw_prev[r] = 1'b1;
      if (r >= NUM_CTX * NUM_AREGS) free_regs.push_back(r);
    end
  endfunction

  // Reset in the middle of traffic, with a uop offered in the first cycle after it.
  task automatic reset_in_traffic();
    elk_uop_t u;
    rst_n <= 1'b0;
    @(posedge clk);
    reset_model();
    dsp_valid <= 1'b0;
    flush_valid <= 1'b0;
    gq_done_valid <= 1'b0;
    mi_credit <= '0;
    ai_credit <= '0;
    hold <= 1'b0;
    reg_written <= '1;
    cmt_inum <= '0;
    safe_inum <= '0;
    @(posedge clk);
    if (!iq_empty || vrf_clr_valid || (port_valid != '0)) fail("outputs active in reset");
    rst_n <= 1'b1;
    u = make_word(0);
    next_inum[0]++;
    sent++;
    if (u.dec.queue != Q_NONE) begin
      dsp_valid <= 1'b1;
      dsp <= u;
    end else begin
      inst_t x;
      x.uop = u;
      x.port = P_NONE;
      x.dsp_cycle = cycle;
      x.vis_cycle = NEVER;
      x.acc_cycle = NEVER;
      x.done_cycle = cycle + 1;
      x.wrote = 1'b0;
      rob[0].push_back(x);
    end
  endtask

  // MAIN
  initial begin
    bit done;
    errors = 0;
    cycle = 0;
    sent = 0;
    rob_used = 0;
    draining = 1'b0;
    clr_expected = 1'b0;
    flush_prev = 1'b0;
    n_idle_checks = 0;
    reset_done = 1'b0;
    reset_model();
    for (int c = 0; c < NUM_CTX; c++) cap_iq[c] = 8'(CAP);

    // LONG GAPS ON ONE PORT
    // Context 0 starts with 140 MAC words between two ALU words and then 140 ALU words between
    // two MAC words, so the numbers on each port jump by more than the eight bits the ports
    // carry. No flush is drawn while these words are sent, and the last eight MAC words keep
    // the second pair clear of one.
    directed.push_back(P_AI);
    repeat (140) directed.push_back(P_MI);
    repeat (2) directed.push_back(P_AI);
    repeat (140) directed.push_back(P_AI);
    repeat (10) directed.push_back(P_MI);
    for (int q = 0; q < 2; q++) n_long_gap[q] = 0;
    for (int p = 0; p < 4; p++) begin
      n_issued[p]   = 0;
      ready_odds[p] = 7;
    end
    dsp_valid = 1'b0;
    dsp = '0;
    port_ready = '0;
    flush_valid = 1'b0;
    flush_ctx = '0;
    cmt_inum = '0;
    safe_inum = '0;
    safe_prev = '0;
    safe_prev2 = '0;
    gq_done_valid = 1'b0;
    gq_done_class = '0;
    mi_credit = '0;
    ai_credit = '0;
    hold = 1'b0;
    reg_written = '1;
    for (int k = 0; k < NUM_CLASSES; k++) class_free[k] = CLASS_FREE_W'(CLASS_Q_DEPTH);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          if (rob[c].size() > 0)
            $display("ctx %0d head inum %0d port %0d vis %0d acc %0d done %0d; credits %0d %0d",
                     c, rob[c][0].uop.dec.inum, rob[c][0].port, rob[c][0].vis_cycle,
                     rob[c][0].acc_cycle, rob[c][0].done_cycle, cred_prev[0][c], cred_prev[1][c]);
        end
        $display("sent %0d, gq_due %0d, dsp_valid %0d, iq_empty %0d", sent, gq_due.size(), dsp_valid,
                 iq_empty);
        $fatal(1, "FAIL: watchdog after %0d cycles", cycle);
      end
      if (!reset_done && (sent >= NUM_WORDS / 2)) begin
        reset_in_traffic();
        reset_done = 1'b1;
      end
      if (sent >= NUM_WORDS) draining = 1'b1;
      if (draining) begin
        for (int k = 0; k < NUM_CLASSES; k++) class_free[k] <= CLASS_FREE_W'(CLASS_Q_DEPTH);
        done = !dsp_valid && iq_empty && (gq_due.size() == 0);
        for (int c = 0; c < NUM_CTX; c++) begin
          if (rob[c].size() != 0) done = 1'b0;
        end
      end
    end
    repeat (4) @(posedge clk);

    if (!iq_empty) fail("queues not empty at the end");
    $display(
        "issued gi %0d, si %0d, mi %0d, ai %0d; flushes %0d; out of order %0d; reads behind stores %0d",
        n_issued[P_GI], n_issued[P_SI], n_issued[P_MI], n_issued[P_AI], n_flushes, n_out_of_order,
        n_read_waits);
    $display("queue-full cycles %0d", n_full);
    $display("credit-stalled context cycles %0d, flushes with credits out %0d, reads ended %0d",
             n_credit_stall, n_flush_with_credits_out, n_gq_done);
    $display("long gaps on ai %0d, on mi %0d", n_long_gap[0], n_long_gap[1]);
    $display("class blocked with two reads past the check %0d, hold cycles %0d (%0d ended with an offer)",
             n_class_blocked_past2, n_hold_cycles, n_hold_with_offer);
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (past_vis[k] != past_gone[k])
        fail($sformatf("class %0d: %0d reads past the check, %0d ended", k, past_vis[k], past_gone[k]));
    end
    if (n_credit_stall == 0) fail("no context ran out of credits");
    if (n_flush_with_credits_out == 0) fail("no flush met credits out");
    if (n_class_blocked_past2 == 0) fail("no class was blocked by two reads past the check");
    if (n_hold_with_offer == 0) fail("no hold met an offer");
    if (n_long_gap[0] == 0) fail("no ALU instruction came 128 numbers after the one before");
    if (n_long_gap[1] == 0) fail("no MAC instruction came 128 numbers after the one before");
    if (errors == 0) $display("PASS tb_issue");
    else $display("FAIL tb_issue: %0d errors, first ones above", errors);
    $finish;
  end

endmodule
