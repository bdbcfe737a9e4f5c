// Unit testbench of the vector ALU against the reference model, with a register-file model.
module tb_valu;

  import elk_pkg::*;
  import valu_ref_pkg::*;

  localparam int unsigned NUM_INSTR = 3000;
  localparam int unsigned STREAM_INSTR = 12;
  localparam int unsigned WATCHDOG = 500_000;
  localparam int unsigned LIVE_MAX = 12;  // live values kept per context
  localparam int unsigned SEED_REGS = 10;  // registers with initial data per context
  localparam int unsigned GROUP_MAX = MAX_GROUP_REGS * GROUPS_PER_REG;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic                        ai_valid;
  elk_uop_t                    ai;
  logic                        ai_ready;
  logic                        a_valid;
  elk_vrf_addr_t               a_addr;
  logic                        a_ready;
  logic                        a_rvalid;
  logic          [GROUP_W-1:0] a_rdata;
  logic                        b_valid;
  elk_vrf_addr_t               b_addr;
  logic                        b_ready;
  logic                        b_rvalid;
  logic          [GROUP_W-1:0] b_rdata;
  logic                        wr_valid;
  elk_vrf_wr_t                 wr;
  logic                        wr_ready;
  logic                        cpl_valid;
  elk_cpl_t                    cpl;
  logic                        flush_valid;
  logic          [  CTX_W-1:0] flush_ctx;

  elk_valu dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ai_valid_i   (ai_valid),
      .ai_i         (ai),
      .ai_ready_o   (ai_ready),
      .a_valid_o    (a_valid),
      .a_addr_o     (a_addr),
      .a_ready_i    (a_ready),
      .a_rvalid_i   (a_rvalid),
      .a_rdata_i    (a_rdata),
      .b_valid_o    (b_valid),
      .b_addr_o     (b_addr),
      .b_ready_i    (b_ready),
      .b_rvalid_i   (b_rvalid),
      .b_rdata_i    (b_rdata),
      .wr_valid_o   (wr_valid),
      .wr_o         (wr),
      .wr_ready_i   (wr_ready),
      .cpl_valid_o  (cpl_valid),
      .cpl_o        (cpl),
      .flush_valid_i(flush_valid),
      .flush_ctx_i  (flush_ctx)
  );

  // INSTRUCTION RECORDS
  class instr_rec;
    int                    id;
    elk_op_e               op;
    int                    ctx;
    int                    rob;
    int                    n;
    int                    vl;
    int                    psrc_a     [MAX_GROUP_REGS];
    int                    psrc_b     [MAX_GROUP_REGS];
    int                    nsrc_b;
    int                    pdst       [MAX_GROUP_REGS];
    word_t                 imm;
    bit      [GROUP_W-1:0] expect_data[     GROUP_MAX];
    bit                    written    [     GROUP_MAX];
    bit                    sent;
    bit                    done;
    bit                    killed;
  endclass

  // REGISTER-FILE MODEL
  bit       [GROUP_W-1:0] regs         [NUM_PREGS] [GROUPS_PER_REG];
  bit       [GROUP_W-1:0] model_val    [NUM_PREGS] [GROUPS_PER_REG];
  logic                   written_q    [NUM_PREGS] [GROUPS_PER_REG];
  instr_rec               owner        [NUM_PREGS];
  int                     readers      [NUM_PREGS];
  int                     free_q       [        $];
  int                     retire_q     [        $];
  int                     live         [  NUM_CTX] [             $];
  instr_rec               inflight     [        $];

  logic                   gate_a;
  logic                   gate_b;
  logic                   gate_w;
  logic     [        1:0] pipe_a_valid;
  logic     [        1:0] pipe_b_valid;
  logic     [GROUP_W-1:0] pipe_a_data  [        2];
  logic     [GROUP_W-1:0] pipe_b_data  [        2];

  assign a_ready = a_valid && written_q[a_addr.preg][a_addr.group] && gate_a;
  assign b_ready  = b_valid && written_q[b_addr.preg][b_addr.group] && gate_b
      && !(a_ready && a_addr.group == b_addr.group);
  assign wr_ready = gate_w;
  assign a_rvalid = pipe_a_valid[1];
  assign a_rdata = pipe_a_data[1];
  assign b_rvalid = pipe_b_valid[1];
  assign b_rdata = pipe_b_data[1];

  // STATISTICS AND ERRORS
  int errors = 0;
  int cycle = 0;
  int sent_count = 0;
  int done_count = 0;
  int killed_count = 0;
  int op_count[elk_op_e];
  int grant_pct = 80;
  bit stop_flush = 1'b0;
  bit stream_phase = 1'b0;  // independent full-length VADDs with every port always granted
  int stream_sent = 0;
  int stream_first = 0;
  int stream_last = 0;
  int stream_groups = 0;
  int stream_src[2*MAX_GROUP_REGS];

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
      OP_CVTBF
  };

  function automatic int pick_vl(int n);
    int limit;
    int pick;
    limit = n * GROUPS_PER_REG * ELEMS;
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

  // A fresh register holds new random data, as if it had just been loaded.
  function automatic int fresh_register(int ctx, bit exp2_range);
    int preg;
    preg = free_q.pop_front();
    for (int group = 0; group < GROUPS_PER_REG; group++) begin
      regs[preg][group]      = random_group(exp2_range);
      model_val[preg][group] = regs[preg][group];
      written_q[preg][group] <= 1'b1;
    end
    live[ctx].push_back(preg);
    return preg;
  endfunction

  function automatic void pick_sources(int ctx, int count, bit exp2_range,
                                       output int regs_out[MAX_GROUP_REGS]);
    int choices[$];
    for (int slot = 0; slot < MAX_GROUP_REGS; slot++) regs_out[slot] = 0;
    if (stream_phase) begin
      for (int slot = 0; slot < count; slot++)
      regs_out[slot] = stream_src[slot+$urandom_range(1)*count];
      return;
    end
    // A flush can leave a context with fewer live values than the group needs.
    if ($urandom_range(99) < 40 || live[ctx].size() < count) begin
      for (int slot = 0; slot < count; slot++) regs_out[slot] = fresh_register(ctx, exp2_range);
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

  function automatic instr_rec make_instr(int ctx);
    instr_rec rec;
    words_t   src_a;
    words_t   src_b;
    words_t   dst;
    int       pick_imm;
    rec      = new();
    rec.id   = next_id++;
    rec.op   = stream_phase ? OP_VADD : alu_ops[$urandom_range(alu_ops.size()-1)];
    rec.ctx  = ctx;
    rec.rob  = next_rob;
    next_rob = (next_rob + 1) % NUM_ROB;
    rec.n    = stream_phase ? MAX_GROUP_REGS : $urandom_range(1, MAX_GROUP_REGS);
    rec.vl   = stream_phase ? MAX_GROUP_REGS * GROUPS_PER_REG * ELEMS : pick_vl(rec.n);
    if (rec.op == OP_EXP2) begin
      pick_imm = $urandom_range(4);
      unique case (pick_imm)
        0: rec.imm = 32'h3fb8_aa3b;  // log2(e)
        1: rec.imm = 32'h3f80_0000;
        2: rec.imm = 32'hbf80_0000;
        3: rec.imm = 32'h3e80_0000;
        default: rec.imm = random_value(1'b0);
      endcase
    end else begin
      rec.imm = random_value(1'b0);
    end
    pick_sources(ctx, rec.n, rec.op == OP_EXP2, rec.psrc_a);
    rec.nsrc_b = 0;
    if (rec.op inside {OP_VADD, OP_VMUL, OP_VMAX}) begin
      rec.nsrc_b = rec.n;
    end else if (rec.op inside {OP_VADDR, OP_VMULR, OP_VMAXR, OP_EXP2}) begin
      rec.nsrc_b = 1;
    end
    for (int slot = 0; slot < MAX_GROUP_REGS; slot++) rec.psrc_b[slot] = rec.psrc_a[0];
    if (rec.nsrc_b != 0) pick_sources(ctx, rec.nsrc_b, rec.op == OP_EXP2, rec.psrc_b);
    for (int slot = rec.nsrc_b; slot < MAX_GROUP_REGS; slot++) rec.psrc_b[slot] = rec.psrc_b[0];
    for (int slot = rec.n; slot < MAX_GROUP_REGS; slot++) rec.psrc_a[slot] = rec.psrc_a[0];

    src_a = gather_words(rec.psrc_a, rec.n);
    src_b = gather_words(rec.psrc_b, (rec.nsrc_b == 0) ? 1 : rec.nsrc_b);
    valu_ref::execute(rec.op, rec.vl, rec.n, src_a, src_b, rec.imm, dst);

    for (int slot = 0; slot < MAX_GROUP_REGS; slot++) rec.pdst[slot] = 0;
    for (int reg_index = 0; reg_index < rec.n; reg_index++) begin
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
    for (int reg_index = 0; reg_index < rec.n; reg_index++) begin
      if (stream_phase) retire_q.push_back(rec.pdst[reg_index]);
      else live[ctx].push_back(rec.pdst[reg_index]);
    end
    while (!stream_phase && live[ctx].size() > LIVE_MAX) retire_q.push_back(live[ctx].pop_front());
    return rec;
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
    uop.dec.dst    = '{valid: 1'b1, base: 5'd1, n: 3'(rec.n)};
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
    for (int reg_index = 0; reg_index < rec.n; reg_index++) begin
      if (owner[rec.pdst[reg_index]] == rec) owner[rec.pdst[reg_index]] = null;
    end
  endfunction

  function automatic void kill_instr(instr_rec rec);
    int index[$];
    rec.killed = 1'b1;
    killed_count++;
    release_sources(rec);
    for (int reg_index = 0; reg_index < rec.n; reg_index++) begin
      index = live[rec.ctx].find_first_index(p) with (p == rec.pdst[reg_index]);
      // A register already retired from the live set is on the retire list once only.
      if (index.size() != 0) begin
        live[rec.ctx].delete(index[0]);
        retire_q.push_back(rec.pdst[reg_index]);
      end
    end
  endfunction

  // MAIN LOOP
  instr_rec pending;  // instruction presented on ai
  int       next_flush;

  initial begin
    for (int preg = 0; preg < NUM_PREGS; preg++) begin
      readers[preg] = 0;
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
    gate_a       = 1'b0;
    gate_b       = 1'b0;
    gate_w       = 1'b0;
    pipe_a_valid = '0;
    pipe_b_valid = '0;
    pending      = null;
    next_flush   = 400;

    for (int preg = 0; preg < NUM_PREGS; preg++) begin
      for (int group = 0; group < GROUPS_PER_REG; group++) begin
        regs[preg][group]      = random_group(preg % 3 == 0);
        model_val[preg][group] = regs[preg][group];
      end
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      for (int slot = 0; slot < SEED_REGS; slot++) live[ctx].push_back(ctx * SEED_REGS + slot);
    end
    for (int preg = NUM_CTX * SEED_REGS; preg < NUM_PREGS; preg++) free_q.push_back(preg);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  bit stream_setup = 1'b0;
  bit in_reset_check = 1'b0;
  bit offer_in_reset = 1'b0;
  int resets = 0;

  // Reset in the middle of traffic: every instruction in flight is lost, and one is offered
  // through the reset so that it is taken as soon as the unit can.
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
    if (pending != null) begin
      kill_instr(pending);
      pending = null;
    end
    for (int slot = retire_q.size() - 1; slot >= 0; slot--) begin
      if (readers[retire_q[slot]] == 0 && owner[retire_q[slot]] == null) begin
        free_q.push_back(retire_q[slot]);
        retire_q.delete(slot);
      end
    end
    offer_in_reset = 1'b1;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset_check = 1'b0;
    offer_in_reset = 1'b0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (offer_in_reset && pending == null) pending = make_instr($urandom_range(NUM_CTX - 1));
      ai_valid <= pending != null;
      if (pending != null) ai <= make_uop(pending);
      // The register file comes out of reset with every group written and no read in flight.
      // The destinations of the instruction offered through a reset stay cleared, as issue
      // clears them again when it dispatches after the reset.
      for (int preg = 0; preg < NUM_PREGS; preg++) begin
        for (int group = 0; group < GROUPS_PER_REG; group++) begin
          if (owner[preg] == null) written_q[preg][group] <= 1'b1;
        end
      end
      pipe_a_valid <= '0;
      pipe_b_valid <= '0;
      flush_valid  <= 1'b0;
      if (in_reset_check && ai_valid && ai_ready) fail("instruction taken in reset");
      if (in_reset_check && (wr_valid || cpl_valid || a_valid || b_valid)) begin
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

  task automatic step();
    instr_rec rec;
    int       index       [$];
    int       group_index;
    bit       offer;

    if ($isunknown({ai_ready, a_valid, b_valid, wr_valid, cpl_valid}))
      fail("unknown control output");
    if (a_valid && $isunknown(a_addr)) fail("unknown read address A");
    if (b_valid && $isunknown(b_addr)) fail("unknown read address B");
    if (wr_valid && $isunknown(wr)) fail("unknown write");

    // Reads granted this cycle, then writes, so a read sees the array before the write.
    pipe_a_valid[1] <= pipe_a_valid[0];
    pipe_a_data[1]  <= pipe_a_data[0];
    pipe_b_valid[1] <= pipe_b_valid[0];
    pipe_b_data[1]  <= pipe_b_data[0];
    pipe_a_valid[0] <= a_valid && a_ready;
    pipe_b_valid[0] <= b_valid && b_ready;
    if (a_valid && a_ready) pipe_a_data[0] <= regs[a_addr.preg][a_addr.group];
    if (b_valid && b_ready) pipe_b_data[0] <= regs[b_addr.preg][b_addr.group];

    if (wr_valid && wr_ready) begin
      if (stream_phase) begin
        stream_groups++;
        stream_last = cycle;
      end
      rec = owner[wr.preg];
      if (rec == null) begin
        fail($sformatf("write to p%0d.%0d with no producer in flight", wr.preg, wr.group));
      end else begin
        index = rec.pdst.find_first_index(p) with (p == wr.preg);
        group_index = index[0] * GROUPS_PER_REG + wr.group;
        if (rec.written[group_index]) begin
          fail($sformatf("id %0d wrote p%0d.%0d twice", rec.id, wr.preg, wr.group));
        end
        rec.written[group_index] = 1'b1;
        if (wr.data !== rec.expect_data[group_index]) begin
          fail($sformatf(
               "id %0d %s vl %0d n %0d group %0d: got %h want %h",
               rec.id,
               rec.op.name(),
               rec.vl,
               rec.n,
               group_index,
               wr.data,
               rec.expect_data[group_index]
               ));
        end
      end
      regs[wr.preg][wr.group] = wr.data;
      written_q[wr.preg][wr.group] <= 1'b1;
    end

    if (cpl_valid) begin
      index = inflight.find_first_index(r)
          with (r.ctx == int'(cpl.ctx) && r.rob == int'(cpl.rob) && !r.done && !r.killed);
      if (index.size() == 0) begin
        fail($sformatf("completion of ctx %0d rob %0d not in flight", cpl.ctx, cpl.rob));
      end else begin
        rec = inflight[index[0]];
        for (int group = 0; group < rec.n * GROUPS_PER_REG; group++) begin
          if (!rec.written[group])
            fail($sformatf("id %0d completed before group %0d", rec.id, group));
        end
        if (cpl.trap != TRAP_NONE) fail("completion with a trap");
        rec.done = 1'b1;
        done_count++;
        release_sources(rec);
        inflight.delete(index[0]);
      end
    end

    if (ai_valid && ai_ready) begin
      if (stream_phase && stream_sent++ == 0) stream_first = cycle;
      pending.sent = 1'b1;
      inflight.push_back(pending);
      sent_count++;
      op_count[pending.op]++;
      pending = null;
    end

    if (flush_valid) begin
      for (int slot = inflight.size() - 1; slot >= 0; slot--) begin
        if (inflight[slot].ctx == int'(flush_ctx)) begin
          kill_instr(inflight[slot]);
          inflight.delete(slot);
        end
      end
      if (pending != null && pending.ctx == int'(flush_ctx)) begin
        kill_instr(pending);
        pending = null;
      end
    end

    // Registers leave the live set and return to the free pool once nothing reads them.
    for (int slot = retire_q.size() - 1; slot >= 0; slot--) begin
      if (readers[retire_q[slot]] == 0 && owner[retire_q[slot]] == null) begin
        free_q.push_back(retire_q[slot]);
        retire_q.delete(slot);
      end
    end

    if (stream_setup && !stream_phase) begin
      for (int slot = 0; slot < 2 * MAX_GROUP_REGS; slot++) begin
        stream_src[slot] = fresh_register(0, 1'b0);
      end
      stream_phase = 1'b1;
    end

    // Next cycle
    gate_a <= $urandom_range(99) < grant_pct;
    gate_b <= $urandom_range(99) < grant_pct;
    gate_w <= $urandom_range(99) < grant_pct;

    flush_valid <= 1'b0;
    if (!stop_flush && cycle >= next_flush) begin
      flush_valid <= 1'b1;
      flush_ctx   <= CTX_W'($urandom_range(NUM_CTX - 1));
      next_flush = cycle + $urandom_range(150, 600);
    end

    offer = $urandom_range(99) < 85;
    if (stream_phase) offer = stream_sent < STREAM_INSTR;
    else offer = offer && sent_count + killed_count < NUM_INSTR;
    if (pending == null && offer && free_q.size() >= (stream_phase ? 1 : 3) * MAX_GROUP_REGS) begin
      pending = make_instr($urandom_range(NUM_CTX - 1));
    end
    ai_valid <= pending != null;
    if (pending != null) ai <= make_uop(pending);
  endtask

  // END OF TEST
  initial begin
    wait (rst_n);
    wait (sent_count + killed_count >= NUM_INSTR / 2);
    mid_traffic_reset();
    wait (sent_count + killed_count >= NUM_INSTR && pending == null);
    stop_flush = 1'b1;
    wait (inflight.size() == 0);
    repeat (50) @(posedge clk);

    // Throughput of independent instructions with no port stalls.
    grant_pct    = 100;
    stream_setup = 1'b1;
    wait (stream_phase);
    wait (stream_sent >= STREAM_INSTR && pending == null);
    wait (inflight.size() == 0);
    repeat (20) @(posedge clk);
    $display("stream: %0d groups written in %0d cycles", stream_groups, stream_last - stream_first);
    if (stream_groups * 10 < (stream_last - stream_first) * 9) begin
      fail("stream throughput below 0.9 groups a cycle");
    end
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
