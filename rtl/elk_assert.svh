// Assertion macros shared by every module.
`ifndef ELK_ASSERT_SVH
`define ELK_ASSERT_SVH

`ifndef SYNTHESIS
`define ELK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define ELK_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: %s", `"name`"); \
  end

`define ELK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `ELK_ASSERT(name, !$isunknown(sig), clk, rst_n)

// A valid held without ready keeps valid and payload until the transfer.
`define ELK_ASSERT_HS(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `ELK_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

// As above, but the valid may also fall in a cycle where drop holds. Use it only where the
// receiver keeps no state for a refused request.
`define ELK_ASSERT_HS_DROP(name, valid, ready, payload, drop, clk = clk_i, rst_n = rst_ni) \
  `ELK_ASSERT(name, (valid) && !(ready) |=> ((valid) ? $stable(payload) : (drop)), clk, rst_n)

`define ELK_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));
`else
`define ELK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define ELK_ASSERT_INIT(name, cond)
`define ELK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define ELK_ASSERT_HS(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define ELK_ASSERT_HS_DROP(name, valid, ready, payload, drop, clk = clk_i, rst_n = rst_ni)
`define ELK_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
