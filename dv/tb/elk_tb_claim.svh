// CLAIM REGISTERS
localparam bit [APB_ADDR_W-1:0] ADDR_CNT_COPIES = 16'h01e8;
localparam bit [APB_ADDR_W-1:0] ADDR_CLAIM_CTRL = 16'h0200;
localparam bit [APB_ADDR_W-1:0] ADDR_COUNT_BASE_LO = 16'h0208;
localparam bit [APB_ADDR_W-1:0] ADDR_COUNT_BASE_HI = 16'h020c;
localparam bit [APB_ADDR_W-1:0] ADDR_FREE_BASE_LO = 16'h0210;
localparam bit [APB_ADDR_W-1:0] ADDR_FREE_BASE_HI = 16'h0214;
localparam bit [APB_ADDR_W-1:0] ADDR_FREE_SIZE = 16'h0218;
localparam bit [APB_ADDR_W-1:0] ADDR_FREE_HEAD = 16'h021c;
localparam bit [APB_ADDR_W-1:0] ADDR_FREE_TAIL = 16'h0220;
localparam bit [APB_ADDR_W-1:0] ADDR_CLAIM_RESULT = 16'h0240;  // + 8 * ctx

localparam int CLAIM_ENGINE_AWID = 8;
localparam longint unsigned ADDR_MASK = (longint'(1) << ADDR_W) - 1;

// Update writes of a claim, in the order the engine sends them
typedef enum int {
  STAGE_NONE,   // nothing after the copy was issued
  STAGE_COUNT_NEW,  // count of the new frame written, FREE_HEAD advanced
  STAGE_ENTRY,  // block-table entry rewritten as well
  STAGE_ALL     // count of the old frame lowered as well
} elk_claim_stage_e;

// One AXI transfer of the claim engine, as the slave saw it.
class elk_claim_access;
  bit write;
  int id;
  longint unsigned addr;
  longint unsigned cycle;  // AR or AW handshake
  longint unsigned done_cycle;  // last R beat or B, 0 while open
  bit [63:0] strobe;  // bytes of the line written
  bit [1:0] resp;

  function string show();
    return $sformatf("%s id %0d line 0x%010h at cycle %0d, done %0d, strobe %016h", write ?
                     "AW" : "AR", id, addr, cycle, done_cycle, strobe);
  endfunction
endclass

// One CLAIM as the model ran it, with what it read and the memory it changed.
class elk_claim_rec;
  int ctx;
  int unsigned inum;
  int token;
  int block;
  bit [7:0] seq_id;
  int page_shift;
  int cause;
  longint unsigned info;

  longint unsigned entry_addr;
  bit [63:0] entry;  // as read
  int frame;  // f
  longint unsigned count_addr;
  int count;  // of f, as read
  int unsigned head;  // FREE_HEAD before
  int unsigned size;
  longint unsigned free_addr;
  int new_frame;  // g
  longint unsigned new_count_addr;
  bit [15:0] new_count_before;
  longint unsigned source;
  longint unsigned target;
  int lines;
  bit [511:0] target_before[$];  // lines of g before the copy

  bit copied;
  bit [63:0] prev_result;  // CLAIM_RESULT of the context before this one committed
  bit discarded;

  function string show();
    string text = $sformatf("ctx %0d inum %0d token %0d block %0d", ctx, inum, token, block);
    if (cause != TRAP_NONE) return $sformatf("%s: cause %0d info %0d", text, cause, info);
    if (!copied) return $sformatf("%s: frame %0d count 1, kept", text, frame);
    return $sformatf("%s: frame %0d count %0d copied to %0d from ring word %0d", text, frame, count,
                     new_frame, head);
  endfunction

  static function bit [63:0] byte_mask(longint unsigned addr, int bytes);
    bit [63:0] mask = '0;
    for (int b = 0; b < bytes; b++) mask[(addr+b)%64] = 1'b1;
    return mask;
  endfunction

  static function longint unsigned line_of(longint unsigned addr);
    return addr & ADDR_MASK & ~longint'(63);
  endfunction

  // Lines read, in order. A bounds trap reads nothing.
  function void expected_reads(ref longint unsigned lines_out[$]);
    if (cause == TRAP_BOUNDS) return;
    lines_out.push_back(line_of(entry_addr));
    if (cause == TRAP_BT_FAULT) return;
    lines_out.push_back(line_of(count_addr));
    if (cause != TRAP_NONE || !copied) return;
    lines_out.push_back(line_of(free_addr));
    for (int i = 0; i < lines; i++) lines_out.push_back((source + 64 * i) & ADDR_MASK);
  endfunction

  // Lines written and their strobes, in order.
  function void expected_writes(ref longint unsigned lines_out[$], ref bit [63:0] strobes[$]);
    if (cause != TRAP_NONE || !copied) return;
    for (int i = 0; i < lines; i++) begin
      lines_out.push_back((target + 64 * i) & ADDR_MASK);
      strobes.push_back('1);
    end
    lines_out.push_back(line_of(new_count_addr));
    strobes.push_back(byte_mask(new_count_addr, 2));
    lines_out.push_back(line_of(entry_addr));
    strobes.push_back(byte_mask(entry_addr, 8));
    lines_out.push_back(line_of(count_addr));
    strobes.push_back(byte_mask(count_addr, 2));
  endfunction
endclass

// COVER POINTS
// Counted by the claim tests from what the model ran and the monitors saw. Each test names the
// points it must reach.
class elk_claim_cover;
  static int hits[string];

  static function void hit(string point);
    hits[point] = hits.exists(point) ? hits[point] + 1 : 1;
  endfunction

  static function int count(string point);
    return hits.exists(point) ? hits[point] : 0;
  endfunction

  // Points of a claim that ran clean or trapped precisely.
  static function void note(elk_claim_rec rec);
    case (rec.cause)
      TRAP_NONE: begin
        hit(rec.copied ? "copy" : "keep");
        if (rec.copied && rec.head == rec.size - 1) hit("ring_wrap");
        if (rec.copied && rec.page_shift > 12) hit("large_page");
        if (rec.copied && rec.count == 65535) hit("count_65535");
        if (rec.copied && (longint'(rec.new_frame) << rec.page_shift) > ADDR_MASK)
          hit("address_wrap");
      end
      TRAP_BT_FAULT: hit("trap_bt_fault");
      TRAP_BOUNDS: hit("trap_bounds");
      TRAP_NO_FRAME: hit("trap_no_frame");
      TRAP_COUNT: hit("trap_count");
      default: hit($sformatf("trap_%0d", rec.cause));
    endcase
  endfunction

  static function void report(string test);
    foreach (hits[point]) $display("cover claim: %s %0d", point, hits[point]);
  endfunction

  // Returns the points not reached.
  static function int missing(string points[$], ref string missed[$]);
    foreach (points[i]) if (count(points[i]) == 0) missed.push_back(points[i]);
    return missed.size();
  endfunction
endclass
