`timescale 1ns / 1ps

module tb_mac;

  import elk_pkg::*;

  localparam int unsigned GB = GROUP_BYTES;
  localparam int unsigned RB = REG_BYTES;
  localparam int unsigned WATCHDOG = 200_000;
  localparam int unsigned QUERY_SLICES = 2048 / RB;
  localparam int unsigned ACC_SLICES = 4096 / RB;
  localparam int unsigned SRC_FIRST = 0;
  localparam int unsigned SRC_COUNT = NUM_PREGS / 2;
  localparam int unsigned DST_FIRST = NUM_PREGS / 2;
  localparam int unsigned DST_COUNT = NUM_PREGS / 2;

  typedef enum int {
    MODE_NORMAL,
    MODE_WIDE,
    MODE_SPECIAL,
    MODE_CANCEL,
    MODE_TINY
  } data_mode_e;

  // REFERENCE MODEL
  // Arithmetic goes through doubles, which hold every exact sum and product of these formats to
  // within one rounding, then is rounded to FP32 with an unbounded exponent and flushed.
  class mac_model;

    bit [15:0] query[NUM_CTX][8][128];
    bit [31:0] acc  [NUM_CTX][8][128];

    static function bit [31:0] round_f32(real r);
      bit [63:0] b;
      bit [52:0] sig;
      bit [24:0] kept;
      bit [28:0] rest;
      int        e;
      if (r == 0.0) return 32'd0;
      b    = $realtobits(r);
      sig  = {1'b1, b[51:0]};
      e    = int'(b[62:52]) - 1023;
      kept = {1'b0, sig[52:29]};
      rest = sig[28:0];
      if (rest > 29'h1000_0000 || (rest == 29'h1000_0000 && kept[0])) kept = kept + 1;
      if (kept[24]) begin
        kept = kept >> 1;
        e    = e + 1;
      end
      if (e < -126) return {b[63], 31'd0};
      if (e > 127) return {b[63], 8'hff, 23'd0};
      return {b[63], 8'(e + 127), kept[22:0]};
    endfunction

    static function real to_real(bit [31:0] a);
      bit [63:0] b;
      if (a[30:23] == 0) return 0.0;
      b = {a[31], 11'(int'(a[30:23]) - 127 + 1023), a[22:0], 29'd0};
      return $bitstoreal(b);
    endfunction

    static function bit is_nan(bit [31:0] a);
      return a[30:23] == 8'hff && a[22:0] != 0;
    endfunction

    static function bit is_inf(bit [31:0] a);
      return a[30:23] == 8'hff && a[22:0] == 0;
    endfunction

    static function bit is_zero(bit [31:0] a);
      return a[30:23] == 0;
    endfunction

    static function bit [31:0] add(bit [31:0] a, bit [31:0] b);
      real r;
      if (is_nan(a) || is_nan(b)) return 32'h7fc0_0000;
      if (is_inf(a) && is_inf(b)) return (a[31] == b[31]) ? a : 32'h7fc0_0000;
      if (is_inf(a)) return a;
      if (is_inf(b)) return b;
      if (is_zero(a) && is_zero(b)) return {a[31] & b[31], 31'd0};
      if (is_zero(a)) return b;
      if (is_zero(b)) return a;
      r = to_real(a) + to_real(b);
      if (r == 0.0) return 32'd0;
      return round_f32(r);
    endfunction

    static function bit [31:0] mul(bit [31:0] a, bit [31:0] b);
      bit s;
      s = a[31] ^ b[31];
      if (is_nan(a) || is_nan(b)) return 32'h7fc0_0000;
      if ((is_inf(a) && is_zero(b)) || (is_inf(b) && is_zero(a))) return 32'h7fc0_0000;
      if (is_inf(a) || is_inf(b)) return {s, 8'hff, 23'd0};
      if (is_zero(a) || is_zero(b)) return {s, 31'd0};
      return round_f32(to_real(a) * to_real(b));
    endfunction

    // KV element as BF16
    static function bit [15:0] kv_elem(ref byte unsigned bytes[$], input int index,
                                       input elk_kv_fmt_e fmt);
      bit  [7:0] v;
      real       r;
      int        e;
      int        m;
      if (fmt == KV_BF16) return {bytes[2*index+1], bytes[2*index]};
      v = bytes[index];
      if (fmt == KV_INT8) begin
        if (v == 0) return 16'h0000;
        r = real'($signed(v));
        return round_f32(r) >> 16;
      end
      e = v[6:3];
      m = v[2:0];
      if (e == 15 && m == 7) return 16'h7fc0;
      if (e == 0 && m == 0) return {v[7], 15'd0};
      if (e == 0) r = m / 8.0 * (2.0 ** -6);
      else r = (1.0 + m / 8.0) * (2.0 ** (e - 7));
      if (v[7]) r = -r;
      return round_f32(r) >> 16;
    endfunction

    // Block-aligned group sum
    static function bit [31:0] group_sum(bit [15:0] q[$], bit [15:0] k[$]);
      longint sum;
      int     xs  [$];
      longint ms  [$];
      bit     ss  [$];
      int     big;
      for (int i = 0; i < q.size(); i++) begin
        if (q[i][14:7] == 8'hff || k[i][14:7] == 8'hff) return 32'h7fc0_0000;
      end
      for (int i = 0; i < q.size(); i++) begin
        if (q[i][14:7] != 0 && k[i][14:7] != 0) begin
          xs.push_back(int'(q[i][14:7]) + int'(k[i][14:7]) - 268);
          ms.push_back(longint'({1'b1, q[i][6:0]}) * longint'({1'b1, k[i][6:0]}));
          ss.push_back(q[i][15] ^ k[i][15]);
        end
      end
      if (xs.size() == 0) return 32'd0;
      big = xs[0];
      foreach (xs[i]) if (xs[i] > big) big = xs[i];
      sum = 0;
      foreach (xs[i]) begin
        longint aligned;
        int     shift;
        shift   = big - xs[i];
        aligned = (shift >= 40) ? 0 : ((ms[i] << 14) >> shift);
        sum     = ss[i] ? sum - aligned : sum + aligned;
      end
      if (sum == 0) return 32'd0;
      return round_f32(real'(sum) * (2.0 ** (big - 14)));
    endfunction

    // Group sums of a token added in pairs, level by level, in group order
    static function bit [31:0] tree_sum(bit [31:0] parts[$]);
      bit [31:0] level[$];
      level = parts;
      while (level.size() > 1) begin
        bit [31:0] next[$];
        for (int i = 0; i < level.size(); i += 2) next.push_back(add(level[i], level[i+1]));
        level = next;
      end
      return level[0];
    endfunction

    function void qload(int ctx, int slice, ref byte unsigned bytes[$]);
      for (int i = 0; i < bytes.size() / 2; i++) begin
        int e;
        e = slice * RB / 2 + i;
        query[ctx][e/128][e%128] = {bytes[2*i+1], bytes[2*i]};
      end
    endfunction

    function void accclr(int ctx);
      for (int h = 0; h < 8; h++) for (int d = 0; d < 128; d++) acc[ctx][h][d] = 32'd0;
    endfunction

    // Scores as register bytes
    // An empty mask list leaves every score as it is.
    function void qk(int ctx, elk_kv_fmt_e fmt, ref byte unsigned kbytes[$], input int ntok,
                     ref bit [15:0] kscale[$], ref bit [7:0] mask[$], ref byte unsigned result[$]);
      int esize;
      int elems;
      result.delete();
      esize = (fmt == KV_BF16) ? 2 : 1;
      elems = GB / esize;
      for (int i = 0; i < RB; i++) result.push_back(8'd0);
      for (int j = 0; j < ntok; j++) begin
        for (int h = 0; h < 8; h++) begin
          bit [31:0] token;
          bit [31:0] parts [$];
          for (int g = 0; g < 128 / elems; g++) begin
            bit [15:0] qv[$];
            bit [15:0] kv[$];
            for (int i = 0; i < elems; i++) begin
              int d;
              d = g * elems + i;
              qv.push_back(query[ctx][h][d]);
              kv.push_back(kv_elem(kbytes, j * 128 + d, fmt));
            end
            parts.push_back(group_sum(qv, kv));
          end
          token = tree_sum(parts);
          if (fmt == KV_INT8) token = mul(token, {kscale[j], 16'd0});
          if (mask.size() > 0 && !mask[j][h]) token = 32'hff80_0000;
          for (int b = 0; b < 4; b++) result[(j*8+h)*4+b] = token[8*b+:8];
        end
      end
    endfunction

    function void pv(int ctx, elk_kv_fmt_e fmt, ref byte unsigned vbytes[$], input int ntok,
                     ref bit [15:0] prob[$], ref bit [15:0] vscale[$]);
      for (int j = 0; j < ntok; j++) begin
        for (int h = 0; h < 8; h++) begin
          bit [31:0] p;
          p = {prob[j*8+h], 16'd0};
          if (fmt == KV_INT8) p = mul(p, {vscale[j], 16'd0});
          for (int d = 0; d < 128; d++) begin
            acc[ctx][h][d] =
                add(acc[ctx][h][d], mul(p, {kv_elem(vbytes, j * 128 + d, fmt), 16'd0}));
          end
        end
      end
    endfunction

    function void rescale(int ctx, bit [31:0] factor[8]);
      for (int h = 0; h < 8; h++) begin
        int  k;
        real r;
        if (is_nan(factor[h])) k = 0;
        else if (is_inf(factor[h])) k = factor[h][31] ? -255 : 255;
        else begin
          r = to_real(factor[h]);
          if (r >= 256.0) k = 255;
          else if (r <= -256.0) k = -255;
          else k = int'($rtoi(r));
        end
        for (int d = 0; d < 128; d++) begin
          bit [31:0] a;
          int e;
          a = acc[ctx][h][d];
          if (a[30:23] == 0 || a[30:23] == 8'hff) continue;
          e = int'(a[30:23]) + k;
          if (e <= 0) acc[ctx][h][d] = {a[31], 31'd0};
          else if (e >= 255) acc[ctx][h][d] = {a[31], 8'hff, 23'd0};
          else acc[ctx][h][d] = {a[31], 8'(e), a[22:0]};
        end
      end
    endfunction

    function void accrd(int ctx, int slice, int nreg, ref byte unsigned result[$]);
      result.delete();
      for (int i = 0; i < nreg * RB / 4; i++) begin
        int e;
        e = slice * RB / 4 + i;
        for (int b = 0; b < 4; b++) result.push_back(acc[ctx][e/128][e%128][8*b+:8]);
      end
    endfunction

  endclass

  // INSTRUCTION RECORD
  class mac_inst;
    int           id;
    int           ctx;
    int           rob;
    elk_op_e      op;
    elk_kv_fmt_e  fmt;
    int           nreg;
    int           ndst;
    int           dst         [4];
    int           regs        [$];  // every register it holds
    byte unsigned expect_bytes[$];
    bit           check;
    bit           killed;
    longint       kill_cycle;
    longint       sent_cycle;
    longint       done_cycle;
    bit           done;
    int           written;
    longint       macs;
  endclass

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                                                    mi_valid;
  elk_uop_t                                                mi;
  logic          [               NUM_CTX-1:0]              mi_credit;
  logic          [             NUM_PREGS-1:0][        3:0] written;
  logic          [       NUM_VRF_WRITERS-1:0]              wr_done_valid;
  elk_vrf_addr_t [       NUM_VRF_WRITERS-1:0]              wr_done;
  logic                                                    kv_valid;
  elk_vrf_addr_t                                           kv_addr;
  logic                                                    kv_gnt;
  logic                                                    kv_rvalid;
  logic          [               GROUP_W-1:0]              kv_rdata;
  logic                                                    aux_valid;
  elk_vrf_addr_t                                           aux_addr;
  logic                                                    aux_gnt;
  logic                                                    aux_rvalid;
  logic          [               GROUP_W-1:0]              aux_rdata;
  logic                                                    wr_valid;
  elk_vrf_ewr_t                                            wr;
  logic                                                    wr_ready;
  logic                                                    cpl_valid;
  elk_cpl_t                                                cpl;
  logic                                                    flush_valid;
  logic          [                 CTX_W-1:0]              flush_ctx;
  logic          [               NUM_CTX-1:0][EPOCH_W-1:0] epoch;
  logic          [       NUM_LANE_GROUPS-1:0]              lane_req;
  logic          [       NUM_LANE_GROUPS-1:0]              lane_en;
  logic          [$clog2(NUM_LANES*32+1)-1:0]              cnt_macs;
  logic                                                    cnt_busy;
  logic                                                    cnt_wait;
  logic                                                    cnt_kv_conflict;

  elk_mac dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .mi_valid_i       (mi_valid),
      .mi_i             (mi),
      .mi_credit_o      (mi_credit),
      .written_i        (written),
      .wr_done_valid_i  (wr_done_valid),
      .wr_done_i        (wr_done),
      .kv_valid_o       (kv_valid),
      .kv_addr_o        (kv_addr),
      .kv_gnt_i         (kv_gnt),
      .kv_rvalid_i      (kv_rvalid),
      .kv_rdata_i       (kv_rdata),
      .aux_valid_o      (aux_valid),
      .aux_addr_o       (aux_addr),
      .aux_gnt_i        (aux_gnt),
      .aux_rvalid_i     (aux_rvalid),
      .aux_rdata_i      (aux_rdata),
      .wr_valid_o       (wr_valid),
      .wr_o             (wr),
      .wr_ready_i       (wr_ready),
      .cpl_valid_o      (cpl_valid),
      .cpl_o            (cpl),
      .flush_valid_i    (flush_valid),
      .flush_ctx_i      (flush_ctx),
      .epoch_i          (epoch),
      .lane_grp_req_o   (lane_req),
      .lane_grp_en_i    (lane_en),
      .cnt_macs_o       (cnt_macs),
      .cnt_busy_o       (cnt_busy),
      .cnt_wait_o       (cnt_wait),
      .cnt_kv_conflict_o(cnt_kv_conflict)
  );

  // POWER CONTROLLER MODEL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_en <= '0;
    else lane_en <= lane_req;
  end

  // REGISTER FILE MODEL
  // The KV read is never refused, as the register file's fixed priority gives. Written bits are
  // set by the drain model (writer 0) and by accepted MAC writes (writer 1), and cleared when a
  // register is handed to a new producer.
  typedef struct {
    int               preg;
    int               group;
    bit [GROUP_W-1:0] data;
    longint           due;
  } late_write_t;

  logic        [   GROUP_W-1:0]              rf                [NUM_PREGS] [4];
  int                                        aux_pct = 100;
  int                                        wr_pct = 100;
  logic                                      aux_coin;
  logic                                      wr_coin;
  logic        [VRF_RD_LAT-1:0]              kv_pipe_valid;
  logic        [VRF_RD_LAT-1:0][GROUP_W-1:0] kv_pipe_data;
  logic        [VRF_RD_LAT-1:0]              aux_pipe_valid;
  logic        [VRF_RD_LAT-1:0][GROUP_W-1:0] aux_pipe_data;
  late_write_t                               late_q            [        $];
  late_write_t                               drain_now;
  bit                                        drain_busy = 1'b0;

  always @(negedge clk) begin
    aux_coin <= $urandom_range(99) < aux_pct;
    wr_coin  <= $urandom_range(99) < wr_pct;
  end

  assign kv_gnt           = kv_valid && rst_n;
  assign aux_gnt          = aux_valid && aux_coin && rst_n;
  assign wr_ready         = wr_coin && rst_n;
  assign kv_rvalid        = kv_pipe_valid[VRF_RD_LAT-1];
  assign kv_rdata         = kv_pipe_data[VRF_RD_LAT-1];
  assign aux_rvalid       = aux_pipe_valid[VRF_RD_LAT-1];
  assign aux_rdata        = aux_pipe_data[VRF_RD_LAT-1];
  assign wr_done_valid[2] = 1'b0;
  assign wr_done[2]       = '0;

  function automatic bit stale_write();
    return wr.epoch != epoch[wr.ctx] || (flush_valid && flush_ctx == wr.ctx);
  endfunction

  assign wr_done_valid[1] = wr_valid && wr_ready && !stale_write();
  assign wr_done[1] = '{preg: wr.wr.preg, group: wr.wr.group};

  // Written bits set or cleared by the test are applied at the next falling edge, away from the
  // rising edge at which the MAC array samples them.
  typedef struct {
    int preg;
    int group;
    bit value;
  } bit_op_t;

  bit_op_t bit_q[$];

  // Drain model: one due group a cycle, chosen at random among the due ones.
  always @(negedge clk) begin
    int due[$];
    foreach (bit_q[i]) written[bit_q[i].preg][bit_q[i].group] = bit_q[i].value;
    bit_q.delete();
    wr_done_valid[0] <= 1'b0;
    drain_busy = 1'b0;
    due.delete();
    foreach (late_q[i]) if (late_q[i].due <= cycle) due.push_back(i);
    if (rst_n && due.size() > 0) begin
      int k;
      k = due[$urandom_range(due.size()-1)];
      drain_now = late_q[k];
      late_q.delete(k);
      drain_busy = 1'b1;
      wr_done_valid[0] <= 1'b1;
      wr_done[0] <= '{preg: PREG_W'(drain_now.preg), group: GRP_W'(drain_now.group)};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kv_pipe_valid  <= '0;
      aux_pipe_valid <= '0;
    end else begin
      if (kv_valid && kv_gnt && !written[kv_addr.preg][kv_addr.group]) begin
        fail($sformatf("KV read of unwritten p%0d.%0d", kv_addr.preg, kv_addr.group));
      end
      if (aux_valid && aux_gnt && !written[aux_addr.preg][aux_addr.group]) begin
        fail($sformatf("auxiliary read of unwritten p%0d.%0d", aux_addr.preg, aux_addr.group));
      end
      kv_pipe_valid  <= {kv_pipe_valid[VRF_RD_LAT-2:0], kv_gnt};
      kv_pipe_data   <= {kv_pipe_data[VRF_RD_LAT-2:0], rf[kv_addr.preg][kv_addr.group]};
      aux_pipe_valid <= {aux_pipe_valid[VRF_RD_LAT-2:0], aux_gnt};
      aux_pipe_data  <= {aux_pipe_data[VRF_RD_LAT-2:0], rf[aux_addr.preg][aux_addr.group]};
      if (wr_done_valid[0]) begin
        rf[drain_now.preg][drain_now.group] = drain_now.data;
        written[drain_now.preg][drain_now.group] <= 1'b1;
      end
      if (wr_done_valid[1]) written[wr.wr.preg][wr.wr.group] <= 1'b1;
    end
  end

  // FLUSH EPOCHS AND ISSUE CREDITS
  int credits[NUM_CTX];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= '0;
      foreach (credits[c]) credits[c] = MAC_SLOT_DEPTH;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (flush_valid && int'(flush_ctx) == c) begin
          epoch[c] <= epoch[c] + 1'b1;
          if (mi_credit[c]) fail($sformatf("credit of context %0d in its flush cycle", c));
          credits[c] = MAC_SLOT_DEPTH;
        end else if (mi_credit[c]) begin
          credits[c]++;
          if (credits[c] > MAC_SLOT_DEPTH) fail($sformatf("context %0d over its credits", c));
        end
      end
    end
  end

  // SCOREBOARD STATE
  mac_model model = new();
  mac_inst  by_rob             [int];
  mac_inst  owner              [int];  // destination register to its instruction
  int       reg_busy           [NUM_PREGS];
  int       errors = 0;
  int       shown = 0;
  longint   macs_expected = 0;
  longint   macs_counted = 0;
  longint   last_cpl_cycle = 0;
  int       sent = 0;
  int       completed = 0;
  int       next_id = 0;
  int       next_rob = 0;
  int       src_ptr = 0;
  int       dst_ptr = 0;
  bit       ctx_dead           [  NUM_CTX];
  longint   kv_grants = 0;
  longint   last_en_cycle = 0;
  int       seen_nan = 0;
  int       seen_inf = 0;
  int       seen_zero = 0;
  int       seen_tiny = 0;
  int       killed_count = 0;
  longint   wait_cycles = 0;
  int       stale_writes = 0;
  int       reg_ctx            [NUM_PREGS];

  function automatic void fail(string msg);
    errors++;
    if (shown < 20) begin
      shown++;
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  // Writes, completions and MAC counts
  always @(posedge clk) begin
    if (rst_n) begin
      macs_counted += cnt_macs;
      if (cnt_kv_conflict) fail("KV conflict counted");
      if (cnt_wait) wait_cycles++;
      if (|lane_en) last_en_cycle = cycle;
      if (kv_valid && kv_gnt) kv_grants++;
      if (wr_valid && wr_ready && stale_write()) begin
        stale_writes++;
      end else if (wr_valid && wr_ready) begin
        if (!owner.exists(int'(wr.wr.preg))) begin
          fail($sformatf("write to p%0d that no instruction owns", wr.wr.preg));
        end else begin
          mac_inst it;
          it = owner[int'(wr.wr.preg)];
          if (it.killed) fail($sformatf("write of flushed instruction %0d", it.id));
          if (int'(wr.ctx) != it.ctx) fail($sformatf("write context of %0d", it.id));
          for (int r = 0; r < it.ndst; r++) begin
            if (it.dst[r] == int'(wr.wr.preg)) it.written |= 1 << (r * 4 + int'(wr.wr.group));
          end
          rf[wr.wr.preg][wr.wr.group] = wr.wr.data;
        end
      end
      if (cpl_valid) begin
        if (!by_rob.exists(int'(cpl.rob))) begin
          fail($sformatf("completion of unknown rob %0d", cpl.rob));
        end else begin
          mac_inst it;
          it = by_rob[int'(cpl.rob)];
          if (int'(cpl.ctx) != it.ctx) fail($sformatf("completion context of %0d", it.id));
          if (it.killed && cycle > it.kill_cycle) begin
            fail($sformatf("completion of flushed %0d", it.id));
          end
          if (cpl.trap != TRAP_NONE) fail("completion with a trap");
          complete(it);
        end
      end
    end
  end

  function automatic void complete(mac_inst it);
    it.done = 1'b1;
    it.done_cycle = cycle;
    completed++;
    last_cpl_cycle = cycle;
    if (it.check && !it.killed) begin
      if (it.written != (1 << (4 * it.ndst)) - 1) begin
        fail($sformatf(
             "%s id %0d completed with groups %0h written", it.op.name(), it.id, it.written));
      end
      for (int r = 0; r < it.ndst; r++) begin
        for (int w = 0; w < RB / 4; w++) begin
          bit [31:0] got;
          bit [31:0] want;
          for (int b = 0; b < 4; b++) begin
            got[8*b+:8]  = rf[it.dst[r]][(w*4+b)/GB][((w*4+b)%GB)*8+:8];
            want[8*b+:8] = it.expect_bytes[r*RB+w*4+b];
          end
          if (want[30:23] == 8'hff && want[22:0] != 0) seen_nan++;
          if (want[30:0] == 31'h7f80_0000) seen_inf++;
          if (want[30:0] == 0) seen_zero++;
          if (want[30:23] != 0 && want[30:23] < 8'd10) seen_tiny++;
          if (got !== want) begin
            fail($sformatf(
                 "%s ctx %0d fmt %s id %0d reg %0d word %0d: got %08x expected %08x",
                 it.op.name(),
                 it.ctx,
                 it.fmt.name(),
                 it.id,
                 r,
                 w,
                 got,
                 want
                 ));
            break;
          end
        end
      end
    end
    release_inst(it);
  endfunction

  // Late groups that the instruction never read are dropped with its registers.
  function automatic void release_inst(mac_inst it);
    foreach (it.regs[i]) begin
      reg_busy[it.regs[i]]--;
      for (int k = late_q.size() - 1; k >= 0; k--) begin
        if (late_q[k].preg == it.regs[i]) late_q.delete(k);
      end
    end
    for (int r = 0; r < it.ndst; r++) begin
      if (owner.exists(it.dst[r]) && owner[it.dst[r]] == it) owner.delete(it.dst[r]);
    end
    by_rob.delete(it.rob);
  endfunction

  // DATA GENERATION
  // Tiny operands put products and sums near 2^-126, where results flush.
  function automatic bit [15:0] rand_bf16(data_mode_e mode, int lo = 118, int hi = 132,
                                          bit wide_partner = 1'b1);
    bit [15:0] v;
    int        pick;
    v = {1'($urandom), 8'($urandom_range(hi, lo)), 7'($urandom)};
    if (mode == MODE_TINY)
      v[14:7] = wide_partner ? 8'($urandom_range(72, 56)) : 8'($urandom_range(12, 1));
    if (mode == MODE_WIDE) v[14:7] = 8'($urandom_range(254, 1));
    if (mode == MODE_SPECIAL) begin
      pick = $urandom_range(63);
      if (pick < 4) v[14:0] = 0;
      else if (pick < 8) v[14:7] = 0;
      else if (pick == 8) v[14:0] = 15'h7f80;
      else if (pick == 9) v[14:0] = 15'h7fc1;
    end
    return v;
  endfunction

  function automatic bit [7:0] rand_byte(elk_kv_fmt_e fmt, data_mode_e mode);
    bit [7:0] v;
    v = 8'($urandom);
    if (fmt == KV_FP8 && mode != MODE_SPECIAL && v[6:0] == 7'h7f) v[0] = 1'b0;
    if (fmt == KV_FP8 && mode == MODE_SPECIAL && $urandom_range(31) == 0) v[6:0] = 7'h7f;
    return v;
  endfunction

  // In the cancelling mode odd elements mostly negate the even ones before them.
  function automatic void fill_kv(elk_kv_fmt_e fmt, data_mode_e mode, int ntok,
                                  ref byte unsigned bytes[$]);
    bytes.delete();
    for (int i = 0; i < ntok * 128; i++) begin
      if (fmt == KV_BF16) begin
        bit [15:0] v;
        v = rand_bf16(mode);
        if (mode == MODE_CANCEL && i % 2 == 1 && $urandom_range(3) != 0) begin
          v = {~bytes[bytes.size()-1][7], bytes[bytes.size()-1][6:0], bytes[bytes.size()-2]};
        end
        bytes.push_back(v[7:0]);
        bytes.push_back(v[15:8]);
      end else begin
        bit [7:0] v;
        v = rand_byte(fmt, mode);
        if (mode == MODE_CANCEL && i % 2 == 1 && $urandom_range(3) != 0) begin
          v = (fmt == KV_INT8) ? -bytes[bytes.size()-1] : bytes[bytes.size()-1] ^ 8'h80;
        end
        bytes.push_back(v);
      end
    end
  endfunction

  // REGISTER ALLOCATION
  // Taking a register stands for the dispatch of its new producer, which clears its written bits.
  task automatic take_reg(bit dst, int ctx, output int preg);
    int found;
    found = -1;
    while (found < 0) begin
      for (int i = 0; i < (dst ? DST_COUNT : SRC_COUNT); i++) begin
        int p;
        p = dst ? DST_FIRST + (dst_ptr + i) % DST_COUNT : SRC_FIRST + (src_ptr + i) % SRC_COUNT;
        // A register whose old group is on its way from the drain is not handed out yet.
        if (reg_busy[p] == 0 && !(drain_busy && drain_now.preg == p)) begin
          found = p;
          if (dst) dst_ptr = (dst_ptr + i + 1) % DST_COUNT;
          else src_ptr = (src_ptr + i + 1) % SRC_COUNT;
          break;
        end
      end
      if (found < 0) @(posedge clk);
    end
    reg_busy[found]++;
    reg_ctx[found] = ctx;
    preg = found;
    if (dst) for (int g = 0; g < 4; g++) bit_q.push_back('{found, g, 1'b0});
  endtask

  task automatic take_rob(output int rob);
    while (by_rob.exists(
        next_rob
    )) begin
      next_rob = (next_rob + 1) % NUM_ROB;
      if (by_rob.size() >= NUM_ROB) @(posedge clk);
    end
    rob = next_rob;
    next_rob = (next_rob + 1) % NUM_ROB;
  endtask

  // Source data is written at once, or later by the drain model. In the late modes every group
  // gets its own due cycle: at random in late_lo to late_hi cycles (LATE_RANDOM), or group k at
  // late_lo + k * late_hi (LATE_SPACED), so that an instruction's groups arrive out of order or
  // one by one.
  typedef enum int {
    LATE_NONE,
    LATE_RANDOM,
    LATE_SPACED
  } late_mode_e;

  // A QK's source groups from hold_from on are held until release_held gives them due cycles.
  localparam longint HELD = 64'h7fff_ffff_ffff_ffff;

  late_mode_e late_mode = LATE_NONE;
  int         late_pct = 0;
  int         late_lo = 1;
  int         late_hi = 40;
  int         late_first_reg = 0;  // registers before it are written at once
  int         hold_from = -1;

  function automatic void put_bytes(int regs[$], ref byte unsigned bytes[$], input int hold = -1);
    late_mode_e mode;
    mode = ($urandom_range(99) < late_pct) ? late_mode : LATE_NONE;
    foreach (regs[r]) begin
      for (int g = 0; g < 4; g++) begin
        bit [GROUP_W-1:0] data;
        for (int b = 0; b < GB; b++) data[b*8+:8] = bytes[r*RB+g*GB+b];
        if (hold >= 0 && r * 4 + g >= hold) begin
          late_write_t lw;
          lw.preg  = regs[r];
          lw.group = g;
          lw.data  = data;
          lw.due   = HELD;
          bit_q.push_back('{regs[r], g, 1'b0});
          late_q.push_back(lw);
        end else if (mode == LATE_NONE || r < late_first_reg) begin
          rf[regs[r]][g] = data;
          bit_q.push_back('{regs[r], g, 1'b1});
        end else begin
          late_write_t lw;
          lw.preg  = regs[r];
          lw.group = g;
          lw.data  = data;
          if (mode == LATE_SPACED) lw.due = cycle + late_lo + (r * 4 + g) * late_hi;
          else lw.due = cycle + $urandom_range(late_hi, late_lo);
          bit_q.push_back('{regs[r], g, 1'b0});
          late_q.push_back(lw);
        end
      end
    end
  endfunction

  // Held groups of a context are written one a cycle from cycle due, in group order.
  function automatic void release_held(int ctx, longint due);
    foreach (late_q[i]) begin
      if (late_q[i].due == HELD && reg_ctx[late_q[i].preg] == ctx) late_q[i].due = due++;
    end
  endfunction

  // A flushed context's gathers are squashed, so their groups are never written.
  function automatic void drop_late(int ctx);
    for (int i = late_q.size() - 1; i >= 0; i--) begin
      if (reg_ctx[late_q[i].preg] == ctx) late_q.delete(i);
    end
  endfunction

  // INSTRUCTION DRIVER
  // The issue model spends a credit per instruction, never sends in a flush cycle of the
  // context, and may send on consecutive cycles.
  int gap_max = 3;
  int no_regs[$];
  int send_seq = 0;

  task automatic drive(mac_inst it, elk_uop_t uop);
    int my_seq;
    repeat ($urandom_range(gap_max)) @(negedge clk);
    forever begin
      @(negedge clk);
      #0.1;
      if (ctx_dead[it.ctx]) begin
        it.killed = 1'b1;
        release_inst(it);
        return;
      end
      if (credits[it.ctx] > 0 && !(flush_valid && int'(flush_ctx) == it.ctx)) break;
    end
    credits[it.ctx]--;
    mi_valid <= 1'b1;
    mi <= uop;
    by_rob[it.rob] = it;
    it.sent_cycle  = cycle;
    sent++;
    send_seq++;
    my_seq = send_seq;
    fork
      begin
        @(negedge clk);
        if (send_seq == my_seq) mi_valid <= 1'b0;
      end
    join_none
  endtask

  function automatic elk_uop_t make_uop(elk_op_e op, int ctx, elk_kv_fmt_e fmt, int rob, int nreg,
                                        int vd[$], int vs1[$], int vs2, int vs3, bit [35:0] fields);
    elk_uop_t u;
    u = '0;
    u.dec.ctx = CTX_W'(ctx);
    u.dec.op = op;
    u.dec.queue = Q_ARITH;
    u.dec.is_mac = 1'b1;
    u.dec.cfg.fmt = fmt;
    u.dec.word = {op, 5'd0, 5'd0, 5'd0, 5'd0, 2'(nreg - 1), fields};
    u.rob = ROB_W'(rob);
    foreach (vs1[i]) u.psrc_a[i] = PREG_W'(vs1[i]);
    foreach (vd[i]) u.pdst[i] = PREG_W'(vd[i]);
    u.psrc_b[0] = PREG_W'(vs2);
    u.psrc_c = PREG_W'(vs3);
    return u;
  endfunction

  function automatic mac_inst new_inst(elk_op_e op, int ctx, elk_kv_fmt_e fmt, int nreg);
    mac_inst it;
    it = new();
    it.id = next_id++;
    it.op = op;
    it.ctx = ctx;
    it.fmt = fmt;
    it.nreg = nreg;
    return it;
  endfunction

  // Readout and rescale do not depend on the format in force, so they get any.
  function automatic elk_kv_fmt_e any_fmt();
    return elk_kv_fmt_e'($urandom_range(2));
  endfunction

  function automatic int tokens(elk_kv_fmt_e fmt, int nreg);
    return nreg * RB / ((fmt == KV_BF16) ? 256 : 128);
  endfunction

  // INSTRUCTIONS
  task automatic do_qload(int ctx, elk_kv_fmt_e fmt, int slice, int nreg, data_mode_e mode);
    mac_inst      it;
    int           src  [$];
    byte unsigned bytes[$];
    int           p;
    it = new_inst(OP_QLOAD, ctx, fmt, nreg);
    for (int r = 0; r < nreg; r++) begin
      take_reg(0, ctx, p);
      src.push_back(p);
      it.regs.push_back(p);
    end
    for (int i = 0; i < nreg * RB / 2; i++) begin
      bit [15:0] v;
      v = rand_bf16(mode, 118, 132, fmt == KV_BF16);
      // Equal neighbours let the cancelling K data cancel exactly.
      if (mode == MODE_CANCEL && i % 2 == 1) v = {bytes[bytes.size()-1], bytes[bytes.size()-2]};
      bytes.push_back(v[7:0]);
      bytes.push_back(v[15:8]);
    end
    put_bytes(src, bytes);
    model.qload(ctx, slice, bytes);
    take_rob(it.rob);
    drive(it, make_uop(OP_QLOAD, ctx, fmt, it.rob, nreg, no_regs, src, 0, 0, 36'(slice)));
  endtask

  // MASKED QK
  // A QK is masked with mask_pct percent, at offset mask_off if that is set and at random
  // otherwise. mask_fill chooses the mask bytes: random, all clear, or a mix of clear, set and
  // random bytes. The mask register is written mask_late cycles later, or at once for 0, and with
  // mask_from_k set the mask is one of the QK's own K registers. An unmasked QK carries random
  // bits in the offset field and a random register as vs2.
  typedef enum int {
    FILL_RANDOM,
    FILL_CLEAR,
    FILL_MIXED
  } mask_fill_e;

  int         mask_pct = 0;
  int         mask_off = -1;
  mask_fill_e mask_fill = FILL_MIXED;
  int         mask_late = 0;
  bit         mask_from_k = 1'b0;
  int         masked_count = 0;

  function automatic bit [7:0] mask_byte();
    unique case (mask_fill)
      FILL_CLEAR:  return 8'h00;
      FILL_RANDOM: return 8'($urandom);
      default: begin
        int pick;
        pick = $urandom_range(3);
        return (pick == 0) ? 8'h00 : (pick == 1) ? 8'hff : 8'($urandom);
      end
    endcase
  endfunction

  task automatic do_qk(int ctx, elk_kv_fmt_e fmt, int nreg, data_mode_e mode);
    mac_inst             it;
    int                  src         [$];
    byte unsigned        bytes       [$];
    byte unsigned        sbytes      [$];
    bit           [15:0] scale       [$];
    int                  ntok;
    int                  so;
    int                  p;
    int                  sreg;
    int                  dreg;
    byte unsigned        result_bytes[$];
    bit                  masked;
    int                  mo;
    int                  mreg;
    bit           [ 7:0] mask        [$];
    bit           [35:0] fields;
    it   = new_inst(OP_QK, ctx, fmt, nreg);
    ntok = tokens(fmt, nreg);
    for (int r = 0; r < nreg; r++) begin
      take_reg(0, ctx, p);
      src.push_back(p);
      it.regs.push_back(p);
    end
    fill_kv(fmt, mode, ntok, bytes);
    put_bytes(src, bytes, hold_from);
    take_reg(0, ctx, sreg);
    it.regs.push_back(sreg);
    so = $urandom_range(RB / 2 - ntok);
    for (int i = 0; i < RB; i++) sbytes.push_back(8'($urandom));
    for (int j = 0; j < ntok; j++) begin
      bit [15:0] s;
      s = rand_bf16(mode == MODE_WIDE ? MODE_WIDE : MODE_NORMAL, 115, 135);
      sbytes[(so+j)*2] = s[7:0];
      sbytes[(so+j)*2+1] = s[15:8];
      scale.push_back(s);
    end
    put_bytes({sreg}, sbytes);
    masked = $urandom_range(99) < mask_pct;
    mo = $urandom_range(255);
    mreg = $urandom_range(NUM_PREGS - 1);
    if (masked) begin
      masked_count++;
      mo = (mask_off >= 0) ? mask_off : $urandom_range(RB - ntok);
      if (mask_from_k) begin
        int r;
        r = $urandom_range(nreg - 1);
        mreg = src[r];
        for (int j = 0; j < ntok; j++) mask.push_back(bytes[r*RB+mo+j]);
      end else begin
        byte unsigned mbytes    [$];
        int           keep_pct;
        late_mode_e   keep_mode;
        int           keep_lo;
        int           keep_hi;
        take_reg(0, ctx, mreg);
        it.regs.push_back(mreg);
        for (int i = 0; i < RB; i++) mbytes.push_back(8'($urandom));
        for (int j = 0; j < ntok; j++) begin
          mbytes[mo+j] = mask_byte();
          mask.push_back(mbytes[mo+j]);
        end
        keep_pct  = late_pct;
        keep_mode = late_mode;
        keep_lo   = late_lo;
        keep_hi   = late_hi;
        if (mask_late > 0) begin
          late_pct  = 100;
          late_mode = LATE_SPACED;
          late_lo   = mask_late;
          late_hi   = 1;
        end
        put_bytes({mreg}, mbytes);
        late_pct  = keep_pct;
        late_mode = keep_mode;
        late_lo   = keep_lo;
        late_hi   = keep_hi;
      end
    end
    take_reg(1, ctx, dreg);
    it.regs.push_back(dreg);
    it.ndst = 1;
    it.dst[0] = dreg;
    it.check = 1'b1;
    owner[dreg] = it;
    it.macs = longint'(nreg) * 4 * GB / ((fmt == KV_BF16) ? 2 : 1) * 8;
    macs_expected += it.macs;
    model.qk(ctx, fmt, bytes, ntok, scale, mask, result_bytes);
    it.expect_bytes = result_bytes;
    take_rob(it.rob);
    fields = 36'({masked, 8'(mo), 1'b0, 7'(so)});
    drive(it, make_uop(OP_QK, ctx, fmt, it.rob, nreg, {dreg}, src, mreg, sreg, fields));
  endtask

  task automatic do_pv(int ctx, elk_kv_fmt_e fmt, int nreg, data_mode_e mode);
    mac_inst             it;
    int                  src   [$];
    byte unsigned        bytes [$];
    byte unsigned        pbytes[$];
    byte unsigned        sbytes[$];
    bit           [15:0] prob  [$];
    bit           [15:0] scale [$];
    int                  ntok;
    int                  so;
    int                  po;
    int                  p;
    int                  preg;
    int                  sreg;
    it   = new_inst(OP_PV, ctx, fmt, nreg);
    ntok = tokens(fmt, nreg);
    for (int r = 0; r < nreg; r++) begin
      take_reg(0, ctx, p);
      src.push_back(p);
      it.regs.push_back(p);
    end
    fill_kv(fmt, mode, ntok, bytes);
    put_bytes(src, bytes);
    take_reg(0, ctx, preg);
    take_reg(0, ctx, sreg);
    it.regs.push_back(preg);
    it.regs.push_back(sreg);
    po = $urandom_range(RB / 16 - ntok);
    so = $urandom_range(RB / 2 - ntok);
    for (int i = 0; i < RB; i++) pbytes.push_back(8'($urandom));
    for (int i = 0; i < RB; i++) sbytes.push_back(8'($urandom));
    for (int j = 0; j < ntok; j++) begin
      bit [15:0] s;
      for (int h = 0; h < 8; h++) begin
        bit [15:0] v;
        v = rand_bf16(mode, 110, 126, fmt == KV_BF16);
        pbytes[((po+j)*8+h)*2] = v[7:0];
        pbytes[((po+j)*8+h)*2+1] = v[15:8];
        prob.push_back(v);
      end
      s = rand_bf16(mode == MODE_WIDE ? MODE_WIDE : MODE_NORMAL, 115, 135);
      sbytes[(so+j)*2] = s[7:0];
      sbytes[(so+j)*2+1] = s[15:8];
      scale.push_back(s);
    end
    put_bytes({preg}, pbytes);
    put_bytes({sreg}, sbytes);
    it.macs = longint'(nreg) * 4 * GB / ((fmt == KV_BF16) ? 2 : 1) * 8;
    macs_expected += it.macs;
    model.pv(ctx, fmt, bytes, ntok, prob, scale);
    take_rob(it.rob);
    drive(it, make_uop(
          OP_PV, ctx, fmt, it.rob, nreg, no_regs, src, preg, sreg, 36'({po[3:0], 1'b0, so[6:0]})));
  endtask

  // Factors given in forced_factor replace the random ones while force_factors is set.
  bit        force_factors = 1'b0;
  bit [31:0] forced_factor        [8];

  task automatic do_rescale(int ctx, elk_kv_fmt_e fmt, bit extreme);
    mac_inst             it;
    byte unsigned        bytes [$];
    bit           [31:0] factor[8];
    int                  preg;
    it = new_inst(OP_RESCALE, ctx, fmt, 1);
    take_reg(0, ctx, preg);
    it.regs.push_back(preg);
    for (int i = 0; i < RB; i++) bytes.push_back(8'($urandom));
    for (int h = 0; h < 8; h++) begin
      real r;
      r = real'($urandom_range(8000)) / 1000.0 - 4.0;
      if (extreme) begin
        case ($urandom_range(
            5
        ))
          0: r = real'($urandom_range(600)) - 300.0;
          1: r = real'($urandom_range(2000)) / 1000.0 - 1.0;
          2: r = 1.0e9;
          3: r = -1.0e9;
          default: ;
        endcase
      end
      factor[h] = mac_model::round_f32(r);
      if (extreme && $urandom_range(7) == 0) factor[h] = {1'($urandom), 8'hff, 23'd0};
      if (extreme && $urandom_range(7) == 0)
        factor[h] = {1'($urandom), 8'hff, 23'($urandom) | 23'd1};
      if (extreme && $urandom_range(7) == 0) factor[h] = {1'($urandom), 8'h00, 23'($urandom)};
      if (force_factors) factor[h] = forced_factor[h];
      for (int b = 0; b < 4; b++) bytes[h*4+b] = factor[h][8*b+:8];
    end
    put_bytes({preg}, bytes);
    model.rescale(ctx, factor);
    take_rob(it.rob);
    drive(it, make_uop(OP_RESCALE, ctx, any_fmt(), it.rob, 1, no_regs, no_regs, preg, 0, 36'd0));
  endtask

  task automatic do_accrd(int ctx, elk_kv_fmt_e fmt, int slice, int nreg);
    mac_inst      it;
    int           dst         [$];
    int           p;
    byte unsigned result_bytes[$];
    it = new_inst(OP_ACCRD, ctx, fmt, nreg);
    for (int r = 0; r < nreg; r++) begin
      take_reg(1, ctx, p);
      dst.push_back(p);
      it.regs.push_back(p);
      it.dst[r] = p;
      owner[p]  = it;
    end
    it.ndst  = nreg;
    it.check = 1'b1;
    model.accrd(ctx, slice, nreg, result_bytes);
    it.expect_bytes = result_bytes;
    take_rob(it.rob);
    drive(it, make_uop(OP_ACCRD, ctx, any_fmt(), it.rob, nreg, dst, no_regs, 0, 0, 36'(slice)));
  endtask

  task automatic do_accclr(int ctx, elk_kv_fmt_e fmt);
    mac_inst it;
    it = new_inst(OP_ACCCLR, ctx, fmt, 1);
    model.accclr(ctx);
    take_rob(it.rob);
    drive(it, make_uop(OP_ACCCLR, ctx, fmt, it.rob, 1, no_regs, no_regs, 0, 0, 36'd0));
  endtask

  // PROGRAMS
  // Each context runs its own plan. The plans interleave at random, which keeps the order inside
  // a context.
  typedef struct {
    int         ctx;
    int         kind;     // 0 qload, 1 qk, 2 pv, 3 rescale, 4 accrd, 5 accclr
    int         slice;
    int         nreg;
    data_mode_e mode;
    bit         extreme;
  } step_t;

  step_t       plan   [NUM_CTX] [$];
  elk_kv_fmt_e ctx_fmt[NUM_CTX];

  function automatic int legal_nreg(elk_kv_fmt_e fmt);
    int choices[$];
    for (int n = 1; n <= 4; n++) begin
      if ((n * RB) % ((fmt == KV_BF16) ? 256 : 128) == 0) choices.push_back(n);
    end
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function automatic void plan_run(int ctx, elk_kv_fmt_e fmt, data_mode_e mode, int blocks,
                                   bit readout_all);
    int slice;
    bit clear_late;
    ctx_fmt[ctx] = fmt;
    // A late clear lands right before the first PV, to meet it in the pipeline.
    clear_late   = blocks > 0 && $urandom_range(1) == 1;
    if (!clear_late) plan[ctx].push_back('{ctx, 5, 0, 1, mode, 0});
    slice = 0;
    while (slice < QUERY_SLICES) begin
      int n;
      n = $urandom_range(4, 1);
      if (slice + n > QUERY_SLICES) n = QUERY_SLICES - slice;
      plan[ctx].push_back('{ctx, 0, slice, n, mode, 0});
      slice += n;
    end
    for (int b = 0; b < blocks; b++) begin
      plan[ctx].push_back('{ctx, 1, 0, legal_nreg(fmt), mode, 0});
      if ($urandom_range(2) == 0) plan[ctx].push_back('{ctx, 3, 0, 1, mode, mode != MODE_NORMAL});
      if (clear_late && b == 0) plan[ctx].push_back('{ctx, 5, 0, 1, mode, 0});
      plan[ctx].push_back('{ctx, 2, 0, legal_nreg(fmt), mode, 0});
    end
    if (readout_all) begin
      slice = 0;
      while (slice < ACC_SLICES) begin
        int n;
        n = $urandom_range(4, 1);
        if (slice + n > ACC_SLICES) n = ACC_SLICES - slice;
        plan[ctx].push_back('{ctx, 4, slice, n, mode, 0});
        slice += n;
      end
    end else begin
      int n;
      n = $urandom_range(4, 1);
      plan[ctx].push_back('{ctx, 4, $urandom_range(ACC_SLICES - n), n, mode, 0});
    end
  endfunction

  task automatic run_step(step_t s);
    elk_kv_fmt_e fmt;
    fmt = ctx_fmt[s.ctx];
    case (s.kind)
      0: do_qload(s.ctx, fmt, s.slice, s.nreg, s.mode);
      1: do_qk(s.ctx, fmt, s.nreg, s.mode);
      2: do_pv(s.ctx, fmt, s.nreg, s.mode);
      3: do_rescale(s.ctx, fmt, s.extreme);
      4: do_accrd(s.ctx, fmt, s.slice, s.nreg);
      default: do_accclr(s.ctx, fmt);
    endcase
  endtask

  task automatic run_programs();
    int left;
    left = 0;
    for (int c = 0; c < NUM_CTX; c++) left += plan[c].size();
    while (left > 0) begin
      int c;
      c = $urandom_range(NUM_CTX - 1);
      if (plan[c].size() == 0) continue;
      run_step(plan[c].pop_front());
      left--;
    end
  endtask

  task automatic drain(string phase);
    longint start;
    start = cycle;
    while (by_rob.size() != 0) begin
      bit pending;
      pending = 1'b0;
      foreach (by_rob[r]) if (!by_rob[r].killed) pending = 1'b1;
      if (!pending) break;
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("%s: %0d instructions never completed", phase, by_rob.size()));
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // FLUSH
  // The flush lands a few cycles after the victim's KV group number skip was granted, so that
  // its instructions are in the slot and in the pipeline.
  function automatic bit victim_read(int ctx);
    return kv_valid && kv_gnt && reg_ctx[kv_addr.preg] == ctx;
  endfunction

  task automatic flush_after(int ctx, int delay, int skip);
    longint start;
    int     seen;
    start = cycle;
    seen  = 0;
    while (cycle - start < 4000 && seen <= skip) begin
      @(negedge clk);
      if (victim_read(ctx)) seen++;
    end
    repeat (delay) @(negedge clk);
    flush_now(ctx);
  endtask

  // Called at a falling edge, it flushes in the cycle under way.
  task automatic flush_now(int ctx);
    flush_valid <= 1'b1;
    flush_ctx   <= CTX_W'(ctx);
    @(posedge clk);
    ctx_dead[ctx] = 1'b1;
    drop_late(ctx);
    foreach (by_rob[r]) begin
      if (by_rob[r].ctx == ctx && !by_rob[r].done) begin
        by_rob[r].killed = 1'b1;
        by_rob[r].kill_cycle = cycle;
        killed_count++;
      end
    end
    @(negedge clk);
    flush_valid <= 1'b0;
  endtask

  // Killed instructions keep their registers for a while, so a late write would be caught.
  task automatic retire_killed();
    mac_inst dead[$];
    repeat (64) @(posedge clk);
    foreach (by_rob[r]) if (by_rob[r].killed) dead.push_back(by_rob[r]);
    foreach (dead[i]) release_inst(dead[i]);
  endtask

  // KV GRANT RECORD
  // Cycle and context of every KV grant while recording, for the stream and interleave checks.
  // Write requests are kept as well, with their epoch check.
  bit     rec_on = 1'b0;
  longint rec_cycle     [$];
  int     rec_ctx       [$];
  longint rec_wr_cycle  [$];
  int     rec_wr_ctx    [$];
  bit     rec_wr_stale  [$];

  always @(posedge clk) begin
    if (rst_n && rec_on && kv_valid && kv_gnt) begin
      rec_cycle.push_back(cycle);
      rec_ctx.push_back(reg_ctx[kv_addr.preg]);
    end
    if (rst_n && rec_on && wr_valid) begin
      rec_wr_cycle.push_back(cycle);
      rec_wr_ctx.push_back(int'(wr.ctx));
      rec_wr_stale.push_back(stale_write());
    end
  end

  task automatic record_start();
    rec_cycle.delete();
    rec_ctx.delete();
    rec_wr_cycle.delete();
    rec_wr_ctx.delete();
    rec_wr_stale.delete();
    rec_on = 1'b1;
  endtask

  function automatic int grants_of(int ctx);
    int count;
    count = 0;
    foreach (rec_ctx[i]) if (rec_ctx[i] == ctx) count++;
    return count;
  endfunction

  // Cycle of the first or last grant of a context from grant number from on, -1 if none
  function automatic longint grant_cycle(int ctx, bit last, int from = 0);
    longint found;
    int     count;
    found = -1;
    count = 0;
    foreach (rec_ctx[i]) begin
      if (rec_ctx[i] != ctx) continue;
      if (count++ < from) continue;
      found = rec_cycle[i];
      if (!last) break;
    end
    return found;
  endfunction

  function automatic longint first_write(int ctx, longint after);
    foreach (rec_wr_ctx[i]) begin
      if (rec_wr_ctx[i] == ctx && rec_wr_cycle[i] > after) return rec_wr_cycle[i];
    end
    return -1;
  endfunction

  // Idle cycles between the first grant and the last grant of context last_ctx (any context for
  // -1), and the number of context switches in between.
  function automatic void grant_gaps(int last_ctx, output int gaps, output int switches,
                                     output int span);
    int last;
    last = -1;
    foreach (rec_cycle[i]) if (last_ctx < 0 || rec_ctx[i] == last_ctx) last = i;
    gaps = 0;
    switches = 0;
    span = 0;
    if (last < 0) return;
    span = int'(rec_cycle[last] - rec_cycle[0]) + 1;
    gaps = span - (last + 1);
    for (int i = 1; i <= last; i++) if (rec_ctx[i] != rec_ctx[i-1]) switches++;
  endfunction

  // LANE-STATE RECORD
  // Forwarding in lane 0 by slot kind, and every live slot issued while recording.
  localparam int unsigned ACC_ROWS = HEAD_DIM / NUM_LANES / 4;

  int     fwd_align_cnt[8];
  int     fwd_acc_cnt  [8];
  longint slot_cycle   [$];
  int     slot_ctx     [$];
  int     slot_kind    [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.g_lane[0].u_lane.fwd_align_q && dut.g_lane[0].u_lane.align_slot_i.valid &&
          dut.g_lane[0].u_lane.align_slot_i.live) begin
        fwd_align_cnt[int'(dut.g_lane[0].u_lane.align_slot_i.kind)]++;
      end
      if (dut.g_lane[0].u_lane.fwd_acc_q && dut.g_lane[0].u_lane.acc_slot_i.valid &&
          dut.g_lane[0].u_lane.acc_slot_i.live) begin
        fwd_acc_cnt[int'(dut.g_lane[0].u_lane.acc_slot_i.kind)]++;
      end
      if (rec_on && dut.slot_q[1].valid && dut.slot_q[1].live) begin
        slot_cycle.push_back(cycle);
        slot_ctx.push_back(int'(dut.slot_q[1].ctx));
        slot_kind.push_back(int'(dut.slot_q[1].kind));
      end
    end
  end

  // True if a slot of kind inner of context inner_ctx was issued between two slots of kind outer
  // of context outer_ctx.
  function automatic bit slot_between(int inner_ctx, int inner, int outer_ctx, int outer);
    int first;
    int last;
    first = -1;
    last  = -1;
    foreach (slot_ctx[i]) begin
      if (slot_ctx[i] == outer_ctx && slot_kind[i] == outer) begin
        if (first < 0) first = i;
        last = i;
      end
    end
    foreach (slot_ctx[i]) begin
      if (i > first && i < last && slot_ctx[i] == inner_ctx && slot_kind[i] == inner) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every accumulator slice of a context
  task automatic read_all(int ctx, elk_kv_fmt_e fmt);
    for (int slice = 0; slice < ACC_SLICES; slice += 4) begin
      do_accrd(ctx, fmt, slice, (ACC_SLICES - slice > 4) ? 4 : ACC_SLICES - slice);
    end
  endtask

  // Query and accumulator set-up of one context in a format
  task automatic set_up(int ctx, elk_kv_fmt_e fmt);
    int slice;
    ctx_fmt[ctx] = fmt;
    do_accclr(ctx, fmt);
    slice = 0;
    while (slice < QUERY_SLICES) begin
      int n;
      n = (QUERY_SLICES - slice > 4) ? 4 : QUERY_SLICES - slice;
      do_qload(ctx, fmt, slice, n, MODE_NORMAL);
      slice += n;
    end
  endtask

  function automatic mac_inst newest(int ctx);
    mac_inst found;
    found = null;
    foreach (by_rob[r]) begin
      if (by_rob[r].ctx == ctx && (found == null || by_rob[r].id > found.id)) found = by_rob[r];
    end
    return found;
  endfunction

  task automatic wait_idle();
    while (kv_valid || dut.u_ctrl.busy_o) @(posedge clk);
  endtask

  // TOKEN TREES
  // The cases below hold the later groups of a QK, so that its token's first groups are summed
  // and wait in the tree, and then write them at chosen cycles.
  function automatic int token_groups(elk_kv_fmt_e fmt);
    return 128 * ((fmt == KV_BF16) ? 2 : 1) / GB;
  endfunction

  task automatic wait_grants(int ctx[$], int count[$], string what);
    longint start;
    bit     short;
    start = cycle;
    do begin
      @(posedge clk);
      short = 1'b0;
      foreach (ctx[i]) if (grants_of(ctx[i]) < count[i]) short = 1'b1;
      if (cycle - start > 2000) begin
        fail($sformatf("%s: groups before the held ones never read", what));
        break;
      end
    end while (short);
  endtask

  // A QK that does not complete in time is reported and its context flushed, so that a lost root
  // costs its own case and not the rest of the run.
  task automatic wait_done(mac_inst its[$], string what);
    longint start;
    bit     open;
    start = cycle;
    do begin
      @(posedge clk);
      open = 1'b0;
      foreach (its[i]) if (!its[i].done && !its[i].killed) open = 1'b1;
      if (open && cycle - start > 2000) begin
        foreach (its[i]) begin
          if (its[i].done || its[i].killed) continue;
          fail($sformatf(
               "%s: QK id %0d of ctx %0d (%s) hangs", what, its[i].id, its[i].ctx, its[i].fmt.name()
               ));
          @(negedge clk);
          flush_now(its[i].ctx);
        end
        retire_killed();
        for (int c = 0; c < NUM_CTX; c++) ctx_dead[c] = 1'b0;
        break;
      end
    end while (open);
  endtask

  // QKs of several contexts, each with its last group held. The last groups are written at
  // the given cycles from now, and the cycles of their reads at the KV port come back in picks.
  // latency is the number of cycles from that read to the QK's first score write request.
  task automatic tree_roots(int ctx[$], int due[$], data_mode_e mode, output longint picks[$],
                            output int latency[$]);
    mac_inst its  [$];
    int      count[$];
    string   what;
    what = "tree roots";
    record_start();
    hold_from = 15;
    foreach (ctx[i]) begin
      do_qk(ctx[i], ctx_fmt[ctx[i]], 4, mode);
      its.push_back(newest(ctx[i]));
      count.push_back(15);
      what = {what, " ", ctx_fmt[ctx[i]].name()};
    end
    hold_from = -1;
    wait_grants(ctx, count, what);
    repeat (20) @(negedge clk);
    foreach (ctx[i]) release_held(ctx[i], cycle + 2 + due[i]);
    wait_done(its, what);
    rec_on = 1'b0;
    picks.delete();
    latency.delete();
    foreach (ctx[i]) begin
      longint last;
      last = grant_cycle(ctx[i], 1'b1);
      picks.push_back(last);
      latency.push_back(int'(first_write(ctx[i], last) - last));
    end
  endtask

  // The victim is flushed while the survivor's token has its first half summed, and the
  // survivor's second half is written from delay cycles after the flush (before it if negative).
  // The victim also has half a token summed. distance is the cycles from the flush to the read of
  // the survivor's first released group.
  task automatic tree_flush(int survivor, int victim, int delay, output int distance,
                            output int stale);
    mac_inst     kept;
    elk_kv_fmt_e fmt_s;
    elk_kv_fmt_e fmt_v;
    int          hold_s;
    int          hold_v;
    longint      flush_cycle;
    string       what;
    fmt_s = ctx_fmt[survivor];
    fmt_v = ctx_fmt[victim];
    hold_s = 16 - token_groups(fmt_s) / 2;
    hold_v = 16 - token_groups(fmt_v) / 2;
    what =
        $sformatf("tree flush %s kept, %s flushed, delay %0d", fmt_s.name(), fmt_v.name(), delay);
    record_start();
    hold_from = hold_s;
    do_qk(survivor, fmt_s, 4, MODE_NORMAL);
    kept      = newest(survivor);
    hold_from = hold_v;
    do_qk(victim, fmt_v, 4, MODE_NORMAL);
    hold_from = -1;
    wait_grants({survivor, victim}, {hold_s, hold_v}, what);
    repeat (20) @(negedge clk);
    release_held(survivor, cycle + 8 + delay);
    repeat (8) @(negedge clk);
    flush_cycle = cycle;
    flush_now(victim);
    wait_done({kept}, what);
    retire_killed();
    ctx_dead[victim] = 1'b0;
    rec_on = 1'b0;
    distance = int'(grant_cycle(survivor, 1'b0, hold_s) - flush_cycle);
    if (grants_of(victim) != hold_v) fail($sformatf("%s: flushed QK read on", what));
    stale = 0;
    foreach (rec_wr_ctx[i]) begin
      if (rec_wr_ctx[i] != victim) continue;
      if (!rec_wr_stale[i])
        fail($sformatf("%s: write of the flushed QK in cycle %0d", what, rec_wr_cycle[i]));
      else stale++;
    end

    // The victim starts again on an empty tree
    do_qk(victim, fmt_v, 4, MODE_CANCEL);
    wait_done({newest(victim)}, {what, ", restart"});
  endtask

  // TEST SEQUENCE
  elk_kv_fmt_e fmts[3] = '{KV_BF16, KV_FP8, KV_INT8};

  initial begin
    longint  start;
    longint  grants_before;
    longint  waits_before;
    int      idle_cycles;
    int      gaps;
    int      switches;
    int      span;
    mac_inst held;
    mac_inst others        [$];

    mi_valid = 1'b0;
    mi = '0;
    flush_valid = 1'b0;
    flush_ctx = '0;
    written = '1;
    foreach (reg_busy[i]) reg_busy[i] = 0;
    foreach (reg_ctx[i]) reg_ctx[i] = -1;
    foreach (rf[p, g]) rf[p][g] = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Every format, every query slice loaded and every accumulator slice read, all contexts
    foreach (fmts[f]) begin
      for (int c = 0; c < NUM_CTX; c++) plan_run(c, fmts[f], MODE_NORMAL, 2, 1'b1);
      run_programs();
      drain($sformatf("slices %s", fmts[f].name()));
    end
    $display("phase slices: %0d sent, %0d errors", sent, errors);

    // Query slices loaded under formats of both layouts, then scored in the last format. The
    // first format loads the whole query and each later one a few slices of it.
    begin
      elk_kv_fmt_e orders[$][$];
      int          errors_before;
      errors_before = errors;
      orders = '{
          '{KV_BF16, KV_FP8},
          '{KV_FP8, KV_BF16},
          '{KV_BF16, KV_INT8},
          '{KV_INT8, KV_BF16, KV_FP8}
      };
      foreach (orders[i]) begin
        int ctx;
        ctx = i % NUM_CTX;
        set_up(ctx, orders[i][0]);
        do_qk(ctx, orders[i][0], 4, MODE_NORMAL);
        for (int f = 1; f < orders[i].size(); f++) begin
          ctx_fmt[ctx] = orders[i][f];
          do_qload(ctx, orders[i][f], 3, 1, MODE_NORMAL);
          do_qload(ctx, orders[i][f], QUERY_SLICES - 3 - f, 2, MODE_NORMAL);
        end
        do_qk(ctx, orders[i][$], 4, MODE_NORMAL);
        do_qk(ctx, orders[i][$], legal_nreg(orders[i][$]), MODE_CANCEL);
      end
      drain("query formats");
      $display("phase query formats: %0d orders, %0d errors", orders.size(),
               errors - errors_before);
    end

    // Masked QKs: offsets at both ends of the register and across group boundaries, masks all
    // clear, special and INT8 scores under clear bits, masks read from a K register, and PVs and
    // QKs of both kinds through the same slot entries
    begin
      int errors_before;
      int masked_before;
      errors_before = errors;
      masked_before = masked_count;
      mask_pct = 100;
      foreach (fmts[f]) begin
        int ntok;
        int offsets[$];
        ntok = tokens(fmts[f], 4);
        offsets = '{0, RB - ntok, GB - 1, 3 * GB - 1, GB - ntok / 2};
        set_up(0, fmts[f]);
        foreach (offsets[i]) begin
          mask_off = offsets[i];
          do_qk(0, fmts[f], 4, MODE_NORMAL);
        end
        mask_off  = -1;
        mask_fill = FILL_CLEAR;
        do_qk(0, fmts[f], 4, MODE_NORMAL);
        mask_fill = FILL_MIXED;
        do_qk(0, fmts[f], 4, MODE_SPECIAL);
        do_qk(0, fmts[f], 4, MODE_WIDE);
        do_qk(0, fmts[f], legal_nreg(fmts[f]), MODE_CANCEL);
        mask_from_k = 1'b1;
        do_qk(0, fmts[f], 4, MODE_NORMAL);
        do_qk(0, fmts[f], legal_nreg(fmts[f]), MODE_SPECIAL);
        mask_from_k = 1'b0;
        drain("masked qk");
        for (int round = 0; round < 2; round++) begin
          mask_pct = 0;
          repeat (MAC_SLOT_DEPTH) do_pv(0, fmts[f], 4, MODE_NORMAL);
          repeat (MAC_SLOT_DEPTH) do_qk(0, fmts[f], 4, MODE_NORMAL);
          mask_pct = 100;
          repeat (MAC_SLOT_DEPTH) do_qk(0, fmts[f], 4, MODE_NORMAL);
          mask_pct = 0;
          repeat (MAC_SLOT_DEPTH) do_qk(0, fmts[f], 4, MODE_NORMAL);
          repeat (MAC_SLOT_DEPTH) do_pv(0, fmts[f], 4, MODE_NORMAL);
          mask_pct = 100;
          repeat (MAC_SLOT_DEPTH) do_qk(0, fmts[f], 4, MODE_NORMAL);
        end
        read_all(0, fmts[f]);
        drain("masked qk entries");
      end

      // A masked QK waits for its mask while another context streams
      set_up(0, fmts[2]);
      set_up(1, fmts[1]);
      drain("mask wait setup");
      mask_late = 300;
      do_qk(0, fmts[2], 4, MODE_NORMAL);
      held = newest(0);
      mask_late = 0;
      mask_pct = 0;
      for (int k = 0; k < 6; k++) do_qk(1, fmts[1], 4, MODE_NORMAL);
      drain("mask wait");
      if (!held.done || held.done_cycle - held.sent_cycle < 250)
        fail("masked QK did not wait for its mask");

      // Flush of a context whose masked QK waits for a mask that is never written. Neither
      // instruction of the context reaches the array, so their MACs come off the expected count.
      mask_pct  = 100;
      mask_late = 100000;
      do_qk(0, fmts[2], 4, MODE_NORMAL);
      others.delete();
      others.push_back(newest(0));
      mask_late = 0;
      mask_pct  = 0;
      do_pv(0, fmts[2], 4, MODE_NORMAL);
      others.push_back(newest(0));
      do_qk(1, fmts[1], 4, MODE_NORMAL);
      repeat (30) @(posedge clk);
      @(negedge clk);
      flush_now(0);
      drain("flush mask wait");
      retire_killed();
      ctx_dead[0] = 1'b0;
      if (credits[0] != MAC_SLOT_DEPTH) fail("credits of the flushed context not full");
      foreach (others[i]) macs_expected -= others[i].macs;
      mask_pct = 100;
      set_up(0, fmts[2]);
      do_qk(0, fmts[2], 4, MODE_NORMAL);
      mask_pct = 0;
      drain("after flush mask wait");

      // An instruction of context 1 is sent in the flush cycle of context 0 and must be taken.
      begin
        int gap_saved;
        gap_saved = gap_max;
        gap_max = 0;
        @(negedge clk);
        fork
          begin
            @(negedge clk);
            flush_now(0);
          end
        join_none
        do_qk(1, fmts[1], 4, MODE_NORMAL);
        if (newest(1).sent_cycle != cycle) fail("QK of context 1 not sent in the flush cycle");
        gap_max = gap_saved;
        drain("send beside a flush");
        retire_killed();
        ctx_dead[0] = 1'b0;
      end

      // The probability fetch of a PV of context 1 meets a flush of context 0 at some offset
      // of the sweep, and the fetch must still fill its latch.
      for (int offset = 0; offset < 12; offset++) begin
        int aux_saved;
        int gap_saved;
        aux_saved = aux_pct;
        gap_saved = gap_max;
        aux_pct = 100;
        gap_max = 0;
        @(negedge clk);
        fork
          begin
            repeat (offset) @(negedge clk);
            flush_now(0);
          end
        join_none
        do_pv(1, fmts[1], 4, MODE_NORMAL);
        drain($sformatf("fetch beside a flush, offset %0d", offset));
        retire_killed();
        ctx_dead[0] = 1'b0;
        aux_pct = aux_saved;
        gap_max = gap_saved;
      end
      $display("phase masked qk: %0d masked, %0d errors", masked_count - masked_before,
               errors - errors_before);
    end

    // Random and extreme operands, grants and late source groups
    mask_pct  = 30;
    aux_pct   = 60;
    wr_pct    = 60;
    late_pct  = 30;
    late_mode = LATE_RANDOM;
    late_lo   = 1;
    late_hi   = 40;
    for (int round = 0; round < 6; round++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        plan_run(c, fmts[$urandom_range(2)], data_mode_e'((round * NUM_CTX + c) % 5), 3, 1'b0);
      end
      run_programs();
    end
    drain("random");
    mask_pct = 0;
    $display("phase random: %0d sent, %0d errors, %0d cycles waited on groups", sent, errors,
             wait_cycles);
    if (wait_cycles == 0) fail("no slot ever waited on an unwritten group");

    // Back-to-back streams of every context with every grant, no gaps
    aux_pct  = 100;
    wr_pct   = 100;
    late_pct = 0;
    gap_max  = 0;
    for (int c = 0; c < NUM_CTX; c++) plan_run(c, fmts[c%3], MODE_NORMAL, 0, 1'b0);
    run_programs();
    drain("stream setup");
    grants_before = kv_grants;
    start = cycle;
    record_start();
    for (int k = 0; k < 6; k++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (k % 2 == 0) do_qk(c, fmts[c%3], 4, MODE_NORMAL);
        else do_pv(c, fmts[c%3], 4, MODE_NORMAL);
      end
    end
    wait_idle();
    rec_on = 1'b0;
    grant_gaps(-1, gaps, switches, span);
    $display("phase stream: %0d KV groups in %0d cycles, %0d idle after the first, %0d switches",
             kv_grants - grants_before, cycle - start, gaps, switches);
    if (gaps != 0) fail($sformatf("KV stream of all contexts has %0d idle cycles", gaps));
    drain("stream");

    // Short instructions back to back, reported only
    grants_before = kv_grants;
    start = cycle;
    for (int k = 0; k < 8; k++) begin
      for (int c = 0; c < NUM_CTX; c++) do_qk(c, fmts[c%3], legal_nreg(fmts[c%3]), MODE_NORMAL);
    end
    wait_idle();
    $display("phase short: %0d KV groups in %0d cycles", kv_grants - grants_before, cycle - start);
    drain("short");

    // MAC count of everything so far
    if (macs_counted != macs_expected) begin
      fail($sformatf("MAC count %0d, expected %0d", macs_counted, macs_expected));
    end

    // Interleave: context 0's groups arrive one every third cycle, the others fill the gaps
    for (int c = 0; c < NUM_CTX; c++) set_up(c, fmts[c%3]);
    drain("interleave setup");
    record_start();
    late_pct  = 100;
    late_mode = LATE_SPACED;
    late_lo   = 2;
    late_hi   = 3;
    do_qk(0, fmts[0], 4, MODE_NORMAL);
    late_pct = 0;
    for (int k = 0; k < 4; k++) begin
      for (int c = 1; c < NUM_CTX; c++) begin
        if (k % 2 == 0) do_qk(c, fmts[c%3], 4, MODE_NORMAL);
        else do_pv(c, fmts[c%3], 4, MODE_NORMAL);
      end
    end
    wait_idle();
    rec_on = 1'b0;
    grant_gaps(0, gaps, switches, span);
    $display("phase interleave: %0d cycles to the last group of context 0, %0d idle, %0d switches",
             span, gaps, switches);
    if (gaps != 0) fail($sformatf("interleaved KV stream has %0d idle cycles", gaps));
    if (switches < 16)
      fail($sformatf("only %0d context switches while context 0 trickled", switches));
    drain("interleave");

    // Stall: context 0 stops halfway through a QK on groups written 300 cycles later, and context
    // 1 runs whole instructions meanwhile
    waits_before   = wait_cycles;
    late_pct       = 100;
    late_mode      = LATE_SPACED;
    late_lo        = 300;
    late_hi        = 0;
    late_first_reg = 2;
    start          = cycle;
    do_qk(0, fmts[0], 4, MODE_NORMAL);
    held           = newest(0);
    late_pct       = 0;
    late_first_reg = 0;
    others.delete();
    for (int k = 0; k < 6; k++) begin
      if (k % 2 == 0) do_qk(1, fmts[1], 4, MODE_NORMAL);
      else do_pv(1, fmts[1], 4, MODE_NORMAL);
      others.push_back(newest(1));
    end
    drain("stall");
    foreach (others[i]) begin
      if (!others[i].done || others[i].done_cycle >= start + 300) begin
        fail($sformatf("context 1 instruction %0d waited for the stalled context", others[i].id));
      end
    end
    if (!held.done || held.done_cycle < start + 300) fail("stalled QK did not wait for its groups");
    $display(
        "phase stall: context 1 done by cycle %0d, stalled QK done %0d cycles after start, %0d waiting cycles",
        others[$].done_cycle - start, held.done_cycle - start, wait_cycles - waits_before);
    if (wait_cycles - waits_before < 250) fail("wait counter missed the stall");

    // Rescale factors at and past the edges of the rule, on nonzero accumulators
    forced_factor = '{
        32'h7fc0_0000,
        32'hffa0_0001,
        32'h7f80_0000,
        32'hff80_0000,
        32'h0040_0000,
        32'hbf00_0000,
        32'h406c_cccd,
        32'hc396_0000
    };
    set_up(0, fmts[0]);
    do_pv(0, fmts[0], 4, MODE_NORMAL);
    force_factors = 1'b1;
    do_rescale(0, fmts[0], 1'b1);
    force_factors = 1'b0;
    do_pv(0, fmts[0], 4, MODE_NORMAL);
    for (int slice = 0; slice < ACC_SLICES; slice += 4) begin
      do_accrd(0, fmts[0], slice, (ACC_SLICES - slice > 4) ? 4 : ACC_SLICES - slice);
    end
    drain("rescale factors");

    // Two PVs back to back on one context. In the large build a row comes back every two
    // cycles, so the second PV takes rows from the write register.
    set_up(0, fmts[0]);
    drain("pv pair setup");
    begin
      int fwd_before;
      fwd_before = fwd_align_cnt[elk_mac_pkg::SLOT_PV];
      record_start();
      do_pv(0, fmts[0], 4, MODE_NORMAL);
      do_pv(0, fmts[0], 4, MODE_NORMAL);
      wait_idle();
      rec_on = 1'b0;
      grant_gaps(-1, gaps, switches, span);
      if (gaps != 0) fail($sformatf("PV pair has %0d idle cycles", gaps));
      if (ACC_ROWS < 3 && fwd_align_cnt[elk_mac_pkg::SLOT_PV] == fwd_before)
        fail("no PV row was forwarded in the PV pair");
      read_all(0, fmts[0]);
      drain("pv pair");
      $display("phase pv pair: %0d PV rows forwarded, %0d errors",
               fwd_align_cnt[elk_mac_pkg::SLOT_PV] - fwd_before, errors);
    end

    // A RESCALE between two PVs of context 0 while the QK of context 1 streams, its groups
    // arriving every third cycle
    set_up(1, fmts[1]);
    drain("rescale interleave setup");
    record_start();
    late_pct  = 100;
    late_mode = LATE_SPACED;
    late_lo   = 2;
    late_hi   = 3;
    do_qk(1, fmts[1], 4, MODE_NORMAL);
    late_pct = 0;
    do_pv(0, fmts[0], 4, MODE_NORMAL);
    do_rescale(0, fmts[0], 1'b0);
    do_pv(0, fmts[0], 4, MODE_NORMAL);
    wait_idle();
    rec_on = 1'b0;
    if (!slot_between(0, elk_mac_pkg::SLOT_RESCALE, 1, elk_mac_pkg::SLOT_QK))
      fail("RESCALE rows were not interleaved with the other context's QK");
    read_all(0, fmts[0]);
    drain("rescale interleave");
    $display("phase rescale interleave: %0d errors", errors);

    // Readout of context 1 while the PV of context 0 streams. Context 1 first ends a PV on its
    // last row and reads that row in the next cycle.
    begin
      int fwd_before;
      int late_slice;
      late_slice = (128 - GB) * 4 / RB;
      fwd_before = fwd_acc_cnt[elk_mac_pkg::SLOT_ACCRD];
      do_pv(1, fmts[1], legal_nreg(fmts[1]), MODE_NORMAL);
      do_accrd(1, fmts[1], late_slice, 1);
      drain("readout after pv");
      if (fwd_acc_cnt[elk_mac_pkg::SLOT_ACCRD] == fwd_before)
        fail("readout right after the PV did not take the row from the write register");
      record_start();
      late_pct  = 100;
      late_mode = LATE_SPACED;
      late_lo   = 2;
      late_hi   = 3;
      do_pv(0, fmts[0], 4, MODE_NORMAL);
      late_pct = 0;
      read_all(1, fmts[1]);
      wait_idle();
      rec_on = 1'b0;
      if (!slot_between(1, elk_mac_pkg::SLOT_ACCRD, 0, elk_mac_pkg::SLOT_PV))
        fail("readout slots were not interleaved with the other context's PV");
      read_all(0, fmts[0]);
      drain("readout interleave");
      $display("phase readout interleave: %0d readout rows forwarded late, %0d errors",
               fwd_acc_cnt[elk_mac_pkg::SLOT_ACCRD] - fwd_before, errors);
    end

    // A RESCALE by every kind of factor of the rescale rule, each on special accumulators
    begin
      bit [31:0] specials[$];
      specials = '{
          32'h7fc0_0000,  // NaN
          32'hffa0_0001,  // NaN, other payload
          32'h0000_0000,  // +0
          32'h8000_0000,  // -0
          32'h0040_0000,  // subnormal
          32'h8000_0001,  // negative subnormal
          32'h7f80_0000,  // +infinity
          32'hff80_0000,  // -infinity
          32'h406c_cccd,  // 3.7
          32'hbf00_0000,  // -0.5
          32'hc396_0000,  // -300.0
          32'h4396_0000,  // 300.0
          32'h4e6e_6b28,  // 1.0e9
          32'h42fe_0000  // 127.0
      };
      set_up(0, fmts[0]);
      do_pv(0, fmts[0], 4, MODE_SPECIAL);
      do_pv(0, fmts[0], 4, MODE_TINY);
      foreach (specials[i]) begin
        for (int h = 0; h < 8; h++) forced_factor[h] = specials[i];
        force_factors = 1'b1;
        do_rescale(0, fmts[0], 1'b1);
        force_factors = 1'b0;
        read_all(0, fmts[0]);
        if (i % 4 == 3) do_pv(0, fmts[0], 4, MODE_WIDE);
      end
      drain("rescale specials");
      $display("phase rescale specials: %0d factors, %0d errors", specials.size(), errors);
    end

    // Flush of a context whose slot is mid-instruction, with a PV queued behind it
    late_pct       = 100;
    late_first_reg = 2;
    late_lo        = 100000;
    do_qk(0, fmts[0], 4, MODE_NORMAL);
    late_first_reg = 0;
    do_pv(0, fmts[0], 4, MODE_NORMAL);
    late_pct = 0;
    fork
      begin
        for (int k = 0; k < 6; k++) begin
          if (k % 2 == 0) do_qk(1, fmts[1], 4, MODE_NORMAL);
          else do_pv(1, fmts[1], 4, MODE_NORMAL);
        end
      end
      begin
        repeat (40) @(negedge clk);
        flush_now(0);
      end
    join
    drain("flush mid-instruction");
    retire_killed();
    ctx_dead[0] = 1'b0;
    if (credits[0] != MAC_SLOT_DEPTH) fail("credits of the flushed context not full");

    // Flush of a context whose slot waits on its first group and its probabilities
    late_pct  = 100;
    late_mode = LATE_RANDOM;
    late_lo   = 100000;
    late_hi   = 100000;
    do_pv(0, fmts[0], 4, MODE_NORMAL);
    do_qk(0, fmts[0], 4, MODE_NORMAL);
    late_pct = 0;
    do_qk(1, fmts[1], 4, MODE_NORMAL);
    repeat (30) @(posedge clk);
    if (!cnt_wait) fail("waiting slot not counted");
    @(negedge clk);
    flush_now(0);
    drain("flush waiting");
    retire_killed();
    ctx_dead[0] = 1'b0;
    repeat (4) @(posedge clk);
    if (cnt_wait) fail("flushed slot still counted as waiting");
    if (credits[0] != MAC_SLOT_DEPTH) fail("credits of the flushed context not full");
    late_lo = 1;
    late_hi = 40;

    // Flush of a context whose score and readout writes are held by the write port
    begin
      int stale_before;
      stale_before = stale_writes;
      wr_pct = 0;
      do_qk(0, fmts[0], 4, MODE_NORMAL);
      do_accrd(0, fmts[0], 0, 4);
      do_qk(1, fmts[1], 4, MODE_NORMAL);
      while (!(wr_valid && int'(wr.ctx) == 0)) @(negedge clk);
      repeat (20) @(negedge clk);
      flush_now(0);
      wr_pct = 100;
      drain("flush held writes");
      retire_killed();
      ctx_dead[0] = 1'b0;
      if (stale_writes == stale_before) fail("held write of the flushed context not seen");
    end

    // The flushed context starts again and every result still matches
    for (int c = 0; c < NUM_CTX; c++) plan_run(c, fmts[(c+2)%3], MODE_NORMAL, 2, 1'b1);
    run_programs();
    drain("after directed flush");
    $display("phase directed flush: %0d flushed, %0d stale writes dropped, %0d errors",
             killed_count, stale_writes, errors);

    // Flush one context in the middle of its instructions, with late groups
    mask_pct  = 30;
    aux_pct   = 80;
    wr_pct    = 70;
    gap_max   = 2;
    late_pct  = 30;
    late_mode = LATE_RANDOM;
    // The first rounds flush in the very cycle a group of the victim is issued.
    for (int round = 0; round < 20; round++) begin
      int victim;
      victim = $urandom_range(NUM_CTX - 1);
      for (int c = 0; c < NUM_CTX; c++) ctx_dead[c] = 1'b0;
      for (int c = 0; c < NUM_CTX; c++) plan_run(c, fmts[(c+round)%3], MODE_NORMAL, 2, 1'b0);
      fork
        run_programs();
        flush_after(victim, (round < 10) ? 0 : $urandom_range(12), $urandom_range(80));
      join
      drain("flush");
      retire_killed();
    end
    for (int c = 0; c < NUM_CTX; c++) ctx_dead[c] = 1'b0;
    late_pct = 0;

    // After the flush every context starts again from a clean state
    for (int c = 0; c < NUM_CTX; c++) plan_run(c, fmts[c%3], MODE_SPECIAL, 2, 1'b1);
    run_programs();
    drain("after flush");

    // Half the QKs of the tree cases are masked, so masked and unmasked roots meet.
    mask_pct = 50;

    // R32: roots of trees of different depths. The last groups of two QKs in different formats
    // are written from 8 cycles apart in one order to 8 in the other, which puts their reads at
    // the KV port one tree level (2 cycles) apart among others.
    aux_pct  = 100;
    wr_pct   = 100;
    gap_max  = 0;
    late_pct = 0;
    begin
      elk_kv_fmt_e pairs     [3]   [2];
      int          fewest    [3];
      int          most      [3];
      int          seen      [int];
      longint      picks     [$];
      int          latency   [$];
      string       distances;
      pairs = '{'{KV_BF16, KV_INT8}, '{KV_BF16, KV_FP8}, '{KV_INT8, KV_FP8}};
      foreach (fewest[f]) begin
        fewest[f] = 1 << 30;
        most[f]   = 0;
      end
      foreach (pairs[p]) begin
        set_up(0, pairs[p][0]);
        set_up(1, pairs[p][1]);
        drain("tree roots setup");
        seen.delete();
        for (int offset = -8; offset <= 8; offset++) begin
          tree_roots({0, 1}, {(offset < 0) ? -offset : 0, (offset > 0) ? offset : 0},
                     data_mode_e'((offset + 8) % 5), picks, latency);
          seen[int'(picks[1]-picks[0])]++;
          foreach (latency[i]) begin
            int f;
            f = int'(ctx_fmt[i]);
            if (latency[i] < 0) continue;
            if (latency[i] < fewest[f]) fewest[f] = latency[i];
            if (latency[i] > most[f]) most[f] = latency[i];
          end
        end
        drain("tree roots");
        distances = "";
        foreach (seen[d]) distances = {distances, $sformatf(" %0d", d)};
        $display("phase tree roots %s then %s: last reads apart by%s cycles, %0d errors",
                 pairs[p][0].name(), pairs[p][1].name(), distances, errors);
        if (!seen.exists(2) || !seen.exists(-2)) begin
          fail($sformatf(
               "last reads of %s and %s never one tree level apart",
               pairs[p][0].name(),
               pairs[p][1].name()
               ));
        end
      end

      // Three formats at once, BF16 first
      if (NUM_CTX >= 3) begin
        for (int c = 0; c < 3; c++) set_up(c, fmts[c]);
        drain("tree roots setup");
        for (int step = 1; step <= 3; step++) begin
          tree_roots({0, 1, 2}, {0, 2 * step, 4 * step}, MODE_NORMAL, picks, latency);
          $display("phase tree roots BF16, FP8, INT8: last reads in cycles +0 +%0d +%0d",
                   picks[1] - picks[0], picks[2] - picks[0]);
        end
        drain("tree roots three");
      end
      distances = "";
      foreach (fewest[f]) begin
        elk_kv_fmt_e fmt;
        fmt = elk_kv_fmt_e'(f);
        distances = {distances, $sformatf(" %s %0d-%0d", fmt.name(), fewest[f], most[f])};
      end
      $display("phase tree roots: last group read to first score write,%s cycles", distances);
    end

    // A flush of one context while both its tree and another context's tree hold half a token,
    // with the survivor's second half read from 4 cycles before the flush to 8 after it
    begin
      int seen[int];
      int cases;
      int stale_total;
      string distances;
      seen.delete();
      cases = 0;
      stale_total = 0;
      foreach (fmts[s]) begin
        foreach (fmts[v]) begin
          int survivor;
          int victim;
          survivor = cases % 2;
          victim   = 1 - survivor;
          set_up(survivor, fmts[s]);
          set_up(victim, fmts[v]);
          drain("tree flush setup");
          for (int delay = -4; delay <= 8; delay++) begin
            int distance;
            int stale;
            tree_flush(survivor, victim, delay, distance, stale);
            seen[distance]++;
            stale_total += stale;
          end
          cases++;
        end
      end
      drain("tree flush");
      distances = "";
      foreach (seen[d]) distances = {distances, $sformatf(" %0d", d)};
      $display("phase tree flush: %0d format pairs, %0d stale write requests, %0d errors", cases,
               stale_total, errors);
      $display("phase tree flush: survivor's second half read at%s cycles from the flush",
               distances);
    end
    aux_pct  = 80;
    wr_pct   = 70;
    gap_max  = 2;
    mask_pct = 0;

    // Reset in the middle of traffic, then an instruction in the first cycle out of reset
    for (int c = 0; c < NUM_CTX; c++) plan_run(c, fmts[c%3], MODE_NORMAL, 2, 1'b0);
    fork
      run_programs();
      repeat ($urandom_range(200, 60)) @(negedge clk);
    join_any
    disable fork;
    @(negedge clk);
    rst_n <= 1'b0;
    mi_valid <= 1'b0;
    late_q.delete();
    bit_q.delete();
    written = '1;
    foreach (credits[c]) credits[c] = MAC_SLOT_DEPTH;
    by_rob.delete();
    owner.delete();
    foreach (reg_busy[i]) reg_busy[i] = 0;
    for (int c = 0; c < NUM_CTX; c++) plan[c].delete();
    repeat (3) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    gap_max = 0;
    for (int c = 0; c < NUM_CTX; c++) plan_run(c, fmts[(c+1)%3], MODE_NORMAL, 2, 1'b1);
    run_programs();
    drain("after reset");
    $display("phase reset: %0d errors", errors);

    // Lane clocks fall soon after the last completion
    idle_cycles = 0;
    while ((|lane_en) && idle_cycles < 100) begin
      @(posedge clk);
      idle_cycles++;
    end
    if (last_en_cycle - last_cpl_cycle > 16 || |lane_en) begin
      fail($sformatf(
           "lane enables still high %0d cycles after the last completion",
           last_en_cycle - last_cpl_cycle
           ));
    end
    $display("last completion in cycle %0d, lane enables low from cycle %0d", last_cpl_cycle,
             last_en_cycle + 1);

    $display("%0d instructions sent, %0d completed, %0d flushed, %0d MACs counted", sent,
             completed, killed_count, macs_counted);
    $display("%0d stale writes dropped by the register-file model", stale_writes);
    $display("%0d masked QKs", masked_count);
    $display("checked words: %0d NaN, %0d infinite, %0d zero, %0d near the flush limit", seen_nan,
             seen_inf, seen_zero, seen_tiny);
    if (errors == 0) begin
      $display("PASS tb_mac (%0d lanes)", NUM_LANES);
      $finish;
    end else begin
      $display("FAIL tb_mac (%0d lanes): %0d errors", NUM_LANES, errors);
      $fatal(1, "tb_mac failed");
    end
  end

  initial begin
    #(2 * WATCHDOG);
    $display("FAIL tb_mac: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

endmodule
