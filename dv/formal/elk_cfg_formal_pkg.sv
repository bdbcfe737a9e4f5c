// The package keeps the name that every build's packages import.
/* verilator lint_off DECLFILENAME */
package elk_cfg_pkg;
  /* verilator lint_on DECLFILENAME */

  localparam int unsigned NUM_CTX = 2;
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned LANES_PER_GROUP = 2;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned NUM_PREGS = 8;
  localparam int unsigned NUM_TAGS = 4;

endpackage
