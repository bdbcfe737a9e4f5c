// Build parameters of the small build.
package elk_cfg_pkg;

  localparam int unsigned NUM_CTX = 2;
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned LANES_PER_GROUP = 2;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned NUM_PREGS = 80;
  localparam int unsigned NUM_TAGS = 16;

endpackage
