// Types shared by the modules of the scatter unit.
package elk_scatter_pkg;

  import elk_pkg::*;
  import elk_mem_pkg::*;

  localparam int unsigned NUM_STORES = 8;  // scatters held from issue to merge
  localparam int unsigned SID_W = $clog2(NUM_STORES);
  localparam int unsigned BYTES_W = $clog2(REG_BYTES + 1);
  localparam int unsigned GB_SHIFT = $clog2(GROUP_BYTES);
  localparam int unsigned LINE_BEATS = LINE_BYTES / GROUP_BYTES;
  localparam int unsigned RING_W = $clog2(NUM_RINGS);
  localparam int unsigned IDLE_CLOSE = 64;  // cycles an open line waits for more bytes
  localparam int unsigned QELEMS = GROUP_BYTES / 2;  // BF16 elements of a source group
  localparam int unsigned QELEM_W = $clog2(QELEMS + 1);

  typedef struct packed {
    logic [CTX_W-1:0]                             ctx;
    logic [ROB_W-1:0]                             rob;
    logic [RING_W-1:0]                            ring;
    logic [CLASS_W-1:0]                           cls;
    logic [ADDR_W-1:0]                            base;
    logic [RING_SIZE_W-1:0]                       size;
    logic [RING_SIZE_W-1:0]                       wptr;
    logic [BYTES_W-1:0]                           bytes;
    logic [2:0]                                   groups;
    logic [GROUPS_PER_REG-1:0][STORE_ENTRY_W-1:0] entry;
    logic [STORE_ENTRIES-1:0]                     entry_mask;
    logic                                         quant;       // QSCATTER
    elk_kv_fmt_e                                  qfmt;
    logic [15:0]                                  qmul;        // BF16 multiplier
    logic [QSAT_W-1:0]                            qsat;        // saturated elements, added at commit
  } elk_store_t;

  // Source group of a QSCATTER on its way through the converter and the packer.
  typedef struct packed {
    logic [SID_W-1:0]         sid;
    logic [CTX_W-1:0]         ctx;
    logic [EPOCH_W-1:0]       epoch;  // flush epoch of the context when the data returned
    logic [STORE_ENTRY_W-1:0] entry;
    logic                     half;   // upper half of the output group
    logic                     last;   // last source group of the store
    logic [QELEM_W-1:0]       elems;  // elements below vl
  } elk_quant_tag_t;

  // Bytes of one store for one combining line.
  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic [RING_W-1:0]       ring;
    logic [CLASS_W-1:0]      cls;
    logic [GEN_W-1:0]        gen;
    logic                    strict;  // the generation also holds older reads
    logic [ADDR_W-1:0]       addr;    // line address
    logic [LINE_BYTES-1:0]   mask;
    logic [8*LINE_BYTES-1:0] data;
  } elk_piece_t;

  typedef enum logic [1:0] {
    LS_FREE   = 2'd0,
    LS_OPEN   = 2'd1,  // takes bytes of the next contiguous store of its ring
    LS_CLOSED = 2'd2,  // waits for its turn to be written
    LS_ISSUED = 2'd3   // AW sent, B not yet received
  } elk_line_state_e;

  // CLAIM ENGINE
  typedef struct packed {
    logic [TOKEN_W-1:0] token;
    elk_seq_cfg_t       seq;
    logic [4:0]         page_shift;
  } elk_claim_args_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [ROB_W-1:0] rob;
    elk_claim_args_t  args;
  } elk_claim_start_t;

endpackage
