// Vector register file of four skewed banks.
module elk_vrf
  import elk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                  clr_valid_i,
    input logic [MAX_GROUP_REGS-1:0]             clr_mask_i,
    input logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] clr_preg_i,
    input logic [               NUM_PREGS-1:0] set_i,  // registers whose producer was discarded

    input logic                            flush_valid_i,
    input logic [  CTX_W-1:0]              flush_ctx_i,
    input logic [NUM_CTX-1:0][EPOCH_W-1:0] epoch_i,

    input  logic         gw_valid_i,
    input  elk_vrf_wr_t  gw_i,
    input  logic         mw_valid_i,
    input  elk_vrf_ewr_t mw_i,
    output logic         mw_ready_o,
    input  logic         aw_valid_i,
    input  elk_vrf_ewr_t aw_i,
    output logic         aw_ready_o,

    input  logic                        mkv_valid_i,
    input  elk_vrf_addr_t               mkv_addr_i,
    output logic                        mkv_gnt_o,
    output logic                        mkv_rvalid_o,
    output logic          [GROUP_W-1:0] mkv_rdata_o,
    input  logic                        aa_valid_i,
    input  elk_vrf_addr_t               aa_addr_i,
    output logic                        aa_gnt_o,
    output logic                        aa_rvalid_o,
    output logic          [GROUP_W-1:0] aa_rdata_o,
    input  logic                        ab_valid_i,
    input  elk_vrf_addr_t               ab_addr_i,
    output logic                        ab_gnt_o,
    output logic                        ab_rvalid_o,
    output logic          [GROUP_W-1:0] ab_rdata_o,
    input  logic                        max_valid_i,
    input  elk_vrf_addr_t               max_addr_i,
    output logic                        max_gnt_o,
    output logic                        max_rvalid_o,
    output logic          [GROUP_W-1:0] max_rdata_o,
    input  logic                        sc_valid_i,
    input  elk_vrf_addr_t               sc_addr_i,
    output logic                        sc_gnt_o,
    output logic                        sc_rvalid_o,
    output logic          [GROUP_W-1:0] sc_rdata_o,

    output logic          [      NUM_PREGS-1:0][GROUPS_PER_REG-1:0] written_o,
    output logic          [      NUM_PREGS-1:0]                     reg_written_o,
    output logic          [NUM_VRF_WRITERS-1:0]                     wr_done_valid_o,
    output elk_vrf_addr_t [NUM_VRF_WRITERS-1:0]                     wr_done_o,

    output logic [2:0] cnt_rd_o
);

  `include "elk_assert.svh"

  localparam int unsigned NUM_READERS = 5;  // in priority order
  localparam int unsigned RD_KV = 0;
  localparam int unsigned RD_ALU_A = 1;
  localparam int unsigned RD_ALU_B = 2;
  localparam int unsigned RD_AUX = 3;
  localparam int unsigned RD_SCATTER = 4;
  localparam int unsigned WR_DRAIN = 0;  // writers in priority order
  localparam int unsigned WR_MAC = 1;
  localparam int unsigned WR_ALU = 2;

  // No port is granted in reset or in the cycle it ends.
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // WRITE PORTS
  // A MAC or ALU write of a squashed instruction is taken and dropped: its epoch is stale, or
  // its context is being flushed in this cycle.
  logic        [NUM_VRF_WRITERS-1:0] wr_valid;
  logic        [NUM_VRF_WRITERS-1:0] wr_stale;
  elk_vrf_wr_t [NUM_VRF_WRITERS-1:0] wr_req;
  logic        [NUM_VRF_WRITERS-1:0] wr_grant;

  assign wr_stale[WR_DRAIN] = 1'b0;
  assign wr_stale[WR_MAC] = (mw_i.epoch != epoch_i[mw_i.ctx]) ||
                            (flush_valid_i && (mw_i.ctx == flush_ctx_i));
  assign wr_stale[WR_ALU] = (aw_i.epoch != epoch_i[aw_i.ctx]) ||
                            (flush_valid_i && (aw_i.ctx == flush_ctx_i));

  assign wr_valid = {aw_valid_i, mw_valid_i, gw_valid_i} & ~wr_stale & {NUM_VRF_WRITERS{run_q}};
  assign wr_req   = {aw_i.wr, mw_i.wr, gw_i};

  // READ PORTS
  logic          [NUM_READERS-1:0] rd_valid;
  elk_vrf_addr_t [NUM_READERS-1:0] rd_addr;
  logic          [NUM_READERS-1:0] rd_grant;

  assign rd_valid = {sc_valid_i, max_valid_i, ab_valid_i, aa_valid_i, mkv_valid_i} &
                    {NUM_READERS{run_q}};
  assign rd_addr  = {sc_addr_i, max_addr_i, ab_addr_i, aa_addr_i, mkv_addr_i};

  // BANK ARBITRATION
  logic [NUM_VRF_WRITERS-1:0][GRP_W-1:0] wr_bank;
  logic [NUM_READERS-1:0][GRP_W-1:0] rd_bank;

  always_comb begin
    for (int writer = 0; writer < NUM_VRF_WRITERS; writer++) begin
      wr_bank[writer] = vrf_bank(wr_req[writer].preg, wr_req[writer].group);
    end
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      rd_bank[reader] = vrf_bank(rd_addr[reader].preg, rd_addr[reader].group);
    end
  end

  logic [NUM_BANKS-1:0]                      bank_we;
  logic [NUM_BANKS-1:0][         PREG_W-1:0] bank_waddr;
  logic [NUM_BANKS-1:0][        GROUP_W-1:0] bank_wdata;
  logic [NUM_BANKS-1:0]                      bank_re;
  logic [NUM_BANKS-1:0][         PREG_W-1:0] bank_raddr;
  logic [NUM_BANKS-1:0][        GROUP_W-1:0] bank_rdata;
  logic [NUM_BANKS-1:0][NUM_VRF_WRITERS-1:0] bank_wr_grant;
  logic [NUM_BANKS-1:0][    NUM_READERS-1:0] bank_rd_grant;

  always_comb begin
    bank_we       = '0;
    bank_waddr    = '0;
    bank_wdata    = '0;
    bank_re       = '0;
    bank_raddr    = '0;
    bank_wr_grant = '0;
    bank_rd_grant = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int writer = 0; writer < NUM_VRF_WRITERS; writer++) begin
        if (!bank_we[bank] && wr_valid[writer] && (wr_bank[writer] == GRP_W'(bank))) begin
          bank_we[bank]               = 1'b1;
          bank_waddr[bank]            = wr_req[writer].preg;
          bank_wdata[bank]            = wr_req[writer].data;
          bank_wr_grant[bank][writer] = 1'b1;
        end
      end
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        if (!bank_re[bank] && rd_valid[reader] && (rd_bank[reader] == GRP_W'(bank))) begin
          bank_re[bank]               = 1'b1;
          bank_raddr[bank]            = rd_addr[reader].preg;
          bank_rd_grant[bank][reader] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    wr_grant = '0;
    rd_grant = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      wr_grant |= bank_wr_grant[bank];
      rd_grant |= bank_rd_grant[bank];
    end
  end

  assign mw_ready_o = wr_grant[WR_MAC] || (mw_valid_i && wr_stale[WR_MAC] && run_q);
  assign aw_ready_o = wr_grant[WR_ALU] || (aw_valid_i && wr_stale[WR_ALU] && run_q);
  assign mkv_gnt_o  = rd_grant[RD_KV];
  assign aa_gnt_o   = rd_grant[RD_ALU_A];
  assign ab_gnt_o   = rd_grant[RD_ALU_B];
  assign max_gnt_o  = rd_grant[RD_AUX];
  assign sc_gnt_o   = rd_grant[RD_SCATTER];

  // The read count only feeds a performance counter, so it leaves a cycle late from a register.
  logic [2:0] cnt_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_rd_q <= '0;
    end else begin
      cnt_rd_q <= 3'($countones(bank_re));
    end
  end

  assign cnt_rd_o = cnt_rd_q;

  // WRITTEN BITS
  // Indexed by logical group. A write of this cycle sets its bit after a clear of the same
  // cycle, which never meets it (asserted below).
  logic [NUM_PREGS-1:0][GROUPS_PER_REG-1:0] written_q;
  logic [NUM_PREGS-1:0][GROUPS_PER_REG-1:0] written_d;
  logic [NUM_PREGS-1:0]                     reg_written_q;

  always_comb begin
    written_d = written_q;
    if (clr_valid_i) begin
      for (int slot = 0; slot < MAX_GROUP_REGS; slot++) begin
        if (clr_mask_i[slot]) begin
          written_d[clr_preg_i[slot]] = '0;
        end
      end
    end
    for (int writer = 0; writer < NUM_VRF_WRITERS; writer++) begin
      if (wr_grant[writer]) begin
        written_d[wr_req[writer].preg][wr_req[writer].group] = 1'b1;
      end
    end
    for (int p = 0; p < NUM_PREGS; p++) begin
      if (set_i[p]) begin
        written_d[p] = '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q     <= '1;
      reg_written_q <= '1;
    end else begin
      written_q <= written_d;
      for (int p = 0; p < NUM_PREGS; p++) begin
        reg_written_q[p] <= &written_d[p];
      end
    end
  end

  assign written_o     = written_q;
  assign reg_written_o = reg_written_q;

  // WRITE BYPASS
  always_comb begin
    for (int writer = 0; writer < NUM_VRF_WRITERS; writer++) begin
      wr_done_valid_o[writer]  = wr_grant[writer];
      wr_done_o[writer].preg   = wr_req[writer].preg;
      wr_done_o[writer].group  = wr_req[writer].group;
    end
  end

  // BANK ACCESS REGISTERS
  // Granted reads and writes reach the banks a cycle later from registers, which keeps the
  // ports' address logic and the arbitration away from the macro pins. Both move together, so
  // a bank sees the accesses in the order they were granted. Read data then leave without a
  // register of their own, and the latency from grant to data stays VRF_RD_LAT.
  logic [NUM_BANKS-1:0]              ram_re_q;
  logic [NUM_BANKS-1:0][ PREG_W-1:0] ram_raddr_q;
  logic [NUM_BANKS-1:0]              ram_we_q;
  logic [NUM_BANKS-1:0][ PREG_W-1:0] ram_waddr_q;
  logic [NUM_BANKS-1:0][GROUP_W-1:0] ram_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_re_q <= '0;
      ram_we_q <= '0;
    end else begin
      ram_re_q <= bank_re;
      ram_we_q <= bank_we;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_re[bank]) begin
        ram_raddr_q[bank] <= bank_raddr[bank];
      end
      if (bank_we[bank]) begin
        ram_waddr_q[bank] <= bank_waddr[bank];
        ram_wdata_q[bank] <= bank_wdata[bank];
      end
    end
  end

  // BANKS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    elk_ram_1r1w #(
        .DEPTH(NUM_PREGS),
        .WIDTH(GROUP_W)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (ram_re_q[bank]),
        .raddr_i(ram_raddr_q[bank]),
        .rdata_o(bank_rdata[bank]),
        .we_i   (ram_we_q[bank]),
        .waddr_i(ram_waddr_q[bank]),
        .wdata_i(ram_wdata_q[bank])
    );
  end

  // READ RETURN
  // Each reader's data are taken from its bank in the cycle of its valid and held after it.
  logic [NUM_READERS-1:0]              ram_valid_q;
  logic [NUM_READERS-1:0][  GRP_W-1:0] ram_bank_q;
  logic [NUM_READERS-1:0]              out_valid_q;
  logic [NUM_READERS-1:0][  GRP_W-1:0] out_bank_q;
  logic [NUM_READERS-1:0][GROUP_W-1:0] out_hold_q;
  logic [NUM_READERS-1:0][GROUP_W-1:0] out_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_valid_q <= '0;
      ram_bank_q  <= '0;
      out_valid_q <= '0;
      out_bank_q  <= '0;
    end else begin
      ram_valid_q <= rd_grant;
      out_valid_q <= ram_valid_q;
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        if (rd_grant[reader]) begin
          ram_bank_q[reader] <= rd_bank[reader];
        end
        if (ram_valid_q[reader]) begin
          out_bank_q[reader] <= ram_bank_q[reader];
        end
      end
    end
  end

  always_comb begin
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      out_data[reader] = out_valid_q[reader] ? bank_rdata[out_bank_q[reader]] : out_hold_q[reader];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      if (out_valid_q[reader]) begin
        out_hold_q[reader] <= out_data[reader];
      end
    end
  end

  assign mkv_rvalid_o = out_valid_q[RD_KV];
  assign aa_rvalid_o  = out_valid_q[RD_ALU_A];
  assign ab_rvalid_o  = out_valid_q[RD_ALU_B];
  assign max_rvalid_o = out_valid_q[RD_AUX];
  assign sc_rvalid_o  = out_valid_q[RD_SCATTER];
  assign mkv_rdata_o  = out_data[RD_KV];
  assign aa_rdata_o   = out_data[RD_ALU_A];
  assign ab_rdata_o   = out_data[RD_ALU_B];
  assign max_rdata_o  = out_data[RD_AUX];
  assign sc_rdata_o   = out_data[RD_SCATTER];

  // ASSERTIONS
  `ELK_ASSERT_KNOWN(a_gw_valid_known, gw_valid_i)
  `ELK_ASSERT_KNOWN(a_clr_valid_known, clr_valid_i)
  `ELK_ASSERT_KNOWN(a_wr_valid_known, {mw_valid_i, aw_valid_i})
  `ELK_ASSERT_KNOWN(a_rd_valid_known, rd_valid)
  `ELK_ASSERT(a_gw_never_refused, gw_valid_i && run_q |-> wr_grant[WR_DRAIN])
  `ELK_ASSERT(a_kv_never_refused, mkv_valid_i && run_q |-> mkv_gnt_o)
  `ELK_ASSERT_HS(a_mw_hold, mw_valid_i, mw_ready_o, mw_i)
  `ELK_ASSERT_HS(a_aw_hold, aw_valid_i, aw_ready_o, aw_i)

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_assert
    `ELK_ASSERT(a_one_writer, $onehot0(bank_wr_grant[bank]))
    `ELK_ASSERT(a_one_reader, $onehot0(bank_rd_grant[bank]))
    // A read and a write of one word in one cycle would return the old data. Readers wait
    // for the written bit, which is set only after the write.
    `ELK_ASSERT(a_no_read_during_write,
            ram_re_q[bank] && ram_we_q[bank] |-> ram_raddr_q[bank] != ram_waddr_q[bank])
  end

  // Readers look up the written bits themselves, so a read of an unwritten group is their
  // fault and is caught here.
  for (genvar reader = 0; reader < NUM_READERS; reader++) begin : g_reader_assert
    `ELK_ASSERT(a_grant_written,
                rd_grant[reader] |-> written_q[rd_addr[reader].preg][rd_addr[reader].group])
    `ELK_ASSERT(a_rvalid_latency, rd_grant[reader] |-> ##VRF_RD_LAT out_valid_q[reader])
    `ELK_ASSERT(a_rvalid_cause, out_valid_q[reader] |-> $past(rd_grant[reader], VRF_RD_LAT))
  end

  // A register is cleared only when it gets a new producer, which cannot coincide with a
  // write that is kept.
  for (genvar slot = 0; slot < MAX_GROUP_REGS; slot++) begin : g_clr_assert
    for (genvar writer = 0; writer < NUM_VRF_WRITERS; writer++) begin : g_writer
      `ELK_ASSERT(a_clear_not_written,
                  clr_valid_i && clr_mask_i[slot] && wr_grant[writer] |->
                  wr_req[writer].preg != clr_preg_i[slot])
    end
    `ELK_ASSERT(a_clear_not_set, clr_valid_i && clr_mask_i[slot] |-> !set_i[clr_preg_i[slot]])
  end

  `ELK_COVER(c_all_banks_read, &bank_re)
  `ELK_COVER(c_every_writer_written, $countones(bank_we) == NUM_VRF_WRITERS)
  `ELK_COVER(c_read_refused, |(rd_valid & ~rd_grant))
  `ELK_COVER(c_mac_write_dropped, mw_valid_i && wr_stale[WR_MAC])
  `ELK_COVER(c_alu_write_dropped, aw_valid_i && wr_stale[WR_ALU])

endmodule
