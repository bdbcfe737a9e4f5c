module tb_valu;

  import elk_pkg::*;
  import valu_ref_pkg::*;

  localparam int unsigned NUM_INSTR = 3000;
  localparam int unsigned STREAM_INSTR = 12;
  localparam int unsigned WATCHDOG = 600_000;
  localparam int unsigned LIVE_MAX = 12;  // live values kept per context
  localparam int unsigned SEED_REGS = 10;  // registers with initial data per context
  localparam int unsigned GROUP_MAX = MAX_GROUP_REGS * GROUPS_PER_REG;
  localparam int unsigned KERNEL_BLOCKS = 2;  // softmax blocks of every context
  localparam int unsigned KERNEL_BEATS = 64;  // lane beats a block and context may take
  localparam int unsigned DRAIN = 0;  // register-file writer index of the gather drain
  localparam int unsigned ALU = 2;  // register-file writer index of the ALU

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic                                                    ai_valid;
  elk_uop_t                                                ai;
  logic          [        NUM_CTX-1:0]                     ai_credit;
  logic                                                    kv_valid;
  elk_vrf_addr_t                                           kv_addr;
  logic                                                    a_valid;
  elk_vrf_addr_t                                           a_addr;
  logic                                                    a_gnt;
  logic                                                    a_rvalid;
  logic          [        GROUP_W-1:0]                     a_rdata;
  logic                                                    b_valid;
  elk_vrf_addr_t                                           b_addr;
  logic                                                    b_gnt;
  logic                                                    b_rvalid;
  logic          [        GROUP_W-1:0]                     b_rdata;
  logic          [      NUM_PREGS-1:0][GROUPS_PER_REG-1:0] written;
  logic          [NUM_VRF_WRITERS-1:0]                     wr_done_valid;
  elk_vrf_addr_t [NUM_VRF_WRITERS-1:0]                     wr_done;
  logic                                                    wr_valid;
  elk_vrf_ewr_t                                            wr;
  logic                                                    wr_ready;
  logic                                                    cpl_valid;
  elk_cpl_t                                                cpl;
  logic                                                    flush_valid;
  logic          [          CTX_W-1:0]                     flush_ctx;
  logic          [        NUM_CTX-1:0][       EPOCH_W-1:0] epoch;
  logic                                                    cnt_busy;
  logic                                                    cnt_wait;

  elk_valu dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ai_valid_i     (ai_valid),
      .ai_i           (ai),
      .ai_credit_o    (ai_credit),
      .kv_valid_i     (kv_valid),
      .kv_addr_i      (kv_addr),
      .a_valid_o      (a_valid),
      .a_addr_o       (a_addr),
      .a_gnt_i        (a_gnt),
      .a_rvalid_i     (a_rvalid),
      .a_rdata_i      (a_rdata),
      .b_valid_o      (b_valid),
      .b_addr_o       (b_addr),
      .b_gnt_i        (b_gnt),
      .b_rvalid_i     (b_rvalid),
      .b_rdata_i      (b_rdata),
      .written_i      (written),
      .wr_done_valid_i(wr_done_valid),
      .wr_done_i      (wr_done),
      .wr_valid_o     (wr_valid),
      .wr_o           (wr),
      .wr_ready_i     (wr_ready),
      .cpl_valid_o    (cpl_valid),
      .cpl_o          (cpl),
      .flush_valid_i  (flush_valid),
      .flush_ctx_i    (flush_ctx),
      .epoch_i        (epoch),
      .cnt_busy_o     (cnt_busy),
      .cnt_wait_o     (cnt_wait)
  );

  // INSTRUCTION RECORDS
  class instr_rec;
    int                    id;
    elk_op_e               op;
    int                    ctx;
    int                    rob;
    int                    n;
    int                    nd;  // destination registers
    int                    vl;
    int                    psrc_a                       [MAX_GROUP_REGS];
    int                    psrc_b                       [MAX_GROUP_REGS];
    int                    nsrc_b;
    int                    pdst                         [MAX_GROUP_REGS];
    word_t                 imm;
    bit      [GROUP_W-1:0] expect_data                  [     GROUP_MAX];
    bit                    written                      [     GROUP_MAX];
    int                    done_cycle;
    bit                    done;
    bit                    killed;
  endclass

  // REGISTER-FILE MODEL
  // Reads are granted by bank in the order MAC KV, ALU A, ALU B. A write in cycle t shows in
  // the written bits from t + 1 and in the bypass in cycle t.
  bit [GROUP_W-1:0] regs[NUM_PREGS][GROUPS_PER_REG];
  bit [GROUP_W-1:0] model_val[NUM_PREGS][GROUPS_PER_REG];
  logic written_q[NUM_PREGS][GROUPS_PER_REG];
  instr_rec owner[NUM_PREGS];
  int readers[NUM_PREGS];
  int filling[NUM_PREGS];  // groups the drain model still writes
  int free_q[$];
  int retire_q[$];
  int live[NUM_CTX][$];
  instr_rec inflight[$];
  int fill_preg[$];
  int fill_group[$];
  int fill_due[$];

  logic gate_w;
  logic [1:0] pipe_a_valid;
  logic [1:0] pipe_b_valid;
  logic [GROUP_W-1:0] pipe_a_data[2];
  logic [GROUP_W-1:0] pipe_b_data[2];
  logic fill_valid;
  elk_vrf_addr_t fill_addr;
  logic wr_kept;
  int epoch_count[NUM_CTX];

  function automatic logic [GRP_W-1:0] bank_of(elk_vrf_addr_t addr);
    return vrf_bank(addr.preg, addr.group);
  endfunction

  assign a_gnt = a_valid && !(kv_valid && bank_of(a_addr) == bank_of(kv_addr));
  assign b_gnt = b_valid && !(kv_valid && bank_of(
      b_addr
  ) == bank_of(
      kv_addr
  )) && !(a_valid && bank_of(
      a_addr
  ) == bank_of(
      b_addr
  ));
  assign wr_ready = gate_w;
  assign a_rvalid = pipe_a_valid[1];
  assign a_rdata = pipe_a_data[1];
  assign b_rvalid = pipe_b_valid[1];
  assign b_rdata = pipe_b_data[1];

  // The register file drops a write of a stale epoch or of a context flushed in this cycle.
  assign wr_kept = wr_valid && wr_ready && wr.epoch == epoch[wr.ctx]
      && !(flush_valid && flush_ctx == wr.ctx);

  always_comb begin
    for (int preg = 0; preg < NUM_PREGS; preg++) begin
      for (int group = 0; group < GROUPS_PER_REG; group++)
      written[preg][group] = written_q[preg][group];
    end
    wr_done_valid        = '0;
    wr_done              = '0;
    wr_done_valid[DRAIN] = fill_valid;
    wr_done[DRAIN]       = fill_addr;
    wr_done_valid[ALU]   = wr_kept;
    wr_done[ALU]         = '{preg: wr.wr.preg, group: wr.wr.group};
  end

  // STATISTICS AND ERRORS
  int errors = 0;
  int cycle = 0;
  int sent_count = 0;
  int done_count = 0;
  int killed_count = 0;
  int dropped_writes = 0;
  int op_count[elk_op_e];
  int grant_pct = 80;
  int kv_pct = 70;
  int late_pct = 15;
  int credits[NUM_CTX];
  bit random_on = 1'b1;
  bit stop_flush = 1'b0;
  bit stream_phase = 1'b0;
  int stream_first = 0;
  int stream_last = 0;
  int stream_first_write = 0;
  int stream_groups = 0;
  int busy_beats = 0;
  int wait_cycles = 0;
  instr_rec directed_q[$];

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  // OPERAND VALUES
  // Extreme operands: signed zeros, subnormals, infinities, NaNs, the ends of the normal
  // range and values around one.
  word_t extremes[] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'h807f_ffff,
      32'h0040_0000,
      32'h7f80_0000,
      32'hff80_0000,
      32'h7fc0_0000,
      32'h7f80_0001,
      32'hffff_ffff,
      32'h7f7f_ffff,
      32'hff7f_ffff,
      32'h7f00_0000,
      32'h0080_0000,
      32'h8080_0000,
      32'h0080_0001,
      32'h0100_0000,
      32'h3f80_0000,
      32'hbf80_0000,
      32'h3f00_0000,
      32'h3f7f_ffff,
      32'h3f80_0001,
      32'h4b00_0000,
      32'hcb00_0001,
      32'h4aff_ffff,
      32'h3f40_0000,
      32'h0000_8000,
      32'h1f80_0000,
      32'h5f80_0000,
      32'h42fe_0000,
      32'hc2fc_0000,
      32'hc2fc_0001,
      32'h4300_0000,
      32'h42ff_ffff,
      32'h00c0_0000,
      32'h80c0_0000,
      32'h00ff_ffff,
      32'h80ff_ffff,
      32'h3f80_8000,
      32'h3f81_8000,
      32'h7f7f_8000,
      32'hbf80_8000
  };

  function automatic word_t random_value(bit exp2_range);
    int  pick;
    real value;
    pick = $urandom_range(99);
    if ($urandom_range(99) < 20) return extremes[$urandom_range(extremes.size()-1)];
    if ($urandom_range(99) < 8) return {$urandom_range(1), 8'($urandom_range(1, 2)), 23'($urandom)};
    if ($urandom_range(99) < 4)
      return {$urandom_range(1), 8'($urandom_range(1, 254)), 7'($urandom), 16'h8000};
    if (exp2_range && pick < 60) begin
      value = (real'($urandom_range(2_000_000)) / 1_000_000.0 - 1.0) * 140.0;
      return valu_ref::round_real(value == 0.0 ? 1.0 : value);
    end
    if (pick < 25) begin
      value = (real'($urandom_range(2_000_000)) / 1_000_000.0 - 1.0) * 200.0;
      return valu_ref::round_real(value == 0.0 ? 0.5 : value);
    end
    if (pick < 40) begin
      value = (real'($urandom_range(2_000_000)) / 1_000_000.0 - 1.0) * 2.0;
      return valu_ref::round_real(value == 0.0 ? -0.25 : value);
    end
    if (pick < 52) begin
      pick = $urandom_range(13);
      unique case (pick)
        0: return 32'h0000_0000;
        1: return 32'h8000_0000;
        2: return 32'h7f80_0000;
        3: return 32'hff80_0000;
        4: return {1'b0, 8'hff, 23'($urandom_range(1, 32'h7f_ffff))};
        5: return {$urandom_range(1), 8'h00, 23'($urandom_range(1, 32'h7f_ffff))};
        6: return {$urandom_range(1), 31'h7f7f_ffff};
        7: return {$urandom_range(1), 31'h0080_0000};
        8: return {$urandom_range(1), 8'($urandom_range(1, 254)), 23'd0};
        9: return {$urandom_range(1), 8'd1, 23'($urandom)};
        10: return {$urandom_range(1), 8'd254, 23'($urandom)};
        11: return {$urandom_range(1), 8'($urandom_range(1, 3)), 23'($urandom)};
        12: return 32'hffc0_0001;
        default: return {$urandom_range(1), 8'($urandom_range(250, 254)), 23'($urandom)};
      endcase
    end
    if (pick < 65) begin
      value = real'($urandom_range(400)) / 2.0 - 100.0;
      return valu_ref::round_real(value == 0.0 ? 1.5 : value);
    end
    if (pick < 75) begin
      return {$urandom_range(1), 8'($urandom_range(148, 152)), 23'($urandom)};
    end
    return $urandom;
  endfunction

  function automatic bit [GROUP_W-1:0] random_group(bit exp2_range);
    bit [GROUP_W-1:0] data;
    for (int e = 0; e < ELEMS; e++) data[32*e+:32] = random_value(exp2_range);
    return data;
  endfunction

  // INSTRUCTION GENERATION
  elk_op_e alu_ops[] = '{
      OP_VADD,
      OP_VMUL,
      OP_VMAX,
      OP_VADDR,
      OP_VMULR,
      OP_VMAXR,
      OP_VADDI,
      OP_VMULI,
      OP_VMAXI,
      OP_EXP2,
      OP_RECIP,
      OP_CEIL,
      OP_VMOV,
      OP_RMAX,
      OP_RSUM,
      OP_CVTFB,
      OP_CVTBF,
      OP_EXP2B,
      OP_RSUMB
  };

  function automatic int pick_vl(elk_op_e op, int n);
    int limit;
    int pick;
    limit = valu_ref::vl_limit(op, n);
    pick  = $urandom_range(9);
    unique case (pick)
      0: return 1;
      1: return limit;
      2: return limit - 1;
      3: return ELEMS;
      4: return ELEMS + 1;
      5: return (ELEMS > 1) ? ELEMS - 1 : 1;
      6: return $urandom_range(1, 8);
      default: return $urandom_range(1, limit);
    endcase
  endfunction

  // The gather drain model writes the late groups of a register in order, one a cycle at most.
  function automatic void schedule_fill(int preg, int group, int due);
    int index;
    index = fill_due.size();
    while (index > 0 && fill_due[index-1] > due) index--;
    fill_preg.insert(index, preg);
    fill_group.insert(index, group);
    fill_due.insert(index, due);
    filling[preg]++;
  endfunction

  // A fresh register holds new random data, as if it had just been gathered. The groups from
  // written_groups on arrive later, the first of them delay cycles from now.
  function automatic int fresh_register(int ctx, bit exp2_range, int written_groups = 4,
                                        int delay = 0);
    int preg;
    preg = free_q.pop_front();
    for (int group = 0; group < GROUPS_PER_REG; group++) begin
      model_val[preg][group] = random_group(exp2_range);
      if (group < written_groups) begin
        regs[preg][group] = model_val[preg][group];
        written_q[preg][group] <= 1'b1;
      end else begin
        written_q[preg][group] <= 1'b0;
        schedule_fill(preg, group, cycle + delay + 3 * (group - written_groups));
      end
    end
    live[ctx].push_back(preg);
    return preg;
  endfunction

  function automatic int random_fresh(int ctx, bit exp2_range);
    if ($urandom_range(99) < late_pct) begin
      return fresh_register(ctx, exp2_range, $urandom_range(3), $urandom_range(5, 200));
    end
    return fresh_register(ctx, exp2_range);
  endfunction

  function automatic void pick_sources(int ctx, int count, bit exp2_range,
                                       output int regs_out[MAX_GROUP_REGS]);
    int choices[$];
    for (int slot = 0; slot < MAX_GROUP_REGS; slot++) regs_out[slot] = 0;
    // A flush can leave a context with fewer live values than the group needs.
    if ($urandom_range(99) < 40 || live[ctx].size() < count) begin
      for (int slot = 0; slot < count; slot++) regs_out[slot] = random_fresh(ctx, exp2_range);
      return;
    end
    choices = live[ctx];
    choices.shuffle();
    // Prefer the newest values half of the time, so consumers chain on producers in flight.
    if ($urandom_range(1) && live[ctx].size() >= count) begin
      choices = live[ctx][live[ctx].size()-count:$];
      choices.shuffle();
    end
    for (int slot = 0; slot < count; slot++) regs_out[slot] = choices[slot];
  endfunction

  function automatic words_t gather_words(input int pregs[MAX_GROUP_REGS], input int count);
    words_t words;
    for (int e = 0; e < MAX_WORDS; e++) words[e] = 0;
    for (int reg_index = 0; reg_index < count; reg_index++) begin
      for (int group = 0; group < GROUPS_PER_REG; group++) begin
        for (int lane = 0; lane < ELEMS; lane++) begin
          words[(reg_index*GROUPS_PER_REG+group)*ELEMS+lane] =
              model_val[pregs[reg_index]][group][32*lane+:32];
        end
      end
    end
    return words;
  endfunction

  int next_id = 0;
  int next_rob = 0;

  function automatic int vector_b_count(elk_op_e op, int n);
    if (op inside {OP_VADD, OP_VMUL, OP_VMAX}) return n;
    if (op inside {OP_VADDR, OP_VMULR, OP_VMAXR, OP_EXP2, OP_EXP2B}) return 1;
    return 0;
  endfunction

  // An instruction on given sources, with its expected results from the reference model and
  // fresh destination registers.
  function automatic instr_rec build_instr(int ctx, elk_op_e op, int n, int vl, word_t imm,
                                           int src_a[MAX_GROUP_REGS], int src_b[MAX_GROUP_REGS],
                                           bit keep_live = 1'b1);
    instr_rec rec;
    words_t   words_a;
    words_t   words_b;
    words_t   dst;
    rec        = new();
    rec.id     = next_id++;
    rec.op     = op;
    rec.ctx    = ctx;
    rec.rob    = next_rob;
    next_rob   = (next_rob + 1) % NUM_ROB;
    rec.n      = n;
    rec.nd     = valu_ref::dest_regs(op, n);
    rec.vl     = vl;
    rec.imm    = imm;
    rec.nsrc_b = vector_b_count(op, n);
    rec.psrc_a = src_a;
    rec.psrc_b = src_b;
    for (int slot = n; slot < MAX_GROUP_REGS; slot++) rec.psrc_a[slot] = rec.psrc_a[0];
    if (rec.nsrc_b == 0) rec.psrc_b[0] = rec.psrc_a[0];
    for (int slot = (rec.nsrc_b == 0) ? 1 : rec.nsrc_b; slot < MAX_GROUP_REGS; slot++) begin
      rec.psrc_b[slot] = rec.psrc_b[0];
    end

    words_a = gather_words(rec.psrc_a, rec.n);
    words_b = gather_words(rec.psrc_b, (rec.nsrc_b == 0) ? 1 : rec.nsrc_b);
    valu_ref::execute(rec.op, rec.vl, rec.n, words_a, words_b, rec.imm, dst);

    for (int slot = 0; slot < MAX_GROUP_REGS; slot++) rec.pdst[slot] = 0;
    for (int reg_index = 0; reg_index < rec.nd; reg_index++) begin
      rec.pdst[reg_index] = free_q.pop_front();
      owner[rec.pdst[reg_index]] = rec;
      for (int group = 0; group < GROUPS_PER_REG; group++) begin
        for (int lane = 0; lane < ELEMS; lane++) begin
          rec.expect_data[reg_index*GROUPS_PER_REG+group][32*lane+:32] =
              dst[(reg_index*GROUPS_PER_REG+group)*ELEMS+lane];
        end
        model_val[rec.pdst[reg_index]][group] = rec.expect_data[reg_index*GROUPS_PER_REG+group];
        written_q[rec.pdst[reg_index]][group] <= 1'b0;
      end
    end
    for (int slot = 0; slot < rec.n; slot++) readers[rec.psrc_a[slot]]++;
    for (int slot = 0; slot < rec.nsrc_b; slot++) readers[rec.psrc_b[slot]]++;
    for (int reg_index = 0; reg_index < rec.nd; reg_index++) begin
      if (keep_live) live[ctx].push_back(rec.pdst[reg_index]);
      else retire_q.push_back(rec.pdst[reg_index]);
    end
    while (live[ctx].size() > LIVE_MAX) retire_q.push_back(live[ctx].pop_front());
    return rec;
  endfunction

  function automatic instr_rec make_instr(int ctx);
    elk_op_e op;
    int      n;
    int      src_a   [MAX_GROUP_REGS];
    int      src_b   [MAX_GROUP_REGS];
    word_t   imm;
    bit      exp2_op;
    op      = alu_ops[$urandom_range(alu_ops.size()-1)];
    n       = $urandom_range(1, MAX_GROUP_REGS);
    exp2_op = op inside {OP_EXP2, OP_EXP2B};
    if (exp2_op) begin
      unique case ($urandom_range(
          4
      ))
        0: imm = 32'h3fb8_aa3b;  // log2(e)
        1: imm = 32'h3f80_0000;
        2: imm = 32'hbf80_0000;
        3: imm = 32'h3e02_93ee;  // log2(e) / sqrt(128)
        default: imm = random_value(1'b0);
      endcase
    end else begin
      imm = random_value(1'b0);
    end
    pick_sources(ctx, n, exp2_op, src_a);
    for (int slot = 0; slot < MAX_GROUP_REGS; slot++) src_b[slot] = src_a[0];
    if (vector_b_count(op, n) != 0) pick_sources(ctx, vector_b_count(op, n), exp2_op, src_b);
    return build_instr(ctx, op, n, pick_vl(op, n), imm, src_a, src_b);
  endfunction

  function automatic elk_uop_t make_uop(instr_rec rec);
    elk_uop_t uop;
    uop            = '0;
    uop.dec.ctx    = CTX_W'(rec.ctx);
    uop.dec.op     = rec.op;
    uop.dec.queue  = Q_ARITH;
    uop.dec.word   = {rec.op, 5'd1, 5'd2, 5'd3, 5'd0, 2'(rec.n - 1), 4'd0, rec.imm};
    uop.dec.cfg.vl = VL_W'(rec.vl);
    uop.dec.src_a  = '{valid: 1'b1, base: 5'd2, n: 3'(rec.n)};
    uop.dec.dst    = '{valid: 1'b1, base: 5'd1, n: 3'(rec.nd)};
    uop.rob        = ROB_W'(rec.rob);
    for (int slot = 0; slot < MAX_GROUP_REGS; slot++) begin
      uop.psrc_a[slot] = PREG_W'(rec.psrc_a[slot]);
      uop.psrc_b[slot] = PREG_W'(rec.psrc_b[slot]);
      uop.pdst[slot]   = PREG_W'(rec.pdst[slot]);
    end
    return uop;
  endfunction

  function automatic void release_sources(instr_rec rec);
    for (int slot = 0; slot < rec.n; slot++) readers[rec.psrc_a[slot]]--;
    for (int slot = 0; slot < rec.nsrc_b; slot++) readers[rec.psrc_b[slot]]--;
    for (int reg_index = 0; reg_index < rec.nd; reg_index++) begin
      if (owner[rec.pdst[reg_index]] == rec) owner[rec.pdst[reg_index]] = null;
    end
  endfunction

  function automatic void kill_instr(instr_rec rec);
    int index[$];
    rec.killed = 1'b1;
    killed_count++;
    release_sources(rec);
    for (int reg_index = 0; reg_index < rec.nd; reg_index++) begin
      index = live[rec.ctx].find_first_index(p) with (p == rec.pdst[reg_index]);
      // A register already retired from the live set is on the retire list once only.
      if (index.size() != 0) begin
        live[rec.ctx].delete(index[0]);
        retire_q.push_back(rec.pdst[reg_index]);
      end
    end
  endfunction

  // MAIN LOOP
  initial begin
    for (int preg = 0; preg < NUM_PREGS; preg++) begin
      readers[preg] = 0;
      filling[preg] = 0;
      owner[preg]   = null;
    end
  end

  task automatic check_model(string name, word_t got, word_t want);
    if (got !== want) fail($sformatf("model %s gave %08h, want %08h", name, got, want));
  endtask

  task automatic model_self_test();
    word_t got;
    // Hand-computed results, among them ties to even, a flushed product, overflow by one
    // unit in the last place and the ends of the tables.
    check_model("1+1", valu_ref::add(32'h3f80_0000, 32'h3f80_0000), 32'h4000_0000);
    check_model("1+2^-24", valu_ref::add(32'h3f80_0000, 32'h3380_0000), 32'h3f80_0000);
    check_model("1+3*2^-24", valu_ref::add(32'h3f80_0000, 32'h3440_0000), 32'h3f80_0002);
    check_model("1.5*2", valu_ref::mul(32'h3fc0_0000, 32'h4000_0000), 32'h4040_0000);
    check_model("min*0.5", valu_ref::mul(32'h0080_0000, 32'h3f00_0000), 32'h0000_0000);
    check_model("max+ulp", valu_ref::add(32'h7f7f_ffff, 32'h7380_0000), 32'h7f80_0000);
    check_model("x-x", valu_ref::add(32'h4049_0fdb, 32'hc049_0fdb), 32'h0000_0000);
    check_model("-0+-0", valu_ref::add(32'h8000_0000, 32'h8000_0000), 32'h8000_0000);
    check_model("0.1*0.1", valu_ref::mul(32'h3dcc_cccd, 32'h3dcc_cccd), 32'h3c23_d70b);
    check_model("0.1+0.2", valu_ref::add(32'h3dcc_cccd, 32'h3e4c_cccd), 32'h3e99_999a);
    check_model("exp2(0)", valu_ref::exp2(32'h0000_0000), 32'h3f80_0000);
    check_model("exp2(1)", valu_ref::exp2(32'h3f80_0000), 32'h4000_0000);
    check_model("exp2(-126)", valu_ref::exp2(32'hc2fc_0000), 32'h0080_0000);
    check_model("recip(2)", valu_ref::recip(32'h4000_0000), 32'h3f00_0000);
    check_model("recip(1)", valu_ref::recip(32'h3f80_0000), 32'h3f80_0000);
    check_model("max(+0,-0)", valu_ref::max(32'h0000_0000, 32'h8000_0000), 32'h0000_0000);
    check_model("ceil(-0.5)", valu_ref::ceil(32'hbf00_0000), 32'h8000_0000);
    check_model("ceil(1.5)", valu_ref::ceil(32'h3fc0_0000), 32'h4000_0000);
    check_model("bf16(1+2^-8)", {16'd0, valu_ref::to_bf16(32'h3f80_8000)}, 32'h3f80);
    check_model("bf16(1+3*2^-8)", {16'd0, valu_ref::to_bf16(32'h3f81_8000)}, 32'h3f82);
`ifndef VERILATOR
    // The model against the simulator's own single-precision arithmetic, for normal results.
    // Verilator computes shortreal as real, so the comparison is left out there.
    for (int trial = 0; trial < 2000; trial++) begin
      word_t    a;
      word_t    b;
      shortreal sum;
      shortreal prod;
      word_t    host;
      a    = {$urandom_range(1), 8'($urandom_range(100, 150)), 23'($urandom)};
      b    = {$urandom_range(1), 8'($urandom_range(100, 150)), 23'($urandom)};
      sum  = $bitstoshortreal(a) + $bitstoshortreal(b);
      prod = $bitstoshortreal(a) * $bitstoshortreal(b);
      host = $shortrealtobits(sum);
      got  = valu_ref::add(a, b);
      if (!valu_ref::is_zero(got) && got !== host) begin
        fail($sformatf("model add %08h %08h gave %08h, host %08h", a, b, got, host));
      end
      host = $shortrealtobits(prod);
      got  = valu_ref::mul(a, b);
      if (!valu_ref::is_zero(got) && got !== host) begin
        fail($sformatf("model mul %08h %08h gave %08h, host %08h", a, b, got, host));
      end
    end
`endif
  endtask

  initial begin
    model_self_test();
    ai_valid     = 1'b0;
    ai           = '0;
    flush_valid  = 1'b0;
    flush_ctx    = '0;
    gate_w       = 1'b0;
    kv_valid     = 1'b0;
    kv_addr      = '0;
    fill_valid   = 1'b0;
    fill_addr    = '0;
    pipe_a_valid = '0;
    pipe_b_valid = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      credits[ctx]     = ALU_SLOT_DEPTH;
      epoch_count[ctx] = 0;
      epoch[ctx]       = '0;
    end

    for (int preg = 0; preg < NUM_PREGS; preg++) begin
      for (int group = 0; group < GROUPS_PER_REG; group++) begin
        regs[preg][group]      = random_group(preg % 3 == 0);
        model_val[preg][group] = regs[preg][group];
        written_q[preg][group] = 1'b1;
      end
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      for (int slot = 0; slot < SEED_REGS; slot++) live[ctx].push_back(ctx * SEED_REGS + slot);
    end
    for (int preg = NUM_CTX * SEED_REGS; preg < NUM_PREGS; preg++) free_q.push_back(preg);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  bit in_reset_check = 1'b0;
  int resets = 0;

  function automatic void complete_fills();
    while (fill_due.size() != 0) begin
      regs[fill_preg[0]][fill_group[0]] = model_val[fill_preg[0]][fill_group[0]];
      filling[fill_preg[0]]--;
      void'(fill_preg.pop_front());
      void'(fill_group.pop_front());
      void'(fill_due.pop_front());
    end
  endfunction

  function automatic void free_retired();
    for (int slot = retire_q.size() - 1; slot >= 0; slot--) begin
      if (readers[retire_q[slot]] == 0 && owner[retire_q[slot]] == null
          && filling[retire_q[slot]] == 0) begin
        free_q.push_back(retire_q[slot]);
        retire_q.delete(slot);
      end
    end
  endfunction

  // Reset in the middle of traffic: every instruction in flight is lost, the issue unit's
  // credits are full again and the register file comes out of reset with every group written.
  task automatic mid_traffic_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    #1;
    in_reset_check = 1'b1;
    resets++;
    for (int slot = inflight.size() - 1; slot >= 0; slot--) begin
      kill_instr(inflight[slot]);
      inflight.delete(slot);
    end
    complete_fills();
    free_retired();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) credits[ctx] = ALU_SLOT_DEPTH;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset_check = 1'b0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int preg = 0; preg < NUM_PREGS; preg++) begin
        for (int group = 0; group < GROUPS_PER_REG; group++) written_q[preg][group] <= 1'b1;
      end
      ai_valid     <= 1'b0;
      pipe_a_valid <= '0;
      pipe_b_valid <= '0;
      flush_valid  <= 1'b0;
      kv_valid     <= 1'b0;
      fill_valid   <= 1'b0;
      if (in_reset_check && (wr_valid || cpl_valid || a_valid || b_valid || ai_credit != '0)) begin
        fail("request or result in reset");
      end
    end else begin
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("FAIL tb_valu (GROUP_W %0d): watchdog, %0d sent, %0d done", GROUP_W, sent_count,
                 done_count);
        $fatal(1, "watchdog");
      end
      step();
    end
  end

  // The MAC's KV read walks the banks of one register group and then moves to another.
  int kv_left = 0;

  task automatic drive_kv();
    if (kv_left == 0 && $urandom_range(99) < kv_pct) begin
      kv_left = $urandom_range(1, 16);
      kv_addr  <= '{preg: PREG_W'($urandom_range(NUM_PREGS - 1)), group: GRP_W'($urandom)};
      kv_valid <= 1'b1;
    end else if (kv_left != 0) begin
      kv_left--;
      kv_addr.group <= kv_addr.group + GRP_W'(1);
      kv_valid <= kv_left != 0;
    end else begin
      kv_valid <= 1'b0;
    end
  endtask

  task automatic check_write();
    instr_rec rec;
    int       index       [$];
    int       group_index;
    if (!wr_kept) begin
      if (wr_valid && wr_ready) dropped_writes++;
      return;
    end
    if (stream_phase) begin
      if (stream_groups++ == 0) stream_first_write = cycle;
      stream_last = cycle;
    end
    rec = owner[wr.wr.preg];
    if (rec == null) begin
      fail($sformatf("write to p%0d.%0d with no producer in flight", wr.wr.preg, wr.wr.group));
    end else if (int'(wr.ctx) != rec.ctx) begin
      fail($sformatf("id %0d written with context %0d", rec.id, wr.ctx));
    end else begin
      index = rec.pdst.find_first_index(p) with (p == wr.wr.preg);
      group_index = index[0] * GROUPS_PER_REG + wr.wr.group;
      if (rec.written[group_index]) begin
        fail($sformatf("id %0d wrote p%0d.%0d twice", rec.id, wr.wr.preg, wr.wr.group));
      end
      rec.written[group_index] = 1'b1;
      if (wr.wr.data !== rec.expect_data[group_index]) begin
        fail($sformatf(
             "id %0d %s vl %0d n %0d group %0d: got %h want %h",
             rec.id,
             rec.op.name(),
             rec.vl,
             rec.n,
             group_index,
             wr.wr.data,
             rec.expect_data[group_index]
             ));
      end
    end
    regs[wr.wr.preg][wr.wr.group] = wr.wr.data;
    written_q[wr.wr.preg][wr.wr.group] <= 1'b1;
  endtask

  task automatic check_completion();
    instr_rec rec;
    int       index[$];
    if (!cpl_valid) return;
    index = inflight.find_first_index(r)
        with (r.ctx == int'(cpl.ctx) && r.rob == int'(cpl.rob) && !r.done && !r.killed);
    if (index.size() == 0) begin
      fail($sformatf("completion of ctx %0d rob %0d not in flight", cpl.ctx, cpl.rob));
      return;
    end
    rec = inflight[index[0]];
    for (int group = 0; group < rec.nd * GROUPS_PER_REG; group++) begin
      if (!rec.written[group]) fail($sformatf("id %0d completed before group %0d", rec.id, group));
    end
    if (cpl.trap != TRAP_NONE) fail("completion with a trap");
    rec.done       = 1'b1;
    rec.done_cycle = cycle;
    done_count++;
    release_sources(rec);
    inflight.delete(index[0]);
  endtask

  int forced_flush = -1;  // context a directed test flushes next cycle

  task automatic step();
    instr_rec rec;
    int       ctx;
    bit       do_flush;
    int       flush_to;

    if ($isunknown({a_valid, b_valid, wr_valid, cpl_valid, ai_credit, cnt_busy, cnt_wait}))
      fail("unknown control output");
    if (a_valid && $isunknown(a_addr)) fail("unknown read address A");
    if (b_valid && $isunknown(b_addr)) fail("unknown read address B");
    if (wr_valid && $isunknown(wr)) fail("unknown write");
    if (a_valid && !a_gnt) fail("read A refused");
    if (b_valid && !b_gnt) fail("read B refused");
    if (a_valid && !written_q[a_addr.preg][a_addr.group]) fail("read A of an unwritten group");
    if (b_valid && !written_q[b_addr.preg][b_addr.group]) fail("read B of an unwritten group");
    busy_beats += cnt_busy;
    wait_cycles += cnt_wait;

    // Reads granted this cycle, then writes, so a read sees the array before the write.
    pipe_a_valid[1] <= pipe_a_valid[0];
    pipe_a_data[1]  <= pipe_a_data[0];
    pipe_b_valid[1] <= pipe_b_valid[0];
    pipe_b_data[1]  <= pipe_b_data[0];
    pipe_a_valid[0] <= a_valid && a_gnt;
    pipe_b_valid[0] <= b_valid && b_gnt;
    if (a_valid && a_gnt) pipe_a_data[0] <= regs[a_addr.preg][a_addr.group];
    if (b_valid && b_gnt) pipe_b_data[0] <= regs[b_addr.preg][b_addr.group];

    if (wr_valid && wr_ready) check_write();
    if (fill_valid) written_q[fill_addr.preg][fill_addr.group] <= 1'b1;
    check_completion();

    // Credits come back one per freed slot entry, never for a context in its flush cycle.
    for (ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (ai_credit[ctx]) begin
        if (flush_valid && int'(flush_ctx) == ctx) fail("credit in the flush cycle");
        credits[ctx]++;
        if (credits[ctx] > ALU_SLOT_DEPTH) fail($sformatf("context %0d has too many credits", ctx));
      end
    end

    if (flush_valid) begin
      credits[flush_ctx] = ALU_SLOT_DEPTH;
      epoch_count[flush_ctx]++;
      for (int slot = inflight.size() - 1; slot >= 0; slot--) begin
        if (inflight[slot].ctx == int'(flush_ctx)) begin
          kill_instr(inflight[slot]);
          inflight.delete(slot);
        end
      end
    end
    for (ctx = 0; ctx < NUM_CTX; ctx++) epoch[ctx] <= EPOCH_W'(epoch_count[ctx]);

    // Registers leave the live set and return to the free pool once nothing reads them.
    free_retired();

    // Next cycle
    gate_w <= $urandom_range(99) < grant_pct;
    drive_kv();

    fill_valid <= 1'b0;
    if (fill_due.size() != 0 && fill_due[0] <= cycle) begin
      regs[fill_preg[0]][fill_group[0]] = model_val[fill_preg[0]][fill_group[0]];
      filling[fill_preg[0]]--;
      fill_valid <= 1'b1;
      fill_addr  <= '{preg: PREG_W'(fill_preg[0]), group: GRP_W'(fill_group[0])};
      void'(fill_preg.pop_front());
      void'(fill_group.pop_front());
      void'(fill_due.pop_front());
    end

    do_flush = 1'b0;
    flush_to = 0;
    if (forced_flush >= 0) begin
      do_flush     = 1'b1;
      flush_to     = forced_flush;
      forced_flush = -1;
    end else if (!stop_flush && random_on && $urandom_range(999) < 5) begin
      do_flush = 1'b1;
      flush_to = $urandom_range(NUM_CTX - 1);
    end
    flush_valid <= do_flush;
    flush_ctx <= CTX_W'(flush_to);

    // The issue unit sends nothing of a context in its flush cycle.
    ai_valid <= 1'b0;
    rec = null;
    if (directed_q.size() != 0) begin
      if (credits[directed_q[0].ctx] > 0 && !(do_flush && flush_to == directed_q[0].ctx)) begin
        rec = directed_q.pop_front();
      end
    end else if (random_on && sent_count + killed_count < NUM_INSTR && $urandom_range(
            99
        ) < 85 && free_q.size() >= 3 * MAX_GROUP_REGS) begin
      ctx = $urandom_range(NUM_CTX - 1);
      if (credits[ctx] > 0 && !(do_flush && flush_to == ctx)) rec = make_instr(ctx);
    end
    if (rec != null) begin
      credits[rec.ctx]--;
      ai_valid <= 1'b1;
      ai       <= make_uop(rec);
      inflight.push_back(rec);
      sent_count++;
      op_count[rec.op]++;
      if (stream_phase && stream_first == 0) stream_first = cycle;
    end
  endtask

  // DIRECTED TESTS
  task automatic wait_idle();
    wait (directed_q.size() == 0 && inflight.size() == 0 && fill_due.size() == 0);
    repeat (30) @(posedge clk);
  endtask

  function automatic int sources1(int preg, output int regs_out[MAX_GROUP_REGS]);
    for (int slot = 0; slot < MAX_GROUP_REGS; slot++) regs_out[slot] = preg;
    return preg;
  endfunction

  // One dependent step at vl 8 on the result of the step before.
  function automatic instr_rec head_step(int ctx, elk_op_e op, int src, int row, word_t imm);
    int src_a[MAX_GROUP_REGS];
    int src_b[MAX_GROUP_REGS];
    void'(sources1(src, src_a));
    void'(sources1(row, src_b));
    return build_instr(ctx, op, 1, 8, imm, src_a, src_b, 1'b0);
  endfunction

  // Seven per-head steps of the online softmax, each on the result of the one before.
  function automatic void head_chain(int ctx, int start, int other, ref instr_rec chain[$]);
    instr_rec rec;
    rec = head_step(ctx, OP_VMULI, start, start, 32'h3e02_93ee);
    chain.push_back(rec);
    rec = head_step(ctx, OP_CEIL, rec.pdst[0], rec.pdst[0], 32'd0);
    chain.push_back(rec);
    rec = head_step(ctx, OP_VMAX, rec.pdst[0], other, 32'd0);
    chain.push_back(rec);
    rec = head_step(ctx, OP_VMULI, rec.pdst[0], rec.pdst[0], 32'hbf80_0000);
    chain.push_back(rec);
    rec = head_step(ctx, OP_VADD, other, rec.pdst[0], 32'd0);
    chain.push_back(rec);
    rec = head_step(ctx, OP_EXP2, rec.pdst[0], rec.pdst[0], 32'd0);
    chain.push_back(rec);
    rec = head_step(ctx, OP_VMUL, other, rec.pdst[0], 32'd0);
    chain.push_back(rec);
  endfunction

  // A two-register VADD whose second vs1 register has its groups from written_groups on late.
  function automatic instr_rec stalled_vadd(int ctx, int written_groups, int delay);
    int src_a[MAX_GROUP_REGS];
    int src_b[MAX_GROUP_REGS];
    for (int slot = 0; slot < MAX_GROUP_REGS; slot++) begin
      src_a[slot] = 0;
      src_b[slot] = 0;
    end
    src_a[0] = (written_groups < 0) ? fresh_register(ctx, 1'b0, 0, delay) :
        fresh_register(ctx, 1'b0);
    src_a[1] = fresh_register(ctx, 1'b0, (written_groups < 0) ? 0 : written_groups, delay);
    src_b[0] = fresh_register(ctx, 1'b0);
    src_b[1] = fresh_register(ctx, 1'b0);
    return build_instr(ctx, OP_VADD, 2, 2 * GROUPS_PER_REG * ELEMS, 32'd0, src_a, src_b, 1'b0);
  endfunction

  function automatic int groups_written(instr_rec rec);
    int count;
    count = 0;
    for (int group = 0; group < GROUP_MAX; group++) count += rec.written[group];
    return count;
  endfunction

  // A context stalled in the middle of an instruction on a late group, while another context
  // runs its dependent per-head steps through.
  task automatic test_stall();
    instr_rec long_rec;
    instr_rec chain        [$];
    int       start;
    int       fill_at;
    int       waits_before;
    long_rec = stalled_vadd(0, 1, 400);
    fill_at  = cycle + 400;
    head_chain(1, fresh_register(1, 1'b0), fresh_register(1, 1'b0), chain);
    waits_before = wait_cycles;
    start = cycle;
    directed_q.push_back(long_rec);
    foreach (chain[step_index]) directed_q.push_back(chain[step_index]);
    wait (chain[chain.size()-1].done);
    $display(
        "stall: seven steps of context 1 in %0d cycles, context 0 wrote %0d of %0d groups",
        cycle - start, groups_written(long_rec), long_rec.nd * GROUPS_PER_REG);
    if (long_rec.done) fail("stalled instruction completed before its late group");
    if (cycle >= fill_at) fail("dependent steps waited for the stalled context");
    if (groups_written(long_rec) == 0) fail("stalled instruction wrote nothing before the stall");
    if (groups_written(long_rec) >= 6) fail("stalled instruction passed its late group");
    if (wait_cycles == waits_before) fail("no wait counted while a slot waited");
    wait_idle();
    if (!long_rec.done) fail("stalled instruction never completed");
  endtask

  // Flush of a context stalled mid-instruction and of one waiting on its first group, then
  // new work on both.
  task automatic test_flush();
    instr_rec mid_rec;
    instr_rec first_rec;
    int       completions;
    mid_rec   = stalled_vadd(0, 2, 300);
    first_rec = stalled_vadd(1, -1, 300);
    directed_q.push_back(mid_rec);
    directed_q.push_back(first_rec);
    // Poll once a cycle, because a wait on a function call need not wake when the fields the
    // function reads change.
    while (groups_written(mid_rec) < 2) @(posedge clk);
    repeat (20) @(posedge clk);
    if (groups_written(first_rec) != 0) fail("waiting instruction wrote before its first group");
    forced_flush = 0;
    repeat (30) @(posedge clk);
    forced_flush = 1;
    completions  = done_count;
    wait (fill_due.size() == 0);
    repeat (100) @(posedge clk);
    if (!mid_rec.killed || !first_rec.killed) fail("flushed instructions not killed");
    if (done_count != completions) fail("completion after the flushes");
    $display("flush: mid-instruction wrote %0d groups, waiting one %0d, %0d stale writes dropped",
             groups_written(mid_rec), groups_written(first_rec), dropped_writes);
    for (int count = 0; count < 4 * ALU_SLOT_DEPTH; count++) begin
      wait (free_q.size() >= 3 * MAX_GROUP_REGS);
      directed_q.push_back(make_instr(count % 2));
      @(posedge clk);
    end
    wait_idle();
  endtask

  // The ALU part of one 32-token softmax block of every context, contexts interleaved.
  task automatic test_kernel();
    instr_rec block       [       NUM_CTX] [$];
    int       m           [       NUM_CTX];
    int       l           [       NUM_CTX];
    int       scores      [MAX_GROUP_REGS];
    int       src_b       [MAX_GROUP_REGS];
    int       vl_scores;
    int       beats_start;
    int       cycle_start;
    int       beats;
    int       longest;
    instr_rec rec;
    instr_rec step_rec;
    vl_scores = MAX_GROUP_REGS * GROUPS_PER_REG * ELEMS;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      while (live[ctx].size() != 0) retire_q.push_back(live[ctx].pop_front());
    end
    repeat (5) @(posedge clk);
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      m[ctx] = fresh_register(ctx, 1'b1);
      l[ctx] = fresh_register(ctx, 1'b0);
    end
    beats_start = busy_beats;
    cycle_start = cycle;
    for (int block_index = 0; block_index < KERNEL_BLOCKS; block_index++) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        for (int slot = 0; slot < MAX_GROUP_REGS; slot++) scores[slot] = fresh_register(ctx, 1'b1);
        void'(sources1(scores[0], src_b));
        rec = build_instr(ctx, OP_RMAX, MAX_GROUP_REGS, vl_scores, 32'd0, scores, src_b, 1'b0);
        block[ctx].push_back(rec);
        rec = head_step(ctx, OP_VMULI, rec.pdst[0], rec.pdst[0], 32'h3e02_93ee);
        block[ctx].push_back(rec);
        rec = head_step(ctx, OP_CEIL, rec.pdst[0], rec.pdst[0], 32'd0);
        block[ctx].push_back(rec);
        rec = head_step(ctx, OP_VMAX, rec.pdst[0], m[ctx], 32'd0);
        block[ctx].push_back(rec);
        m[ctx] = rec.pdst[0];
        rec = head_step(ctx, OP_VMULI, rec.pdst[0], rec.pdst[0], 32'hbf80_0000);
        block[ctx].push_back(rec);
        step_rec = rec;  // -m'
        void'(sources1(step_rec.pdst[0], src_b));
        rec = build_instr(ctx, OP_EXP2B, MAX_GROUP_REGS, vl_scores, 32'h3e02_93ee, scores, src_b,
                          1'b0);
        block[ctx].push_back(rec);
        void'(sources1(rec.pdst[0], src_b));
        scores[0] = rec.pdst[0];
        scores[1] = rec.pdst[1];
        rec = build_instr(ctx, OP_RSUMB, 2, vl_scores, 32'd0, scores, src_b, 1'b0);
        block[ctx].push_back(rec);
        rec = head_step(ctx, OP_VADD, rec.pdst[0], step_rec.pdst[0], 32'd0);
        block[ctx].push_back(rec);
        rec = head_step(ctx, OP_EXP2, rec.pdst[0], rec.pdst[0], 32'd0);
        block[ctx].push_back(rec);
        rec = head_step(ctx, OP_VMUL, l[ctx], rec.pdst[0], 32'd0);
        block[ctx].push_back(rec);
        rec = head_step(ctx, OP_VADD, rec.pdst[0], block[ctx][6].pdst[0], 32'd0);
        block[ctx].push_back(rec);
        l[ctx] = rec.pdst[0];
      end
      longest = 0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++)
      if (block[ctx].size() > longest) longest = block[ctx].size();
      for (int index = 0; index < longest; index++) begin
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          if (index < block[ctx].size()) directed_q.push_back(block[ctx][index]);
        end
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) block[ctx].delete();
      wait (directed_q.size() == 0 && inflight.size() == 0);
      repeat (5) @(posedge clk);
    end
    beats = busy_beats - beats_start;
    $display(
        "kernel: %0d lane beats, %0d cycles, %0d blocks of %0d contexts, %0d a block and context",
        beats, cycle - cycle_start, KERNEL_BLOCKS, NUM_CTX, beats / (KERNEL_BLOCKS * NUM_CTX));
    if (GROUP_W == 512) begin
      if (beats > KERNEL_BEATS * KERNEL_BLOCKS * NUM_CTX) fail("kernel over its lane-beat budget");
    end else begin
      $display("kernel: the lane-beat budget is set for the large build");
    end
    wait_idle();
  endtask

  // Throughput of independent full-length VADDs with every port granted.
  task automatic test_stream();
    int src_a     [  MAX_GROUP_REGS];
    int src_b     [  MAX_GROUP_REGS];
    int stream_src[2*MAX_GROUP_REGS];
    grant_pct = 100;
    kv_pct    = 0;
    repeat (20) @(posedge clk);
    for (int slot = 0; slot < 2 * MAX_GROUP_REGS; slot++)
      stream_src[slot] = fresh_register(0, 1'b0);
    stream_phase = 1'b1;
    for (int count = 0; count < STREAM_INSTR; count++) begin
      wait (free_q.size() >= MAX_GROUP_REGS);
      for (int slot = 0; slot < MAX_GROUP_REGS; slot++) begin
        src_a[slot] = stream_src[slot+$urandom_range(1)*MAX_GROUP_REGS];
        src_b[slot] = stream_src[slot+$urandom_range(1)*MAX_GROUP_REGS];
      end
      directed_q.push_back(build_instr(
                           0,
                           OP_VADD,
                           MAX_GROUP_REGS,
                           MAX_GROUP_REGS * GROUPS_PER_REG * ELEMS,
                           32'd0,
                           src_a,
                           src_b,
                           1'b0
                           ));
    end
    wait (directed_q.size() == 0 && inflight.size() == 0);
    stream_phase = 1'b0;
    $display("stream: %0d groups written in %0d cycles, %0d from the first write", stream_groups,
             stream_last - stream_first, stream_last - stream_first_write + 1);
    if (stream_groups * 10 < (stream_last - stream_first) * 9) begin
      fail("stream throughput below 0.9 groups a cycle");
    end
    grant_pct = 80;
    kv_pct    = 70;
  endtask

  // END OF TEST
  initial begin
    wait (rst_n);
    wait (sent_count + killed_count >= NUM_INSTR / 2);
    mid_traffic_reset();
    wait (sent_count + killed_count >= NUM_INSTR);
    random_on = 1'b0;
    wait_idle();
    $display("random: %0d instructions, %0d completed, %0d flushed or reset, %0d wait cycles",
             sent_count, done_count, killed_count, wait_cycles);
    late_pct = 0;
    test_stall();
    test_flush();
    test_kernel();
    test_stream();
    foreach (op_count[op]) $display("  %-6s %0d", op.name(), op_count[op]);
    $display("instructions %0d, completed %0d, flushed or reset %0d, resets %0d, cycles %0d",
             sent_count, done_count, killed_count, resets, cycle);
    if (errors == 0 && done_count > NUM_INSTR / 2) begin
      $display("PASS tb_valu (GROUP_W %0d)", GROUP_W);
    end else begin
      $display("FAIL tb_valu (GROUP_W %0d): %0d errors", GROUP_W, errors);
    end
    $finish;
  end

endmodule
