module tb_qos_fv;
  import elk_pkg::*;

  localparam int unsigned CYCLES = 30_000;
  localparam int unsigned RESET_AT = 12_000;  // one reset in mid-traffic
  localparam int unsigned WATCHDOG_CYCLES = 40_000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // STIMULUS
  logic                   rst_n;
  logic                   bq_valid;
  logic [      CTX_W-1:0] bq_ctx;
  logic [            1:0] bq_rob;
  logic                   bq_committed;
  logic [    CLASS_W-1:0] bq_cls;
  logic [     BEAT_W-1:0] bq_beats_m1;
  logic                   bq_mark;
  logic                   walk_valid;
  logic [     WALK_W-1:0] walk_id;
  logic                   cmt_valid;
  logic [      CTX_W-1:0] cmt_ctx;
  logic [            1:0] cmt_rob;
  logic                   cmt_gather;
  logic                   flush_valid;
  logic [      CTX_W-1:0] flush_ctx;
  logic                   tag_offer;
  logic [      TAG_W-1:0] tag_pick;
  logic                   beat_valid;
  logic [    CLASS_W-1:0] beat_class;
  logic                   slot_valid;
  logic [    CLASS_W-1:0] slot_class;
  logic                   arready;
  logic                   hold;
  logic                   table_mode;
  logic                   reg_valid;
  logic [            1:0] reg_group;
  logic [    CLASS_W-1:0] reg_class;
  logic [           15:0] reg_wdata;
  logic                   grant_valid;
  logic [NUM_CLASSES-1:0] elig;

  elk_qos_fv u_env (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .bq_valid_i    (bq_valid),
      .bq_ctx_i      (bq_ctx),
      .bq_rob_i      (bq_rob),
      .bq_committed_i(bq_committed),
      .bq_cls_i      (bq_cls),
      .bq_beats_m1_i (bq_beats_m1),
      .bq_mark_i     (bq_mark),
      .walk_valid_i  (walk_valid),
      .walk_id_i     (walk_id),
      .cmt_valid_i   (cmt_valid),
      .cmt_ctx_i     (cmt_ctx),
      .cmt_rob_i     (cmt_rob),
      .cmt_gather_i  (cmt_gather),
      .flush_valid_i (flush_valid),
      .flush_ctx_i   (flush_ctx),
      .tag_offer_i   (tag_offer),
      .tag_pick_i    (tag_pick),
      .beat_valid_i  (beat_valid),
      .beat_class_i  (beat_class),
      .slot_valid_i  (slot_valid),
      .slot_class_i  (slot_class),
      .arready_i     (arready),
      .hold_i        (hold),
      .table_mode_i  (table_mode),
      .reg_valid_i   (reg_valid),
      .reg_group_i   (reg_group),
      .reg_class_i   (reg_class),
      .reg_wdata_i   (reg_wdata),
      .grant_valid_o (grant_valid),
      .elig_o        (elig)
  );

  // Percent chance.
  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic drive();
    bq_valid     <= chance(60);
    bq_ctx       <= CTX_W'($urandom);
    bq_rob       <= 2'($urandom);
    bq_committed <= chance(20);
    bq_cls       <= CLASS_W'($urandom_range(2));
    bq_beats_m1  <= BEAT_W'($urandom);
    bq_mark      <= chance(2);
    walk_valid   <= chance(4);
    walk_id      <= WALK_W'($urandom);
    cmt_valid    <= chance(15);
    cmt_ctx      <= CTX_W'($urandom);
    cmt_rob      <= 2'($urandom);
    cmt_gather   <= chance(70);
    flush_valid  <= chance(2);
    flush_ctx    <= CTX_W'($urandom);
    tag_offer    <= chance(85);
    tag_pick     <= TAG_W'($urandom);
    beat_valid   <= chance(70);
    beat_class   <= CLASS_W'($urandom_range(2));
    slot_valid   <= chance(40);
    slot_class   <= CLASS_W'($urandom_range(2));
    arready      <= chance(80);
    hold         <= chance(3);
    reg_valid    <= chance(3);
    reg_group    <= 2'($urandom_range(2));
    reg_class    <= CLASS_W'($urandom_range(2));
    // Small quotas and credits, so classes block and come back often.
    unique case ($urandom_range(
        2
    ))
      0: reg_wdata <= 16'($urandom_range(255));
      1: reg_wdata <= 16'($urandom_range(4));
      default: reg_wdata <= 16'($urandom_range(24));
    endcase
    // Table entries, and high-priority limits of 0, 1 and unlimited
    if (table_mode) begin
      reg_valid <= chance(5);
      reg_group <= 2'($urandom_range(3));
      if (chance(50)) begin
        reg_group <= 2'd3;
        reg_wdata <= 16'($urandom);
        if (reg_class[2]) begin
          reg_wdata <= chance(50) ? 16'h0 : chance(50) ? 16'h1 : 16'hff;
        end
      end
    end
  endtask

  task automatic idle();
    drive();
    bq_valid    <= 1'b0;
    walk_valid  <= 1'b0;
    cmt_valid   <= 1'b0;
    flush_valid <= 1'b0;
    tag_offer   <= 1'b0;
    beat_valid  <= 1'b0;
    slot_valid  <= 1'b0;
    reg_valid   <= 1'b0;
    arready     <= 1'b1;
    hold        <= 1'b0;
  endtask

  // EVENT COUNTS
  // Counts run over both reset periods and start from the zero of a two-state integer.
  int unsigned grants;
  int unsigned returns;
  int unsigned blocked;
  int unsigned marked;
  int unsigned table_grants;
  int unsigned high_held;  // picks of the low table while the high table had an eligible class

  always_ff @(posedge clk) begin
    if (rst_n) begin
      grants <= grants + int'(grant_valid);
      returns <= returns + $countones(u_env.u_qos.u_props.back);
      blocked <= blocked + $countones(u_env.u_qos.head_valid & ~elig);
      marked <= marked + int'(u_env.u_qos.u_props.mark_out);
      table_grants <= table_grants + int'(grant_valid && u_env.u_qos.mode_q);
      high_held <= high_held + int'(u_env.u_qos.pick_fire && u_env.u_qos.mode_q &&
                                    !u_env.u_qos.u_table.level && u_env.u_qos.u_table.any[1]);
    end
  end

  // RUN
  int unsigned cycle;

  initial begin
    table_mode = 1'b0;
    idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == RESET_AT) begin
        table_mode = 1'b1;
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      drive();
    end
    @(negedge clk);
    idle();
    repeat (4) @(posedge clk);
    $display("grants %0d, returns to eligibility %0d, blocked class-cycles %0d, marked grants %0d",
             grants, returns, blocked, marked);
    $display("table grants %0d, low-table picks past the high-priority limit %0d", table_grants,
             high_held);
    if (u_env.failures + u_env.u_qos.u_props.failures == 0 && grants > 1000 && returns > 100 &&
        blocked > 100 && marked > 0 && table_grants > 500 && high_held > 50) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
