`include "elk_assert.svh"

module tb_vrf;
  import elk_pkg::*;

  localparam int NUM_CYCLES = 20000;
  localparam int NUM_READERS = 5;  // MAC KV, ALU A, ALU B, MAC aux, scatter
  localparam int NUM_WRITERS = 3;  // drain, MAC, ALU
  localparam int BANKS = 4;
  localparam int CLEAR_CYCLES = (NUM_PREGS + MAX_GROUP_REGS - 1) / MAX_GROUP_REGS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic                                                     clr_valid;
  logic          [MAX_GROUP_REGS-1:0]                       clr_mask;
  logic          [MAX_GROUP_REGS-1:0][        PREG_W-1:0]   clr_preg;
  logic          [     NUM_PREGS-1:0]                       set;
  logic                                                     flush_valid;
  logic          [         CTX_W-1:0]                       flush_ctx;
  logic          [       NUM_CTX-1:0][       EPOCH_W-1:0]   epoch;
  logic                                                     gw_valid;
  elk_vrf_wr_t                                              gw;
  logic                                                     mw_valid;
  elk_vrf_ewr_t                                             mw;
  logic                                                     mw_ready;
  logic                                                     aw_valid;
  elk_vrf_ewr_t                                             aw;
  logic                                                     aw_ready;
  logic          [   NUM_READERS-1:0]                       rd_valid;
  elk_vrf_addr_t [   NUM_READERS-1:0]                       rd_addr;
  logic          [   NUM_READERS-1:0]                       rd_gnt;
  logic          [   NUM_READERS-1:0]                       rd_rvalid;
  logic          [   NUM_READERS-1:0][       GROUP_W-1:0]   rd_rdata;
  logic          [     NUM_PREGS-1:0][GROUPS_PER_REG-1:0]   written;
  logic          [     NUM_PREGS-1:0]                       reg_written;
  logic          [NUM_VRF_WRITERS-1:0]                      wr_done_valid;
  elk_vrf_addr_t [NUM_VRF_WRITERS-1:0]                      wr_done;
  logic          [               2:0]                       cnt_rd;

  elk_vrf dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clr_valid_i    (clr_valid),
      .clr_mask_i     (clr_mask),
      .clr_preg_i     (clr_preg),
      .set_i          (set),
      .flush_valid_i  (flush_valid),
      .flush_ctx_i    (flush_ctx),
      .epoch_i        (epoch),
      .gw_valid_i     (gw_valid),
      .gw_i           (gw),
      .mw_valid_i     (mw_valid),
      .mw_i           (mw),
      .mw_ready_o     (mw_ready),
      .aw_valid_i     (aw_valid),
      .aw_i           (aw),
      .aw_ready_o     (aw_ready),
      .mkv_valid_i    (rd_valid[0]),
      .mkv_addr_i     (rd_addr[0]),
      .mkv_gnt_o      (rd_gnt[0]),
      .mkv_rvalid_o   (rd_rvalid[0]),
      .mkv_rdata_o    (rd_rdata[0]),
      .aa_valid_i     (rd_valid[1]),
      .aa_addr_i      (rd_addr[1]),
      .aa_gnt_o       (rd_gnt[1]),
      .aa_rvalid_o    (rd_rvalid[1]),
      .aa_rdata_o     (rd_rdata[1]),
      .ab_valid_i     (rd_valid[2]),
      .ab_addr_i      (rd_addr[2]),
      .ab_gnt_o       (rd_gnt[2]),
      .ab_rvalid_o    (rd_rvalid[2]),
      .ab_rdata_o     (rd_rdata[2]),
      .max_valid_i    (rd_valid[3]),
      .max_addr_i     (rd_addr[3]),
      .max_gnt_o      (rd_gnt[3]),
      .max_rvalid_o   (rd_rvalid[3]),
      .max_rdata_o    (rd_rdata[3]),
      .sc_valid_i     (rd_valid[4]),
      .sc_addr_i      (rd_addr[4]),
      .sc_gnt_o       (rd_gnt[4]),
      .sc_rvalid_o    (rd_rvalid[4]),
      .sc_rdata_o     (rd_rdata[4]),
      .written_o      (written),
      .reg_written_o  (reg_written),
      .wr_done_valid_o(wr_done_valid),
      .wr_done_o      (wr_done),
      .cnt_rd_o       (cnt_rd)
  );

  // MODEL STATE
  logic [GROUP_W-1:0] mem[NUM_PREGS][GROUPS_PER_REG];
  bit written_m[NUM_PREGS][GROUPS_PER_REG];
  bit known_m[NUM_PREGS][GROUPS_PER_REG];  // written with data since reset
  bit target[NUM_PREGS][GROUPS_PER_REG];  // a write to the group is offered and not yet taken
  int epoch_m[NUM_CTX];
  typedef struct {
    int due;
    logic [GROUP_W-1:0] data;
  } rd_exp_t;
  rd_exp_t rd_exp[NUM_READERS][$];
  int cycle;
  int errors;
  bit filling;
  int fill_reg;

  // Coverage of the cases the test must reach
  int n_refused[NUM_READERS];
  int n_one_reg_all_banks;  // four groups of one register granted in one cycle
  int n_group0_all_banks;  // group 0 of four registers granted in one cycle
  int n_five_on_one_bank;
  int n_stale_drop[2];
  int n_flush_drop[2];
  int n_write_lost_bank[2];
  int n_three_banks_written;  // drain, MAC and ALU writes taken in one cycle
  int n_three_banks_read;
  int n_sets;
  elk_vrf_addr_t three_banks[$];  // groups of those writes, to read back

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int bank_of(input int preg, input int group);
    return (group + preg) % BANKS;
  endfunction

  function automatic logic [GROUP_W-1:0] random_data();
    logic [GROUP_W-1:0] d;
    for (int w = 0; w < GROUP_W / 32; w++) d[32*w+:32] = $urandom();
    return d;
  endfunction

  int rd_count_prev = 0;

  // CHECK OF ONE CYCLE
  task automatic check_cycle();
    bit bank_rd_taken[BANKS];
    bit bank_wr_taken[BANKS];
    bit exp_gnt[NUM_READERS];
    bit wr_v[NUM_WRITERS];
    bit wr_stale[NUM_WRITERS];
    bit exp_take[NUM_WRITERS];
    elk_vrf_wr_t wr_r[NUM_WRITERS];
    int exp_rd;

    // written bits are registered state
    for (int p = 0; p < NUM_PREGS; p++) begin
      bit all;
      all = 1'b1;
      for (int g = 0; g < GROUPS_PER_REG; g++) begin
        if (written[p][g] != written_m[p][g])
          fail($sformatf("written bit of register %0d group %0d is %0d", p, g, written[p][g]));
        all &= written_m[p][g];
      end
      if (reg_written[p] != all) fail($sformatf("reg_written of register %0d is %0d", p, reg_written[p]));
    end

    // reads: fixed priority per bank, whatever the others want
    for (int b = 0; b < BANKS; b++) bank_rd_taken[b] = 1'b0;
    exp_rd = 0;
    for (int r = 0; r < NUM_READERS; r++) begin
      int b;
      b = bank_of(int'(rd_addr[r].preg), int'(rd_addr[r].group));
      exp_gnt[r] = rd_valid[r] && !bank_rd_taken[b];
      if (exp_gnt[r]) begin
        bank_rd_taken[b] = 1'b1;
        exp_rd++;
      end
      if (rd_gnt[r] != exp_gnt[r])
        fail($sformatf("reader %0d grant %0d, expected %0d", r, rd_gnt[r], exp_gnt[r]));
      if (rd_valid[r] && !exp_gnt[r]) n_refused[r]++;
      if (exp_gnt[r]) begin
        rd_exp_t e;
        if (!written_m[rd_addr[r].preg][rd_addr[r].group]) fail("testbench read an unwritten group");
        e.due  = cycle + VRF_RD_LAT;
        e.data = mem[rd_addr[r].preg][rd_addr[r].group];
        rd_exp[r].push_back(e);
      end
    end
    // the count of granted reads leaves a cycle late
    if (int'(cnt_rd) != rd_count_prev)
      fail($sformatf("read count %0d, expected %0d", cnt_rd, rd_count_prev));
    rd_count_prev = exp_rd;
    if (exp_gnt[0] && exp_gnt[1] && exp_gnt[2] && exp_gnt[3]) begin
      bit same;
      bit group0;
      same = 1'b1;
      group0 = 1'b1;
      for (int r = 1; r < 4; r++) same &= (rd_addr[r].preg == rd_addr[0].preg);
      for (int r = 0; r < 4; r++) group0 &= (rd_addr[r].group == '0);
      if (same) n_one_reg_all_banks++;
      if (group0) n_group0_all_banks++;
    end
    if (&rd_valid) begin
      bit one_bank;
      one_bank = 1'b1;
      for (int r = 1; r < NUM_READERS; r++) begin
        one_bank &= (bank_of(int'(rd_addr[r].preg), int'(rd_addr[r].group)) ==
                     bank_of(int'(rd_addr[0].preg), int'(rd_addr[0].group)));
      end
      if (one_bank) n_five_on_one_bank++;
    end

    // read data, VRF_RD_LAT cycles after the grant
    for (int r = 0; r < NUM_READERS; r++) begin
      bit due;
      due = (rd_exp[r].size() > 0) && (rd_exp[r][0].due == cycle);
      if (rd_rvalid[r] != due) fail($sformatf("reader %0d rvalid %0d, expected %0d", r, rd_rvalid[r], due));
      if (due) begin
        rd_exp_t e;
        e = rd_exp[r].pop_front();
        if (rd_rdata[r] !== e.data) fail($sformatf("reader %0d data differs", r));
      end
    end

    // writes: drain, MAC, ALU; stale MAC and ALU writes are taken and dropped
    wr_v[0] = gw_valid;
    wr_r[0] = gw;
    wr_stale[0] = 1'b0;
    wr_v[1] = mw_valid;
    wr_r[1] = mw.wr;
    wr_stale[1] = (int'(mw.epoch) != epoch_m[mw.ctx] % (1 << EPOCH_W)) ||
                  (flush_valid && (mw.ctx == flush_ctx));
    wr_v[2] = aw_valid;
    wr_r[2] = aw.wr;
    wr_stale[2] = (int'(aw.epoch) != epoch_m[aw.ctx] % (1 << EPOCH_W)) ||
                  (flush_valid && (aw.ctx == flush_ctx));
    for (int b = 0; b < BANKS; b++) bank_wr_taken[b] = 1'b0;
    for (int w = 0; w < NUM_WRITERS; w++) begin
      int b;
      b = bank_of(int'(wr_r[w].preg), int'(wr_r[w].group));
      exp_take[w] = wr_v[w] && !wr_stale[w] && !bank_wr_taken[b];
      if (exp_take[w]) bank_wr_taken[b] = 1'b1;
      if (wr_done_valid[w] != exp_take[w])
        fail($sformatf("writer %0d done %0d, expected %0d", w, wr_done_valid[w], exp_take[w]));
      if (exp_take[w] && ((wr_done[w].preg != wr_r[w].preg) || (wr_done[w].group != wr_r[w].group)))
        fail($sformatf("writer %0d bypass address differs", w));
      if ((w > 0) && wr_v[w] && !wr_stale[w] && !exp_take[w]) n_write_lost_bank[w-1]++;
    end
    if (exp_take[0] && exp_take[1] && exp_take[2]) begin
      n_three_banks_written++;
      for (int w = 0; w < NUM_WRITERS; w++) begin
        elk_vrf_addr_t a;
        a.preg = wr_r[w].preg;
        a.group = wr_r[w].group;
        three_banks.push_back(a);
      end
    end
    if (gw_valid && !exp_take[0]) fail("drain write refused");
    if (mw_valid && (mw_ready != (exp_take[1] || wr_stale[1]))) fail($sformatf("mw_ready %0d", mw_ready));
    if (aw_valid && (aw_ready != (exp_take[2] || wr_stale[2]))) fail($sformatf("aw_ready %0d", aw_ready));
    for (int w = 1; w < NUM_WRITERS; w++) begin
      if (wr_v[w] && wr_stale[w]) begin
        if (flush_valid && ((w == 1) ? (mw.ctx == flush_ctx) : (aw.ctx == flush_ctx)))
          n_flush_drop[w-1]++;
        else n_stale_drop[w-1]++;
      end
    end

    // model update: clears, then accepted writes
    if (clr_valid) begin
      for (int k = 0; k < MAX_GROUP_REGS; k++) begin
        if (clr_mask[k]) begin
          for (int g = 0; g < GROUPS_PER_REG; g++) written_m[clr_preg[k]][g] = 1'b0;
        end
      end
    end
    for (int w = 0; w < NUM_WRITERS; w++) begin
      if (exp_take[w]) begin
        written_m[wr_r[w].preg][wr_r[w].group] = 1'b1;
        known_m[wr_r[w].preg][wr_r[w].group] = 1'b1;
        mem[wr_r[w].preg][wr_r[w].group] = wr_r[w].data;
      end
      if (wr_v[w] && (exp_take[w] || wr_stale[w])) target[wr_r[w].preg][wr_r[w].group] = 1'b0;
    end
    for (int p = 0; p < NUM_PREGS; p++) begin
      if (set[p]) begin
        n_sets++;
        for (int g = 0; g < GROUPS_PER_REG; g++) written_m[p][g] = 1'b1;
      end
    end
    if (flush_valid) epoch_m[flush_ctx]++;
  endtask

  // NEXT INPUTS
  // A random unwritten group with no write offered, or -1.
  function automatic int pick_unwritten();
    for (int tries = 0; tries < 16; tries++) begin
      int p;
      int g;
      p = $urandom_range(0, NUM_PREGS - 1);
      g = $urandom_range(0, GROUPS_PER_REG - 1);
      if (!written_m[p][g] && !target[p][g]) return p * GROUPS_PER_REG + g;
    end
    return -1;
  endfunction

  function automatic int pick_written();
    for (int tries = 0; tries < 16; tries++) begin
      int p;
      int g;
      p = $urandom_range(0, NUM_PREGS - 1);
      g = $urandom_range(0, GROUPS_PER_REG - 1);
      if (written_m[p][g]) return p * GROUPS_PER_REG + g;
    end
    return -1;
  endfunction

  function automatic bit reg_busy(input int p);
    for (int g = 0; g < GROUPS_PER_REG; g++) if (target[p][g]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drive_next();
    bit cleared;
    bit flush_now;
    int flush_to;
    int pattern;

    // flush and epochs; the epoch moves in the cycle after the flush
    for (int c = 0; c < NUM_CTX; c++) epoch[c] <= EPOCH_W'(epoch_m[c]);
    flush_now = !filling && ($urandom_range(0, 29) == 0);
    flush_to = $urandom_range(0, NUM_CTX - 1);
    flush_valid <= flush_now;
    flush_ctx <= CTX_W'(flush_to);

    // drain: never refused
    gw_valid <= 1'b0;
    if (filling) begin
      if ((cycle >= CLEAR_CYCLES) && (fill_reg < NUM_PREGS * GROUPS_PER_REG)) begin
        gw_valid <= 1'b1;
        gw.preg <= PREG_W'(fill_reg / GROUPS_PER_REG);
        gw.group <= GRP_W'(fill_reg % GROUPS_PER_REG);
        gw.data <= random_data();
        fill_reg++;
      end
    end else if ($urandom_range(0, 2) == 0) begin
      int a;
      a = pick_unwritten();
      if (a >= 0) begin
        gw_valid <= 1'b1;
        gw.preg <= PREG_W'(a / GROUPS_PER_REG);
        gw.group <= GRP_W'(a % GROUPS_PER_REG);
        gw.data <= random_data();
        target[a/GROUPS_PER_REG][a%GROUPS_PER_REG] = 1'b1;
      end
    end

    // MAC and ALU writes, held until ready; some carry a stale epoch
    for (int w = 1; w < NUM_WRITERS; w++) begin
      bit held;
      held = (w == 1) ? (mw_valid && !mw_ready) : (aw_valid && !aw_ready);
      if (!held) begin
        elk_vrf_ewr_t e;
        int a;
        bit go;
        go = 1'b0;
        a  = -1;
        if (!filling && ($urandom_range(0, 1) == 0)) a = pick_unwritten();
        if (a >= 0) begin
          go = 1'b1;
          e.ctx = CTX_W'($urandom_range(0, NUM_CTX - 1));
          e.epoch = EPOCH_W'(epoch_m[e.ctx] + (($urandom_range(0, 9) == 0) ? 1 : 0));
          e.wr.preg = PREG_W'(a / GROUPS_PER_REG);
          e.wr.group = GRP_W'(a % GROUPS_PER_REG);
          e.wr.data = random_data();
          target[a/GROUPS_PER_REG][a%GROUPS_PER_REG] = 1'b1;
        end else begin
          e = '0;
        end
        if (w == 1) begin
          mw_valid <= go;
          mw <= e;
        end else begin
          aw_valid <= go;
          aw <= e;
        end
      end
    end

    // clears of registers with no write offered and none about to be
    cleared = 1'b0;
    clr_valid <= 1'b0;
    clr_mask  <= '0;
    if (filling && (cycle < CLEAR_CYCLES)) begin
      clr_valid <= 1'b1;
      for (int k = 0; k < MAX_GROUP_REGS; k++) begin
        int p;
        p = cycle * MAX_GROUP_REGS + k;
        clr_mask[k] <= (p < NUM_PREGS);
        clr_preg[k] <= PREG_W'((p < NUM_PREGS) ? p : 0);
      end
    end else if (!filling && ($urandom_range(0, 3) == 0)) begin
      logic [MAX_GROUP_REGS-1:0] mask;
      logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] regs;
      int n;
      mask = '0;
      regs = '0;
      n = $urandom_range(1, MAX_GROUP_REGS);
      for (int k = 0; k < n; k++) begin
        int p;
        p = $urandom_range(0, NUM_PREGS - 1);
        if (!reg_busy(p)) begin
          mask[k] = 1'b1;
          regs[k] = PREG_W'(p);
        end
      end
      clr_valid <= (mask != '0);
      cleared = (mask != '0);
      clr_mask  <= mask;
      clr_preg  <= regs;
    end

    // written bits set for a register with data and no write offered, as after a flush
    set <= '0;
    if (!filling && !cleared && ($urandom_range(0, 7) == 0)) begin
      int p;
      bit ok;
      p = $urandom_range(0, NUM_PREGS - 1);
      ok = !reg_busy(p);
      for (int g = 0; g < GROUPS_PER_REG; g++) ok &= known_m[p][g];
      if (ok) set[p] <= 1'b1;
    end

    // reads of written groups; now and then one of the patterns the banks are built for
    rd_valid <= '0;
    if (!filling) begin
      pattern = $urandom_range(0, 19);
      if (three_banks.size() >= NUM_WRITERS) begin
        // the groups of the last three-bank write, on ALU A, ALU B and MAC aux
        bit all;
        all = 1'b1;
        for (int r = 1; r <= NUM_WRITERS; r++) begin
          elk_vrf_addr_t a;
          a = three_banks.pop_front();
          rd_valid[r] <= written_m[a.preg][a.group];
          rd_addr[r] <= a;
          all &= written_m[a.preg][a.group];
        end
        three_banks.delete();
        if (all) n_three_banks_read++;
      end else if (pattern == 0) begin
        // four groups of one register on the four banks
        int p;
        p = $urandom_range(0, NUM_PREGS - 1);
        for (int r = 0; r < 4; r++) begin
          rd_valid[r] <= written_m[p][r];
          rd_addr[r].preg <= PREG_W'(p);
          rd_addr[r].group <= GRP_W'(r);
        end
      end else if (pattern == 1) begin
        // group 0 of four consecutive registers, the one-group softmax steps
        int p;
        p = $urandom_range(0, NUM_PREGS - 4);
        for (int r = 0; r < 4; r++) begin
          rd_valid[r] <= written_m[p+r][0];
          rd_addr[r].preg <= PREG_W'(p + r);
          rd_addr[r].group <= '0;
        end
      end else if (pattern == 2) begin
        // every reader on one bank
        int b;
        b = $urandom_range(0, BANKS - 1);
        for (int r = 0; r < NUM_READERS; r++) begin
          int p;
          int g;
          p = $urandom_range(0, NUM_PREGS - 1);
          g = (b - p % BANKS + BANKS) % BANKS;
          rd_valid[r] <= written_m[p][g];
          rd_addr[r].preg <= PREG_W'(p);
          rd_addr[r].group <= GRP_W'(g);
        end
      end else begin
        for (int r = 0; r < NUM_READERS; r++) begin
          int a;
          a = ($urandom_range(0, 2) != 0) ? pick_written() : -1;
          rd_valid[r] <= (a >= 0);
          if (a >= 0) begin
            rd_addr[r].preg <= PREG_W'(a / GROUPS_PER_REG);
            rd_addr[r].group <= GRP_W'(a % GROUPS_PER_REG);
          end
        end
      end
    end
  endtask

  // Each write port writes one bank a cycle, so three banks is the most the writes can reach.
  `ELK_COVER(cover_three_bank_writes, &wr_done_valid, clk, rst_n)

  always @(posedge clk) begin
    if (rst_n) begin
      check_cycle();
      if (filling && (fill_reg >= NUM_PREGS * GROUPS_PER_REG) && !gw_valid) filling = 1'b0;
      drive_next();
      cycle++;
    end
  end

  // MAIN
  initial begin
    errors = 0;
    cycle = 0;
    fill_reg = 0;
    filling = 1'b1;
    for (int p = 0; p < NUM_PREGS; p++) begin
      for (int g = 0; g < GROUPS_PER_REG; g++) begin
        written_m[p][g] = 1'b1;  // reset value
        known_m[p][g] = 1'b0;
        target[p][g] = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CTX; c++) epoch_m[c] = 0;
    clr_valid = 1'b0;
    clr_mask = '0;
    clr_preg = '0;
    set = '0;
    n_sets = 0;
    flush_valid = 1'b0;
    flush_ctx = '0;
    epoch = '0;
    gw_valid = 1'b0;
    gw = '0;
    mw_valid = 1'b0;
    mw = '0;
    aw_valid = 1'b0;
    aw = '0;
    rd_valid = '0;
    rd_addr = '0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == NUM_CYCLES);
    @(posedge clk);
    for (int r = 0; r < NUM_READERS; r++) begin
      if (rd_exp[r].size() > VRF_RD_LAT) fail($sformatf("reader %0d owes data", r));
    end

    $display("refused reads by reader %0d %0d %0d %0d %0d", n_refused[0], n_refused[1],
             n_refused[2], n_refused[3], n_refused[4]);
    $display("one register on four banks %0d, group 0 of four registers %0d, five readers on one bank %0d",
             n_one_reg_all_banks, n_group0_all_banks, n_five_on_one_bank);
    $display("dropped MAC writes: stale %0d, flushed %0d; ALU: stale %0d, flushed %0d; bank lost %0d %0d",
             n_stale_drop[0], n_flush_drop[0], n_stale_drop[1], n_flush_drop[1],
             n_write_lost_bank[0], n_write_lost_bank[1]);
    $display("drain, MAC and ALU writes in one cycle %0d, read back %0d", n_three_banks_written,
             n_three_banks_read);
    if (n_refused[0] != 0) fail("a KV read was refused");
    if ((n_one_reg_all_banks == 0) || (n_group0_all_banks == 0) || (n_five_on_one_bank == 0))
      fail("a bank pattern was not reached");
    if ((n_stale_drop[0] == 0) || (n_stale_drop[1] == 0) || (n_flush_drop[0] == 0) ||
        (n_flush_drop[1] == 0))
      fail("an epoch drop was not reached");
    if ((n_write_lost_bank[0] == 0) || (n_write_lost_bank[1] == 0)) fail("no write lost its bank");
    if ((n_three_banks_written == 0) || (n_three_banks_read == 0))
      fail("no three-bank write was read back");
    $display("written bits set without a write %0d", n_sets);
    if (n_sets == 0) fail("no written bits were set without a write");
    if (errors == 0) $display("PASS tb_vrf");
    else $display("FAIL tb_vrf: %0d errors, first ones above", errors);
    $finish;
  end

endmodule
