module elk_tb_lane_mon
  import elk_pkg::*;
#(
    parameter int unsigned LIMIT = 16  // cycles from the last commit to every enable low
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       cmt_valid_i,
    input elk_idle_t                  idle_i,
    input logic [NUM_LANE_GROUPS-1:0] lane_grp_en_i
);

  int unsigned since_commit;
  bit          pending;  // a commit was seen and the block has not yet drained after it
  int          fall_at;  // cycles from that commit to every enable low, or -1
  int unsigned slowest;
  int unsigned falls;
  int unsigned violations;

  // Nothing is left to run once every context has drained and the queues and the reorder
  // buffer are empty.
  logic drained;
  assign drained = idle_i.cmdq_empty && idle_i.rob_empty && idle_i.iq_empty;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_commit = 0;
      pending = 0;
      fall_at = -1;
    end else begin
      if (cmt_valid_i) begin
        since_commit = 0;
        pending = 1;
        fall_at = (lane_grp_en_i == '0) ? 0 : -1;
      end else begin
        if (since_commit < 32'hffff_ffff) since_commit++;
        if (pending && fall_at < 0 && lane_grp_en_i == '0) fall_at = since_commit;
      end

      // Measured only after the last commit, the one the block drains after.
      if (pending && drained && !cmt_valid_i) begin
        if (fall_at >= 0) begin
          pending = 0;
          falls++;
          if (elk_tb_pkg::elk_reg_monitor::current != null)
            elk_tb_pkg::elk_reg_monitor::current.lane_falls++;
          if (fall_at > slowest) slowest = fall_at;
        end else if (since_commit > LIMIT) begin
          pending = 0;
          violations++;
          if (violations <= 4) begin
            $display("FAIL lane clocks: enables %b still high %0d cycles after the last commit",
                     lane_grp_en_i, since_commit);
            $error("lane-clock target missed");
          end
        end
      end
    end
  end

  final begin
    $display("lane clocks: %0d falls after the last commit, slowest %0d cycles, %0d violations",
             falls, slowest, violations);
  end

endmodule
