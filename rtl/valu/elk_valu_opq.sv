// Operand queue for one register-file read port, with reads in flight counted against its room.
module elk_valu_opq
  import elk_pkg::*;
  import elk_valu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               grant_i,
    input  logic [  CTX_W-1:0] grant_ctx_i,
    input  logic               rvalid_i,
    input  logic [GROUP_W-1:0] rdata_i,
    output logic               room_o,

    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    output logic               head_valid_o,
    output logic [GROUP_W-1:0] head_data_o,
    input  logic               pop_i
);

  `include "elk_assert.svh"

  localparam int unsigned PTR_W = $clog2(OPND_DEPTH);
  localparam int unsigned CNT_W = $clog2(OPND_DEPTH + 1);

  // READS IN FLIGHT
  logic [VRF_RD_LAT-1:0]            flight_valid_q;
  logic [VRF_RD_LAT-1:0]            flight_dead_q;
  logic [VRF_RD_LAT-1:0][CTX_W-1:0] flight_ctx_q;
  logic [     CNT_W-1:0]            flight_cnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_valid_q <= '0;
      flight_dead_q  <= '0;
      flight_ctx_q   <= '0;
    end else begin
      flight_valid_q[0] <= grant_i;
      flight_ctx_q[0]   <= grant_ctx_i;
      flight_dead_q[0]  <= flush_valid_i && flush_ctx_i == grant_ctx_i;
      for (int stage = 1; stage < VRF_RD_LAT; stage++) begin
        flight_valid_q[stage] <= flight_valid_q[stage-1];
        flight_ctx_q[stage] <= flight_ctx_q[stage-1];
        flight_dead_q[stage]  <= flight_dead_q[stage-1]
            || (flush_valid_i && flush_ctx_i == flight_ctx_q[stage-1]);
      end
    end
  end

  always_comb begin
    flight_cnt = '0;
    for (int stage = 0; stage < VRF_RD_LAT; stage++) begin
      flight_cnt += CNT_W'(flight_valid_q[stage]);
    end
  end

  // QUEUE
  logic [OPND_DEPTH-1:0][GROUP_W-1:0] data_q;
  logic [OPND_DEPTH-1:0][  CTX_W-1:0] ctx_q;
  logic [OPND_DEPTH-1:0]              dead_q;
  logic [     PTR_W-1:0]              rd_ptr_q;
  logic [     PTR_W-1:0]              wr_ptr_q;
  logic [     CNT_W-1:0]              count_q;
  logic                               push;
  logic                               pop;
  logic                               push_dead;
  logic                               head_dead;

  assign push_dead = flight_dead_q[VRF_RD_LAT-1]
      || (flush_valid_i && flush_ctx_i == flight_ctx_q[VRF_RD_LAT-1]);
  assign push = rvalid_i && !push_dead;
  assign head_dead = count_q != '0 && dead_q[rd_ptr_q];
  assign pop = (pop_i && head_valid_o) || head_dead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q    <= '0;
      dead_q   <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      for (int slot = 0; slot < OPND_DEPTH; slot++) begin
        if (flush_valid_i && ctx_q[slot] == flush_ctx_i) begin
          dead_q[slot] <= 1'b1;
        end
      end
      if (push) begin
        ctx_q[wr_ptr_q]  <= flight_ctx_q[VRF_RD_LAT-1];
        dead_q[wr_ptr_q] <= 1'b0;
        wr_ptr_q         <= (wr_ptr_q == PTR_W'(OPND_DEPTH - 1)) ? '0 : wr_ptr_q + PTR_W'(1);
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(OPND_DEPTH - 1)) ? '0 : rd_ptr_q + PTR_W'(1);
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      data_q[wr_ptr_q] <= rdata_i;
    end
  end

  // A read that returns dead still holds its room until it arrives.
  assign room_o       = (count_q + flight_cnt) < CNT_W'(OPND_DEPTH);
  assign head_valid_o = count_q != '0 && !dead_q[rd_ptr_q];
  assign head_data_o  = data_q[rd_ptr_q];

  // ASSERTIONS
  `ELK_ASSERT(a_rvalid_expected, rvalid_i == flight_valid_q[VRF_RD_LAT-1])
  `ELK_ASSERT(a_no_overflow, !(push && !pop && count_q == CNT_W'(OPND_DEPTH)))
  `ELK_ASSERT(a_grant_with_room, grant_i |-> room_o)
  `ELK_ASSERT(a_pop_valid, pop_i |-> head_valid_o)
  `ELK_COVER(c_full, count_q == CNT_W'(OPND_DEPTH))
  `ELK_COVER(c_dead_drop, head_dead)

endmodule
