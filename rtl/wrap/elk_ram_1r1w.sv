// One-read one-write RAM wrapper, read data one cycle after the read enable.
module elk_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i
);

`ifdef ELK_ASAP7_MACROS
  // MACRO TILING
  // Arrays of 4,096 bits or less stay in flops. Larger ones are tiled from the platform's
  // two-port register files, 64 bits wide, stacked in depth. An array shallower than the
  // macro drives the macro's upper address bits with zeros.
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH > 4096) begin : g_macro
    logic [ROWS-1:0][COLS*MACRO_BITS-1:0] row_rdata;
    logic [COLS*MACRO_BITS-1:0]           wdata_padded;
    logic [ROW_W-1:0]                     rrow_q;

    assign wdata_padded = (COLS * MACRO_BITS)'(wdata_i);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_we;
      logic row_re;

      // A single row has no row bits in its address and is always selected.
      if (ROWS > 1) begin : g_rdec
        assign row_we = we_i && waddr_i[ADDR_W-1:MACRO_AW] == row;
        assign row_re = re_i && raddr_i[ADDR_W-1:MACRO_AW] == row;
      end else begin : g_rdec_one
        assign row_we = we_i;
        assign row_re = re_i;
      end

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_macro (
            .rclk      (clk_i),
            .ren_in    (row_re),
            .raddr_in  (MACRO_AW'(raddr_i)),
            .rdata_out (row_rdata[row][col*MACRO_BITS+:MACRO_BITS]),
            .wclk      (clk_i),
            .wen_in    (row_we),
            .waddr_in  (MACRO_AW'(waddr_i)),
            .wdata_in  (wdata_padded[col*MACRO_BITS+:MACRO_BITS]),
            .wmask_in  ({MACRO_BITS{1'b1}})
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
            .rclk      (clk_i),
            .ren_in    (row_re),
            .raddr_in  (MACRO_AW'(raddr_i)),
            .rdata_out (row_rdata[row][col*MACRO_BITS+:MACRO_BITS]),
            .wclk      (clk_i),
            .wen_in    (row_we),
            .waddr_in  (MACRO_AW'(waddr_i)),
            .wdata_in  (wdata_padded[col*MACRO_BITS+:MACRO_BITS]),
            .wmask_in  ({MACRO_BITS{1'b1}})
          );
        end
      end
    end

    if (ROWS > 1) begin : g_rsel
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          rrow_q <= raddr_i[ADDR_W-1:MACRO_AW];
        end
      end
    end else begin : g_rsel_one
      assign rrow_q = '0;
    end

    assign rdata_o = row_rdata[rrow_q][WIDTH-1:0];
  end else begin : g_flops
`endif

    // BEHAVIOURAL ARRAY
    logic [WIDTH-1:0] mem_q [DEPTH];

`ifndef SYNTHESIS
    // RETENTION MODEL
    // The testbench sets this while the array is held in retention or is still waking. An
    // access then reads X and a write leaves X behind, so an early access shows in the data.
    bit asleep = 1'b0;
`else
    localparam bit asleep = 1'b0;
`endif

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= asleep ? 'x : wdata_i;
      end
    end

    // A depth that is not a power of two leaves spare address codes. Each reads an entry
    // (code_entry), so the read is defined for every code.
    logic [WIDTH-1:0] mem_code[2**ADDR_W];

    for (genvar code = 0; code < 2 ** ADDR_W; code++) begin : g_code
      assign mem_code[code] = mem_q[elk_pkg::code_entry(code, DEPTH)];
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= asleep ? 'x : mem_code[raddr_i];
      end
    end

`ifdef ELK_ASAP7_MACROS
  end
`endif

endmodule
