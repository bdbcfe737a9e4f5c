class elk_test_reset extends elk_test;
  function new(elk_env env);
    super.new(env, "reset");
  endfunction

  function longint unsigned total_accepted();
    longint unsigned total = 0;
    foreach (env.cmd.accepted[c]) total += env.cmd.accepted[c];
    return total;
  endfunction

  task run();
    int formats[$];
    elk_test_attn attn;
    bit [31:0] id;
    bit [31:0] want_id = {24'h454c4b, 4'(NUM_CTX), 4'((NUM_CTX == 4) ? 0 : 1)};
    int delay = $urandom_range(3000, 800);
    longint unsigned accepted;

    for (int c = 0; c < NUM_CTX; c++) formats.push_back((c % 2) ? KV_INT8 : KV_BF16);
    attn = new(env, "reset_attn", formats, 64);
    attn.build();
    env.start_model();
    attn.issue();
    env.wait_cycles(delay);

    // Asserted between clock edges, with reads and writes in flight
    @(negedge env.vif.clk);
    #1;
    $display("reset: asserted after %0d cycles, AXI reads outstanding %0d", delay,
             env.axi.reads.size());
    env.vif.rst_n = 0;
    env.cmd.flush();
    env.cmd.blind = 1;
    env.cmd.withdraw_pct = 0;
    repeat (4) @(posedge env.vif.clk);

    // Rerun from the memory left behind, offered through reset and after it
    env.new_model();
    attn.issue();
    @(negedge env.vif.clk);
    env.vif.rst_n = 1;
    accepted = total_accepted();
    fork
      begin
        env.apb.relaxed = 1;
        env.apb.read(APB_ID, id);
        env.apb.relaxed = 0;
        if (id != want_id)
          env.fail($sformatf(
                   "ID read from the first cycle after reset %08h, expected %08h", id, want_id));
      end
    join_none

    // Edges 1 and 2 keep the outputs as in reset. The command readies are high after the 2nd
    // edge, RREADY and BREADY after the 3rd.
    for (int edge_count = 1; edge_count <= 4; edge_count++) begin
      @(posedge env.vif.clk);
      if (edge_count < 3 && (env.vif.cmd_ready !== '0 || env.vif.rready !== 1'b0 || env.vif.bready !== 1'b0))
        env.fail($sformatf(
                 "edge %0d after reset: cmd_ready %b rready %b bready %b, expected low",
                 edge_count,
                 env.vif.cmd_ready,
                 env.vif.rready,
                 env.vif.bready
                 ));
      if (edge_count >= 3 && env.vif.cmd_ready !== '1)
        env.fail($sformatf("edge %0d after reset: cmd_ready %b, expected high", edge_count,
                           env.vif.cmd_ready));
      if (edge_count == 4 && (env.vif.rready !== 1'b1 || env.vif.bready !== 1'b1))
        env.fail($sformatf("edge 4 after reset: rready %b bready %b, expected high",
                           env.vif.rready, env.vif.bready));
      if (edge_count == 3) begin
        @(negedge env.vif.clk);
        if (total_accepted() != accepted + 1)
          env.fail($sformatf(
                   "%0d words taken by the 3rd edge after reset, expected the one offered",
                   total_accepted() - accepted
                   ));
      end
    end
    env.cmd.blind = 0;
    finish();
    expect_no_trap();
    attn.dump();
  endtask
endclass
