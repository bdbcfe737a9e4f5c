// Single-port RAM wrapper with one cycle of read latency.
module elk_ram_1rw #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              ce_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  output logic [WIDTH-1:0]  rdata_o
);

`ifdef ELK_ASAP7_MACROS
  // MACRO TILING
  // Arrays over 4,096 bits are tiled from the platform's 256 x 256 single-port macro.
  localparam int unsigned MACRO_BITS = 256;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;

  if (DEPTH * WIDTH > 4096) begin : g_macro
    logic [COLS*MACRO_BITS-1:0] rdata_padded;
    logic [COLS*MACRO_BITS-1:0] wdata_padded;

    assign wdata_padded = (COLS * MACRO_BITS)'(wdata_i);

    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeram7_256x256 u_macro (
        .clk     (clk_i),
        .ce_in   (ce_i),
        .we_in   (we_i),
        .addr_in (8'(addr_i)),
        .wd_in   (wdata_padded[col*MACRO_BITS+:MACRO_BITS]),
        .rd_out  (rdata_padded[col*MACRO_BITS+:MACRO_BITS])
      );
    end

    assign rdata_o = rdata_padded[WIDTH-1:0];

    `ifndef SYNTHESIS
    initial assert (DEPTH <= MACRO_DEPTH) else $fatal(1, "%m: depth over one macro");
    `endif
  end else begin : g_flops
`endif

    // BEHAVIOURAL ARRAY
    logic [WIDTH-1:0] mem_q [DEPTH];

    always_ff @(posedge clk_i) begin
      if (ce_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (ce_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end

`ifdef ELK_ASAP7_MACROS
  end
`endif

endmodule
