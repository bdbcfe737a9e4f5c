class elk_test_power_wake extends elk_test_directed;
  localparam int WAKE = 40;  // RET_WAKE and the RAM model's wake-up time
  localparam int IDLE = 48;  // RET_IDLE, above the 32-cycle status poll of wait_idle

  function new(elk_env env);
    super.new(env, "power_wake");
  endfunction

  // Register values that the ALU instructions below read.
  task load_sources();
    bit [63:0] words[$];
    longint unsigned data = ctx_region(0) + 'ha0_0000;
    fill_f32(data, 4 * REG_BYTES / 4, 100.0);
    env.start_model();
    dump_ring(0, words);
    words.push_back(enc_load(8, 4, data));
    words.push_back(encode(OP_FENCE));
    env.issue_all(0, words);
    finish();
  endtask

  // An ALU instruction on v8 and v9, its result scattered to the dump ring.
  function void alu_words(ref bit [63:0] words[$], input int vd);
    words.push_back(enc_cfg_vl(REG_BYTES / 4, KV_BF16));
    words.push_back(encode(OP_VADD, .vd(vd), .vs1(8), .vs2(9), .n(1)));
    expose(words, vd, 1, KV_BF16, REG_BYTES / 4);
  endfunction

  task expect_no_early(string label);
    if (env.vif.ram_early != 0)
      env.fail($sformatf("%s: %0d register-file accesses in retention or wake-up", label,
                         env.vif.ram_early));
  endtask

  task wait_retention(string label);
    int waited = 0;
    while (env.vif.ret_req !== '1) begin
      @(posedge env.vif.clk);
      if (++waited > 4 * IDLE + 100) begin
        env.fail($sformatf("%s: no retention request %0d cycles after the block went idle", label,
                           waited));
        return;
      end
    end
    $display("%s: retention requested after %0d cycles", label, waited);
  endtask

  // The RET_WAKE register comes out of reset at the specification's value and keeps 16 bits.
  task wake_register();
    bit [31:0] value;
    env.apb.read(APB_RET_WAKE, value);
    if (value != 32) env.fail($sformatf("RET_WAKE reads %0d after reset, expected 32", value));
    env.apb.write(APB_RET_WAKE, 32'h0003_ffff);
    env.apb.read(APB_RET_WAKE, value);
    if (value != 32'h0000_ffff) env.fail($sformatf("RET_WAKE reads %08h after 0003ffff", value));
    env.apb.write(APB_RET_WAKE, WAKE);
    env.apb.write(APB_RET_IDLE, IDLE);
    env.vif.ram_wake = WAKE;
  endtask

  // The word arrives while retention is requested, so its sources sit in banks that must wake.
  task alu_in_retention();
    bit [63:0] words[$];
    wait_retention("idle retention");
    env.wait_cycles($urandom_range(1, 20));
    alu_words(words, 12);
    env.issue_all(0, words);
    finish();
    expect_no_early("idle retention");
  endtask

  // The first word after a Q-channel exit, with the clock stopped while accepted.
  task after_qchannel_exit();
    bit [63:0] words[$];
    int waited = 0;
    @(negedge env.vif.clk);
    env.vif.qreqn = 1'b0;
    while (env.vif.qacceptn !== 1'b0 && env.vif.qdeny !== 1'b1 && waited < 64) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (env.vif.qacceptn !== 1'b0) begin
      env.fail("Q-channel exit: the idle block did not accept");
      env.vif.qreqn = 1'b1;
      return;
    end
    @(negedge env.vif.clk);
    env.vif.clk_stop = 1'b1;
    #($urandom_range(200, 600));
    env.vif.clk_stop = 1'b0;
    env.wait_cycles(3);
    @(negedge env.vif.clk);
    env.vif.qreqn = 1'b1;
    while (env.vif.qacceptn !== 1'b1) @(posedge env.vif.clk);
    alu_words(words, 13);
    env.issue_all(0, words);
    finish();
    expect_no_early("Q-channel exit");
  endtask

  task run();
    start_log();
    load_sources();
    wake_register();
    alu_in_retention();
    after_qchannel_exit();
    env.apb.write(APB_RET_IDLE, 1024);
    env.vif.ram_wake = 0;
  endtask
endclass
