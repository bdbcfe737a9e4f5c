// Types shared by the modules of the gather unit.
package elk_gather_pkg;

  import elk_pkg::*;
  import elk_mem_pkg::*;

  localparam int unsigned GB_SHIFT = $clog2(GROUP_BYTES);
  localparam int unsigned GROUPS_MAX = MAX_GROUP_REGS * GROUPS_PER_REG;
  localparam int unsigned GIDX_W = $clog2(GROUPS_MAX + 1);
  // Blocks touched by the longest scale gather, RB / 2 tokens from a block's last token.
  localparam int unsigned MAX_BLOCKS = ((REG_BYTES / 2 + 14) >> 4) + 1;
  localparam int unsigned BLK_W = $clog2(MAX_BLOCKS + 1);
  localparam int unsigned PARK_SLOTS = 4;
  localparam int unsigned POOL_SLOTS = 4;
  localparam int unsigned CPL_SLOTS = 4;
  localparam int unsigned CPL_W = $clog2(CPL_SLOTS);
  localparam int unsigned CNT_W = 3;  // bursts of one register, at most four
  localparam int unsigned BCNT_W = $clog2(GROUPS_MAX + 1);

  typedef enum logic [1:0] {
    GJ_GATHER  = 2'd0,
    GJ_SGATHER = 2'd1,
    GJ_LOAD    = 2'd2
  } elk_gjob_op_e;

  // One gather, load or scale gather as it moves through translation and address generation.
  typedef struct packed {
    logic [CTX_W-1:0]                      ctx;
    logic [ROB_W-1:0]                      rob;
    elk_gjob_op_e                          op;
    elk_trap_e                             trap;
    logic [ADDR_W-1:0]                     info;
    logic [CLASS_W-1:0]                    cls;
    logic [2:0]                            nregs;
    logic [MAX_GROUP_REGS-1:0][PREG_W-1:0] pdst;
    logic [TOKEN_W-1:0]                    t0;
    logic [7:0]                            nt;
    logic                                  v_sel;        // V scales and offset
    logic                                  tok_wide;     // 256-byte BF16 tokens
    logic [SEQ_ID_W-1:0]                   seq_id;
    logic [ADDR_W-7:0]                     bt_base;
    logic [BLOCK_W-1:0]                    last_block;   // last block of the sequence
    logic [4:0]                            page_shift;
    logic [ADDR_W-1:0]                     offset;       // KV and head offset, or the load address
    logic [BLK_W-1:0]                      nblocks;
    logic [GIDX_W-1:0]                     data_groups;
  } elk_gjob_t;

  typedef struct packed {
    logic [MAX_BLOCKS-1:0][ADDR_W-1:0] base;
    logic [MAX_BLOCKS-1:0][15:0]       scale;
  } elk_gblocks_t;

  // Burst waiting in the pool for the ordering probe and the scheduler.
  typedef enum logic [2:0] {
    PS_FREE   = 3'd0,
    PS_NEW    = 3'd1,
    PS_PROBED = 3'd2,
    PS_WAIT   = 3'd3,
    PS_READY  = 3'd4
  } elk_pool_state_e;

endpackage
