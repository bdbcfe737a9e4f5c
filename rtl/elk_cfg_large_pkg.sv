// Build parameters of the large build.
package elk_cfg_pkg;

  localparam int unsigned NUM_CTX = 4;
  localparam int unsigned NUM_LANES = 16;
  localparam int unsigned LANES_PER_GROUP = 4;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned NUM_PREGS = 160;
  localparam int unsigned NUM_TAGS = 64;

endpackage
