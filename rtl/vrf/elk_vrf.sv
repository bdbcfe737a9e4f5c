// Vector register file: four banks with per-group written bits and fixed-priority ports.
module elk_vrf
  import elk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                  clr_valid_i,
    input logic [MAX_GROUP_REGS-1:0]             clr_mask_i,
    input logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] clr_preg_i,

    input  logic        gw_valid_i,
    input  elk_vrf_wr_t gw_i,
    input  logic        mw_valid_i,
    input  elk_vrf_wr_t mw_i,
    output logic        mw_ready_o,
    input  logic        aw_valid_i,
    input  elk_vrf_wr_t aw_i,
    output logic        aw_ready_o,

    input  logic                        mkv_valid_i,
    input  elk_vrf_addr_t               mkv_addr_i,
    output logic                        mkv_ready_o,
    output logic                        mkv_rvalid_o,
    output logic          [GROUP_W-1:0] mkv_rdata_o,
    input  logic                        max_valid_i,
    input  elk_vrf_addr_t               max_addr_i,
    output logic                        max_ready_o,
    output logic                        max_rvalid_o,
    output logic          [GROUP_W-1:0] max_rdata_o,
    input  logic                        aa_valid_i,
    input  elk_vrf_addr_t               aa_addr_i,
    output logic                        aa_ready_o,
    output logic                        aa_rvalid_o,
    output logic          [GROUP_W-1:0] aa_rdata_o,
    input  logic                        ab_valid_i,
    input  elk_vrf_addr_t               ab_addr_i,
    output logic                        ab_ready_o,
    output logic                        ab_rvalid_o,
    output logic          [GROUP_W-1:0] ab_rdata_o,
    input  logic                        sc_valid_i,
    input  elk_vrf_addr_t               sc_addr_i,
    output logic                        sc_ready_o,
    output logic                        sc_rvalid_o,
    output logic          [GROUP_W-1:0] sc_rdata_o,

    output logic [2:0] cnt_rd_o
);

  `include "elk_assert.svh"

  localparam int unsigned NUM_WRITERS = 3;  // gather drain, MAC, ALU in priority order
  localparam int unsigned NUM_READERS = 5;  // MAC KV, MAC aux, ALU A, ALU B, scatter
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);

  // PORT VECTORS
  logic          [NUM_WRITERS-1:0] wr_valid;
  elk_vrf_wr_t   [NUM_WRITERS-1:0] wr_req;
  logic          [NUM_WRITERS-1:0] wr_grant;

  logic          [NUM_READERS-1:0] rd_valid;
  elk_vrf_addr_t [NUM_READERS-1:0] rd_addr;
  logic          [NUM_READERS-1:0] rd_eligible;
  logic          [NUM_READERS-1:0] rd_grant;

  // No port is granted in reset or in the cycle it ends.
  logic                            run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign wr_valid = {aw_valid_i, mw_valid_i, gw_valid_i} & {NUM_WRITERS{run_q}};
  assign wr_req   = {aw_i, mw_i, gw_i};
  assign rd_valid = {sc_valid_i, ab_valid_i, aa_valid_i, max_valid_i, mkv_valid_i};
  assign rd_addr  = {sc_addr_i, ab_addr_i, aa_addr_i, max_addr_i, mkv_addr_i};

  // WRITTEN BITS
  logic [NUM_PREGS-1:0][NUM_BANKS-1:0] written_q;
  logic [NUM_PREGS-1:0][NUM_BANKS-1:0] written_d;

  always_comb begin
    written_d = written_q;
    if (clr_valid_i) begin
      for (int slot = 0; slot < MAX_GROUP_REGS; slot++) begin
        if (clr_mask_i[slot]) begin
          written_d[clr_preg_i[slot]] = '0;
        end
      end
    end
    for (int writer = 0; writer < NUM_WRITERS; writer++) begin
      if (wr_grant[writer]) begin
        written_d[wr_req[writer].preg][wr_req[writer].group] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '1;
    end else begin
      written_q <= written_d;
    end
  end

  for (genvar reader = 0; reader < NUM_READERS; reader++) begin : g_eligible
    assign rd_eligible[reader] = run_q && rd_valid[reader]
        && written_q[rd_addr[reader].preg][rd_addr[reader].group];
  end

  // BANK ARBITRATION
  logic [NUM_BANKS-1:0]                  bank_we;
  logic [NUM_BANKS-1:0][     PREG_W-1:0] bank_waddr;
  logic [NUM_BANKS-1:0][    GROUP_W-1:0] bank_wdata;
  logic [NUM_BANKS-1:0]                  bank_re;
  logic [NUM_BANKS-1:0][     PREG_W-1:0] bank_raddr;
  logic [NUM_BANKS-1:0][    GROUP_W-1:0] bank_rdata;

  logic [NUM_BANKS-1:0][NUM_WRITERS-1:0] bank_wr_grant;
  logic [NUM_BANKS-1:0][NUM_READERS-1:0] bank_rd_grant;

  always_comb begin
    bank_we       = '0;
    bank_waddr    = '0;
    bank_wdata    = '0;
    bank_re       = '0;
    bank_raddr    = '0;
    bank_wr_grant = '0;
    bank_rd_grant = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int writer = 0; writer < NUM_WRITERS; writer++) begin
        if (!bank_we[bank] && wr_valid[writer] && wr_req[writer].group == GRP_W'(bank)) begin
          bank_we[bank]               = 1'b1;
          bank_waddr[bank]            = wr_req[writer].preg;
          bank_wdata[bank]            = wr_req[writer].data;
          bank_wr_grant[bank][writer] = 1'b1;
        end
      end
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        if (!bank_re[bank] && rd_eligible[reader] && rd_addr[reader].group == GRP_W'(bank)) begin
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

  assign mw_ready_o  = wr_grant[1];
  assign aw_ready_o  = wr_grant[2];
  assign mkv_ready_o = rd_grant[0];
  assign max_ready_o = rd_grant[1];
  assign aa_ready_o  = rd_grant[2];
  assign ab_ready_o  = rd_grant[3];
  assign sc_ready_o  = rd_grant[4];

  always_comb begin
    cnt_rd_o = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cnt_rd_o += 3'(bank_re[bank]);
    end
  end

  // BANKS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    elk_ram_1r1w #(
        .DEPTH(NUM_PREGS),
        .WIDTH(GROUP_W)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (bank_re[bank]),
        .raddr_i(bank_raddr[bank]),
        .rdata_o(bank_rdata[bank]),
        .we_i   (bank_we[bank]),
        .waddr_i(bank_waddr[bank]),
        .wdata_i(bank_wdata[bank])
    );
  end

  // READ RETURN
  // The bank output is registered once more per reader, so data leaves VRF_RD_LAT cycles
  // after the grant.
  logic [NUM_READERS-1:0]              ram_valid_q;
  logic [NUM_READERS-1:0][ BANK_W-1:0] ram_bank_q;
  logic [NUM_READERS-1:0]              out_valid_q;
  logic [NUM_READERS-1:0][GROUP_W-1:0] out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_valid_q <= '0;
      ram_bank_q  <= '0;
      out_valid_q <= '0;
    end else begin
      ram_valid_q <= rd_grant;
      out_valid_q <= ram_valid_q;
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        if (rd_grant[reader]) begin
          ram_bank_q[reader] <= BANK_W'(rd_addr[reader].group);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      if (ram_valid_q[reader]) begin
        out_data_q[reader] <= bank_rdata[ram_bank_q[reader]];
      end
    end
  end

  assign mkv_rvalid_o = out_valid_q[0];
  assign max_rvalid_o = out_valid_q[1];
  assign aa_rvalid_o  = out_valid_q[2];
  assign ab_rvalid_o  = out_valid_q[3];
  assign sc_rvalid_o  = out_valid_q[4];
  assign mkv_rdata_o  = out_data_q[0];
  assign max_rdata_o  = out_data_q[1];
  assign aa_rdata_o   = out_data_q[2];
  assign ab_rdata_o   = out_data_q[3];
  assign sc_rdata_o   = out_data_q[4];

  // ASSERTIONS
  `ELK_ASSERT_KNOWN(a_gw_valid_known, gw_valid_i)
  `ELK_ASSERT_KNOWN(a_clr_valid_known, clr_valid_i)
  `ELK_ASSERT(a_gw_never_refused, gw_valid_i |-> wr_grant[0])

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_assert
    `ELK_ASSERT(a_one_writer, $onehot0(bank_wr_grant[bank]))
    `ELK_ASSERT(a_one_reader, $onehot0(bank_rd_grant[bank]))
    // A read and a write of one location in one cycle would return the old data. No
    // producer writes a group twice, so a written group is never being written again.
    `ELK_ASSERT(a_no_read_during_write,
                bank_re[bank] && bank_we[bank] |-> bank_raddr[bank] != bank_waddr[bank])
  end

  for (genvar reader = 0; reader < NUM_READERS; reader++) begin : g_reader_assert
    `ELK_ASSERT(a_grant_written, rd_grant[reader] |-> rd_eligible[reader])
    `ELK_ASSERT(a_rvalid_latency, rd_grant[reader] |-> ##VRF_RD_LAT out_valid_q[reader])
    `ELK_ASSERT(a_rvalid_cause, out_valid_q[reader] |-> $past(rd_grant[reader], VRF_RD_LAT))
  end

  for (genvar slot = 0; slot < MAX_GROUP_REGS; slot++) begin : g_clr_assert
    // A register is cleared only when it gets a new producer, which cannot coincide with
    // a write from an older one.
    `ELK_ASSERT(a_clear_not_written,
                clr_valid_i && clr_mask_i[slot] && gw_valid_i |-> gw_i.preg != clr_preg_i[slot])
  end

  `ELK_COVER(c_all_banks_read, &bank_re)
  `ELK_COVER(c_all_banks_written, &bank_we)
  `ELK_COVER(c_read_blocked, |(rd_valid & ~rd_eligible))

endmodule
