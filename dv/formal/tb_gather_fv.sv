module tb_gather_fv;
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
  logic               rst_n;
  logic               grant_req;
  logic [  CTX_W-1:0] grant_ctx;
  logic [        1:0] grant_rob;
  logic               grant_committed;
  logic [CLASS_W-1:0] grant_cls;
  logic [ PREG_W-1:0] grant_preg;
  logic [  GRP_W-1:0] grant_group;
  logic [ BEAT_W-1:0] grant_beats_m1;
  logic               r_req;
  logic [  TAG_W-1:0] r_tag;
  logic               r_err;
  logic               dw_valid;
  logic [  CTX_W-1:0] dw_ctx;
  logic [ PREG_W-1:0] dw_preg;
  logic               cmt_valid;
  logic [  CTX_W-1:0] cmt_ctx;
  logic [        1:0] cmt_rob;
  logic               flush_valid;
  logic [  CTX_W-1:0] flush_ctx;
  logic               grant_valid;
  logic               vrf_wr_valid;

  elk_gather_fv u_env (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .grant_req_i      (grant_req),
      .grant_ctx_i      (grant_ctx),
      .grant_rob_i      (grant_rob),
      .grant_committed_i(grant_committed),
      .grant_cls_i      (grant_cls),
      .grant_preg_i     (grant_preg),
      .grant_group_i    (grant_group),
      .grant_beats_m1_i (grant_beats_m1),
      .r_req_i          (r_req),
      .r_tag_i          (r_tag),
      .r_err_i          (r_err),
      .dw_valid_i       (dw_valid),
      .dw_ctx_i         (dw_ctx),
      .dw_preg_i        (dw_preg),
      .cmt_valid_i      (cmt_valid),
      .cmt_ctx_i        (cmt_ctx),
      .cmt_rob_i        (cmt_rob),
      .flush_valid_i    (flush_valid),
      .flush_ctx_i      (flush_ctx),
      .grant_valid_o    (grant_valid),
      .vrf_wr_valid_o   (vrf_wr_valid)
  );

  // Percent chance.
  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic drive();
    grant_req       <= chance(50);
    grant_ctx       <= CTX_W'($urandom);
    grant_rob       <= 2'($urandom);
    grant_committed <= chance(20);
    grant_cls       <= CLASS_W'($urandom);
    grant_preg      <= PREG_W'($urandom);
    grant_group     <= GRP_W'($urandom);
    grant_beats_m1  <= BEAT_W'($urandom);
    r_req           <= chance(60);
    r_tag           <= TAG_W'($urandom);
    r_err           <= chance(3);
    dw_valid        <= chance(20);
    dw_ctx          <= CTX_W'($urandom);
    dw_preg         <= PREG_W'($urandom);
    cmt_valid       <= chance(15);
    cmt_ctx         <= CTX_W'($urandom);
    cmt_rob         <= 2'($urandom);
    flush_valid     <= chance(3);
    flush_ctx       <= CTX_W'($urandom);
  endtask

  task automatic idle();
    drive();
    grant_req   <= 1'b0;
    r_req       <= 1'b0;
    dw_valid    <= 1'b0;
    cmt_valid   <= 1'b0;
    flush_valid <= 1'b0;
  endtask

  // EVENT COUNTS
  // Counts run over both reset periods and start from the zero of a two-state integer.
  int unsigned grants;
  int unsigned drains;
  int unsigned discarded;
  int unsigned reuses;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      grants <= grants + int'(grant_valid);
      drains <= drains + int'(vrf_wr_valid && u_env.u_tags.sc_drain_q);
      discarded <= discarded + int'(u_env.u_tags.beat_in && u_env.u_tags.discard_now[u_env.u_tags.rtag]);
      reuses <= reuses + int'(u_env.u_tags.rel_found && grant_valid);
    end
  end

  // RUN
  int unsigned cycle;

  initial begin
    // Only grants and releases drive the register counts here, so their intake checks are off.
    $assertoff(0, tb_gather_fv.u_env.u_preg);
    idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      drive();
    end
    @(negedge clk);
    idle();
    repeat (4) @(posedge clk);
    $display("grants %0d, drained beats %0d, discarded beats %0d, release and grant together %0d",
             grants, drains, discarded, reuses);
    if (u_env.failures + u_env.u_tags.u_tag_props.failures == 0 && grants > 1000 &&
        drains > 1000 && discarded > 50 && reuses > 10) begin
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
