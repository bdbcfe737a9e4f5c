// INSTRUCTION WORDS
function automatic bit [63:0] encode(elk_op_e op, int vd = 0, int vs1 = 0, int vs2 = 0, int vs3 = 0,
                                     int n = 1, bit [35:0] fields = '0);
  bit [63:0] word;
  word[63:58] = op;
  word[57:53] = vd;
  word[52:48] = vs1;
  word[47:43] = vs2;
  word[42:38] = vs3;
  word[37:36] = n - 1;
  word[35:0]  = fields;
  return word;
endfunction

function automatic bit [63:0] enc_cfg_vl(int vl, int fmt);
  return encode(OP_CFG_VL, .fields(36'(vl) | (36'(fmt) << 16)));
endfunction

function automatic bit [63:0] enc_cfg_rbase(int ring, longint unsigned base);
  bit [63:0] word = encode(OP_CFG_RBASE);
  word[39:0]  = base;
  word[57:56] = ring;
  return word;
endfunction

function automatic bit [63:0] enc_cfg_rsize(int ring, int size, int wptr);
  bit [63:0] word = encode(OP_CFG_RSIZE);
  word[47:24] = size;
  word[23:0]  = wptr;
  word[57:56] = ring;
  return word;
endfunction

// QK with its mask fields, mk in bit 16 and the offset in 15:8
function automatic bit [63:0] enc_qk(int vd, int vs1, int n, int vs3 = 0, int so = 0,
                                     bit mk = 0, int mo = 0, int vs2 = 0);
  return encode(OP_QK, .vd(vd), .vs1(vs1), .vs2(vs2), .vs3(vs3), .n(n),
                .fields((36'(mk) << 16) | (36'(mo & 8'hff) << 8) | 36'(so & 7'h7f)));
endfunction

function automatic bit [63:0] enc_load(int vd, int n, longint unsigned addr);
  return encode(OP_LOAD, .vd(vd), .n(n), .fields(36'(addr >> 6)));
endfunction

function automatic bit [63:0] enc_scatter(int vs1, int ring, int es);
  return encode(OP_SCATTER, .vs1(vs1), .fields((36'(ring) << 34) | (36'(es) << 32)));
endfunction

function automatic bit [63:0] enc_qscatter(int vs1, int ring, int qf, bf16_t qm);
  return encode(OP_QSCATTER, .vs1(vs1), .fields((36'(ring) << 34) | (36'(qf) << 32) | 36'(qm)));
endfunction

function automatic bit [63:0] enc_claim(int token, bit noise = 1);
  bit [63:0] word = encode(OP_CLAIM);
  // Every field but the token is ignored, so noise there must change nothing.
  if (noise) word[57:16] = {$urandom, $urandom};
  word[15:0] = token;
  return word;
endfunction

function automatic string op_name(bit [63:0] word);
  elk_op_e op = elk_op_e'(word[63:58]);
  string   name = op.name();
  if (name == "") name = $sformatf("op%02h", word[63:58]);
  return name;
endfunction

class elk_trap_rec;
  bit valid;
  int cause;
  bit imprecise;
  int unsigned inum;
  longint unsigned info;

  function string show();
    return $sformatf("valid %0d cause %0d imprecise %0d inum %0d info 0x%0h", valid, cause,
                     imprecise, inum, info);
  endfunction
endclass

// Architectural state of one context.
class elk_ctx_state;
  bit [7:0] vreg[32][];
  int unsigned vl;
  int fmt;
  bit [7:0] seq_id;
  int unsigned seq_len;
  longint unsigned bt_base;
  int page_shift;
  int head_shift;
  int k_off;
  int v_off;
  longint unsigned ring_base[NUM_RINGS];
  int unsigned ring_size[NUM_RINGS];
  int unsigned ring_wptr[NUM_RINGS];
  int qos;
  bit [7:0] query[];
  int qfmt;
  f32_t acc[];
  int afmt;
  int unsigned inum;
  int unsigned commits;
  elk_trap_rec trap;

  function new();
    foreach (vreg[r]) vreg[r] = new[REG_BYTES];
    query = new[2048];
    acc   = new[HEAD_DIM * QHEADS];
    trap  = new();
  endfunction
endclass

class elk_model_mark;
  int claims;
  int unsigned free_head;
  longint unsigned copies;
  bit any_trap;
  bit [63:0] results[NUM_CTX];
  int unsigned inum[NUM_CTX];
  int unsigned commits[NUM_CTX];
  bit [1:0] trap[NUM_CTX];
  int trap_cause[NUM_CTX];
  int unsigned trap_inum[NUM_CTX];
  longint unsigned trap_info[NUM_CTX];
endclass

// TRANSACTION-LEVEL REFERENCE MODEL
class elk_model;
  elk_mem mem;
  elk_ctx_state ctx[NUM_CTX];
  bit verbose;
  longint unsigned macs;  // committed QK and PV, 1024 a token of capacity
  longint unsigned bt_fault_lines[$];  // block-table lines whose walk gets an AXI error
  longint unsigned writer[longint unsigned];  // per byte: context and number of the last scatter
  bit any_trap;
  longint unsigned qsat;  // CNT_QSAT
  longint unsigned qscatters;  // executed, for the tests that read CNT_QSAT
  int qsat_of[longint unsigned];  // by context and instruction number, until a bus error rewinds

  // CLAIM ENGINE
  longint unsigned count_base;
  longint unsigned free_base;
  int unsigned free_size;
  int unsigned free_head;
  int unsigned free_tail;
  bit claim_hold;
  bit [63:0] claim_result[NUM_CTX];  // +0 in 31:0, the instruction number in 63:32
  longint unsigned copies;  // CNT_COPIES
  elk_claim_rec claims[$];  // every CLAIM run, in model order
  bit claim_regs_used;

  function new(elk_mem image);
    mem = image;
    foreach (ctx[c]) ctx[c] = new();
  endfunction

  // GROUP ACCESS
  function void read_group(int c, int base, int n, ref bit [7:0] data[]);
    data = new[n * REG_BYTES];
    for (int r = 0; r < n; r++)
    for (int b = 0; b < REG_BYTES; b++) data[r*REG_BYTES+b] = ctx[c].vreg[base+r][b];
  endfunction

  function void write_group(int c, int base, int n, bit [7:0] data[]);
    for (int r = 0; r < n; r++)
    for (int b = 0; b < REG_BYTES; b++) ctx[c].vreg[base+r][b] = data[r*REG_BYTES+b];
  endfunction

  static function f32_t get_f32(bit [7:0] data[], int e);
    return {data[4*e+3], data[4*e+2], data[4*e+1], data[4*e]};
  endfunction

  static function void put_f32(ref bit [7:0] data[], input int e, input f32_t value);
    for (int i = 0; i < 4; i++) data[4*e+i] = value[8*i+:8];
  endfunction

  static function bf16_t get_bf16(bit [7:0] data[], int e);
    return {data[2*e+1], data[2*e]};
  endfunction

  static function void put_bf16(ref bit [7:0] data[], input int e, input bf16_t value);
    data[2*e]   = value[7:0];
    data[2*e+1] = value[15:8];
  endfunction

  function int token_bytes(int c);
    return (ctx[c].fmt == KV_BF16) ? 256 : 128;
  endfunction

  // Token capacity of a group, 0 if not a whole number of at least one.
  function int capacity(int c, int n);
    int bytes = n * REG_BYTES;
    if (bytes % token_bytes(c) != 0 || bytes < token_bytes(c)) return 0;
    return bytes / token_bytes(c);
  endfunction

  function bit [63:0] bt_entry(int c, int block);
    return mem.read_dword(ctx[c].bt_base + 8 * block);
  endfunction

  function longint unsigned token_addr(int c, bit is_v, int head, int token);
    elk_bt_entry_t   entry = bt_entry(c, token >> 4);
    longint unsigned addr;
    addr = longint'(entry.frame) << ctx[c].page_shift;
    addr += longint'(is_v ? ctx[c].v_off : ctx[c].k_off) << 12;
    addr += longint'(head) << ctx[c].head_shift;
    addr += longint'(token & 15) * token_bytes(c);
    return addr & ((longint'(1) << ADDR_W) - 1);
  endfunction

  // Bounds and block-table checks shared by the gathers; returns a trap cause.
  function int check_tokens(int c, int t0, int nt, ref longint unsigned info);
    if (t0 + nt > ctx[c].seq_len) begin
      info = t0;
      return TRAP_BOUNDS;
    end
    for (int b = t0 >> 4; b <= (t0 + nt - 1) >> 4; b++) begin
      elk_bt_entry_t   entry = bt_entry(c, b);
      longint unsigned line = (ctx[c].bt_base + 8 * b) & ~longint'(63);
      if (!entry.valid || line inside {bt_fault_lines}) begin
        info = b;
        return TRAP_BT_FAULT;
      end
    end
    return TRAP_NONE;
  endfunction

  static function bit group_ok(int base, int n);
    return base + n <= NUM_AREGS;
  endfunction

  // EXECUTION
  // Runs one accepted word. Returns -1 if the context discards it, otherwise the
  // trap cause (0 for none).
  function int execute(int c, bit [63:0] word);
    int cause;
    longint unsigned info;
    if (ctx[c].trap.valid) return -1;
    info  = 0;
    cause = run(c, word, info);
    if (verbose)
      $display(
          "model: ctx %0d inum %0d %s %016h -> %0d", c, ctx[c].inum, op_name(word), word, cause
      );
    if (cause != TRAP_NONE) begin
      any_trap = 1;
      ctx[c].trap.valid = 1;
      ctx[c].trap.cause = cause;
      ctx[c].trap.imprecise = 0;
      ctx[c].trap.inum = ctx[c].inum;
      ctx[c].trap.info = info;
      return cause;
    end
    if (word[63:58] inside {OP_QK, OP_PV}) macs += 1024 * capacity(c, int'(word[37:36]) + 1);
    ctx[c].inum++;
    ctx[c].commits++;
    return TRAP_NONE;
  endfunction

  function void resume(int c);
    ctx[c].trap.valid = 0;
  endfunction

  // An AXI error response: the record names the oldest uncommitted instruction.
  function void bus_error(int c, int unsigned oldest, longint unsigned addr);
    if (ctx[c].trap.valid) return;
    discard_claims(c, oldest);
    any_trap = 1;
    ctx[c].trap.valid = 1;
    ctx[c].trap.cause = TRAP_BUS;
    ctx[c].trap.imprecise = 1;
    ctx[c].trap.inum = oldest;
    ctx[c].trap.info = addr;
    ctx[c].commits -= ctx[c].inum - oldest;
    foreach (qsat_of[key])
    if (key >> 32 == c) begin
      if (key[31:0] >= oldest) qsat -= qsat_of[key];
      qsat_of.delete(key);
    end
    ctx[c].inum = oldest;
  endfunction

  function int run(int c, bit [63:0] w, ref longint unsigned info);
    elk_ctx_state s = ctx[c];
    int vd = w[57:53];
    int vs1 = w[52:48];
    int vs2 = w[47:43];
    int vs3 = w[42:38];
    int n = int'(w[37:36]) + 1;
    bit [7:0] data[];
    bit [7:0] src_a[];
    bit [7:0] src_b[];
    bit [7:0] src_c[];

    case (w[63:58])
      // CONFIGURATION
      OP_CFG_VL: begin
        if (w[17:16] == 3) return TRAP_ILLEGAL;
        s.vl  = w[15:0];
        s.fmt = w[17:16];
      end
      OP_CFG_SEQ: begin
        s.seq_id  = w[57:50];
        s.seq_len = w[49:34];
        s.bt_base = longint'(w[33:0]) << 6;
      end
      OP_CFG_GEOM: begin
        if (w[4:0] < 12 || w[4:0] > 24) return TRAP_ILLEGAL;
        s.page_shift = w[4:0];
        s.head_shift = w[12:8];
        s.k_off = w[23:16];
        s.v_off = w[31:24];
      end
      OP_CFG_RBASE: s.ring_base[w[57:56]] = w[39:0];
      OP_CFG_RSIZE: begin
        s.ring_size[w[57:56]] = w[47:24];
        s.ring_wptr[w[57:56]] = w[23:0];
      end
      OP_CFG_QOS:   s.qos = w[2:0];

      // MEMORY
      OP_GATHER: begin
        int tcap = capacity(c, n);
        int tb = token_bytes(c);
        int nt = w[23:16];
        int t0 = w[15:0];
        int cause;
        if (!group_ok(vd, n) || tcap == 0 || nt == 0 || nt > tcap) return TRAP_ILLEGAL;
        cause = check_tokens(c, t0, nt, info);
        if (cause != TRAP_NONE) return cause;
        data = new[n * REG_BYTES];
        foreach (data[i]) data[i] = 0;
        for (int j = 0; j < nt; j++) begin
          longint unsigned addr = token_addr(c, w[31], w[30:27], t0 + j);
          for (int b = 0; b < tb; b++) data[j*tb+b] = mem.read_byte(addr + b);
        end
        write_group(c, vd, n, data);
      end
      OP_SGATHER: begin
        int nt = w[23:16];
        int t0 = w[15:0];
        int cause;
        if (nt == 0 || nt > REG_BYTES / 2) return TRAP_ILLEGAL;
        cause = check_tokens(c, t0, nt, info);
        if (cause != TRAP_NONE) return cause;
        data = new[REG_BYTES];
        foreach (data[i]) data[i] = 0;
        for (int i = 0; i < nt; i++) begin
          elk_bt_entry_t entry = bt_entry(c, (t0 + i) >> 4);
          put_bf16(data, i, w[31] ? entry.v_scale : entry.k_scale);
        end
        write_group(c, vd, 1, data);
      end
      OP_LOAD: begin
        if (!group_ok(vd, n)) return TRAP_ILLEGAL;
        mem.read_bytes(longint'(w[33:0]) << 6, n * REG_BYTES, data);
        write_group(c, vd, n, data);
      end
      OP_SCATTER: begin
        int ring = w[35:34];
        int es = w[33:32];
        int bytes;
        if (es == 3) return TRAP_ILLEGAL;
        bytes = s.vl << es;
        if (s.vl == 0 || bytes > REG_BYTES) return TRAP_ILLEGAL;
        if (s.ring_base[ring] % 64 != 0 || s.ring_size[ring] % 64 != 0 || s.ring_size[ring] == 0 ||
            s.ring_size[ring] < bytes || s.ring_wptr[ring] >= s.ring_size[ring] ||
            s.ring_wptr[ring] % (1 << es) != 0) begin
          info = ring;
          return TRAP_RING;
        end
        if (verbose)
          $display(
              "model: ctx %0d inum %0d scatter of v%0d to 0x%0h, %0d bytes",
              c,
              s.inum,
              vs1,
              s.ring_base[ring] + s.ring_wptr[ring],
              bytes
          );
        for (int k = 0; k < bytes; k++) begin
          longint unsigned addr = s.ring_base[ring] + (s.ring_wptr[ring] + k) % s.ring_size[ring];
          mem.write_byte(addr, s.vreg[vs1][k]);
          writer[addr] = (longint'(c) << 32) | s.inum;
        end
        s.ring_wptr[ring] = (s.ring_wptr[ring] + bytes) % s.ring_size[ring];
      end
      OP_QSCATTER: begin
        int ring = w[35:34];
        int qf = w[33:32];
        bf16_t qm = w[15:0];
        int saturated_count = 0;
        if (s.vl == 0 || 2 * s.vl > REG_BYTES || !(qf inside {KV_FP8, KV_INT8}))
          return TRAP_ILLEGAL;
        if (s.ring_base[ring] % 64 != 0 || s.ring_size[ring] % 64 != 0 || s.ring_size[ring] == 0 ||
            s.ring_size[ring] < s.vl || s.ring_wptr[ring] >= s.ring_size[ring]) begin
          info = ring;
          return TRAP_RING;
        end
        if (verbose)
          $display(
              "model: ctx %0d inum %0d qscatter of v%0d to 0x%0h, %0d bytes, format %0d, multiplier %04h",
              c,
              s.inum,
              vs1,
              s.ring_base[ring] + s.ring_wptr[ring],
              s.vl,
              qf,
              qm
          );
        for (int k = 0; k < s.vl; k++) begin
          longint unsigned addr = s.ring_base[ring] + (s.ring_wptr[ring] + k) % s.ring_size[ring];
          bit saturated;
          mem.write_byte(addr, quantize(get_bf16(s.vreg[vs1], k), qm, qf, saturated));
          writer[addr] = (longint'(c) << 32) | s.inum;
          saturated_count += saturated;
        end
        s.ring_wptr[ring] = (s.ring_wptr[ring] + s.vl) % s.ring_size[ring];
        qsat += saturated_count;
        qscatters++;
        if (saturated_count != 0) qsat_of[(longint'(c) << 32) | s.inum] = saturated_count;
      end
      OP_FENCE: ;
      OP_CLAIM: return claim(c, w, info);

      // MAC ARRAY
      OP_QLOAD: begin
        int slice = w[4:0];
        if (!group_ok(vs1, n) || (slice + n) * REG_BYTES > 2048) return TRAP_ILLEGAL;
        read_group(c, vs1, n, data);
        foreach (data[i]) s.query[slice*REG_BYTES+i] = data[i];
        s.qfmt = s.fmt;
      end
      OP_QK: begin
        int tcap = capacity(c, n);
        int so = w[6:0];
        int mo = w[15:8];
        bit masked = w[16];
        if (!group_ok(vs1, n) || tcap == 0 || s.fmt != s.qfmt) return TRAP_ILLEGAL;
        if (s.fmt == KV_INT8 && so + tcap > REG_BYTES / 2) return TRAP_ILLEGAL;
        if (masked && mo + tcap > REG_BYTES) return TRAP_ILLEGAL;
        read_group(c, vs1, n, src_a);
        src_c = s.vreg[vs3];
        // The mask register is a source only when mk is set
        if (masked) src_b = s.vreg[vs2];
        data = new[REG_BYTES];
        foreach (data[i]) data[i] = 0;
        for (int j = 0; j < tcap; j++)
        for (int h = 0; h < QHEADS; h++)
        if (masked && !src_b[mo+j][h]) put_f32(data, j * 8 + h, F32_NINF);
        else put_f32(data, j * 8 + h, qk_score(c, src_a, src_c, j, h, so));
        write_group(c, vd, 1, data);
      end
      OP_PV: begin
        int tcap = capacity(c, n);
        int so = w[6:0];
        int po = w[11:8];
        if (!group_ok(vs1, n) || tcap == 0 || s.fmt != s.afmt) return TRAP_ILLEGAL;
        if ((po + tcap) * 16 > REG_BYTES) return TRAP_ILLEGAL;
        if (s.fmt == KV_INT8 && so + tcap > REG_BYTES / 2) return TRAP_ILLEGAL;
        read_group(c, vs1, n, src_a);
        src_b = s.vreg[vs2];
        src_c = s.vreg[vs3];
        for (int j = 0; j < tcap; j++) begin
          for (int h = 0; h < QHEADS; h++) begin
            f32_t p = bf16_to_f32(get_bf16(src_b, (po + j) * 8 + h));
            if (s.fmt == KV_INT8) p = f32_mul(p, bf16_to_f32(get_bf16(src_c, so + j)));
            for (int d = 0; d < HEAD_DIM; d++) begin
              f32_t v = bf16_to_f32(kv_elem(src_a, j * token_bytes(c), d, s.fmt));
              s.acc[h*HEAD_DIM+d] = f32_add(s.acc[h*HEAD_DIM+d], f32_mul(p, v));
            end
          end
        end
      end
      OP_RESCALE: begin
        src_b = s.vreg[vs2];
        for (int h = 0; h < QHEADS; h++) begin
          int k = rescale_exponent(get_f32(src_b, h));
          for (int d = 0; d < HEAD_DIM; d++)
          s.acc[h*HEAD_DIM+d] = f32_scale2(s.acc[h*HEAD_DIM+d], k);
        end
      end
      OP_ACCRD: begin
        int slice = w[5:0];
        if (!group_ok(vd, n) || (slice + n) * REG_BYTES > 4096) return TRAP_ILLEGAL;
        data = new[n * REG_BYTES];
        for (int e = 0; e < n * REG_BYTES / 4; e++) put_f32(data, e, s.acc[slice*REG_BYTES/4+e]);
        write_group(c, vd, n, data);
      end
      OP_ACCCLR: begin
        foreach (s.acc[i]) s.acc[i] = 32'h0;
        s.afmt = s.fmt;
      end

      // VECTOR ALU
      OP_VADD, OP_VMUL, OP_VMAX, OP_VADDR, OP_VMULR, OP_VMAXR, OP_VADDI, OP_VMULI, OP_VMAXI,
      OP_EXP2, OP_RECIP, OP_CEIL, OP_VMOV, OP_RMAX, OP_RSUM, OP_CVTFB, OP_CVTBF, OP_EXP2B,
      OP_RSUMB: begin
        elk_op_e op = elk_op_e'(w[63:58]);
        bit two_groups = op inside {OP_VADD, OP_VMUL, OP_VMAX};
        int out_regs = alu_dest_regs(op, n);
        int limit = (op == OP_RSUMB) ? n * REG_BYTES / 2 : n * REG_BYTES / 4;
        if (!group_ok(vd, out_regs) || !group_ok(vs1, n) || (two_groups && !group_ok(vs2, n)))
          return TRAP_ILLEGAL;
        if (s.vl == 0 || s.vl > limit) return TRAP_ILLEGAL;
        read_group(c, vs1, n, src_a);
        read_group(c, vs2, two_groups ? n : 1, src_b);
        data = new[out_regs * REG_BYTES];
        foreach (data[i]) data[i] = 0;
        alu(op, s.vl, w[31:0], src_a, src_b, data);
        write_group(c, vd, out_regs, data);
      end
      default: return TRAP_ILLEGAL;
    endcase
    return TRAP_NONE;
  endfunction

  // CLAIM
  function bit [15:0] read_count(longint unsigned addr);
    return {mem.read_byte((addr + 1) & ADDR_MASK), mem.read_byte(addr & ADDR_MASK)};
  endfunction

  function void write_count(longint unsigned addr, bit [15:0] value);
    mem.write_byte(addr & ADDR_MASK, value[7:0]);
    mem.write_byte((addr + 1) & ADDR_MASK, value[15:8]);
  endfunction

  function longint unsigned count_addr(int frame);
    return (count_base + 2 * longint'(frame)) & ADDR_MASK;
  endfunction

  function int claim(int c, bit [63:0] w, ref longint unsigned info);
    elk_ctx_state s = ctx[c];
    elk_claim_rec rec = new();
    elk_bt_entry_t entry;
    longint unsigned line;
    rec.ctx = c;
    rec.inum = s.inum;
    rec.token = w[15:0];
    rec.block = rec.token >> 4;
    rec.seq_id = s.seq_id;
    rec.page_shift = s.page_shift;
    rec.size = free_size;
    rec.head = free_head;
    claims.push_back(rec);

    // Bounds, entry and count
    if (rec.token >= s.seq_len) begin
      info = rec.token;
      rec.cause = TRAP_BOUNDS;
      rec.info = info;
      return rec.cause;
    end
    rec.entry_addr = (s.bt_base + 8 * rec.block) & ADDR_MASK;
    rec.entry = mem.read_dword(rec.entry_addr);
    entry = rec.entry;
    line = rec.entry_addr & ~longint'(63);
    info = rec.block;
    rec.info = info;
    if (!entry.valid || line inside {bt_fault_lines}) begin
      rec.cause = TRAP_BT_FAULT;
      return rec.cause;
    end
    rec.frame = entry.frame;
    rec.count_addr = count_addr(rec.frame);
    rec.count = read_count(rec.count_addr);
    if (rec.count == 0) begin
      rec.cause = TRAP_COUNT;
      return rec.cause;
    end
    rec.prev_result = claim_result[c];
    if (rec.count == 1) begin
      claim_result[c] = {s.inum, 1'b1, 1'b0, 2'b0, 28'(rec.frame)};
      return TRAP_NONE;
    end

    // Free frame
    if (free_head == free_tail) begin
      rec.cause = TRAP_NO_FRAME;
      return rec.cause;
    end
    rec.free_addr = (free_base + 4 * longint'(free_head)) & ADDR_MASK;
    rec.new_frame = mem.read_word(rec.free_addr) & 32'h0fff_ffff;
    rec.new_count_addr = count_addr(rec.new_frame);
    rec.new_count_before = read_count(rec.new_count_addr);

    // Copy
    rec.source = (longint'(rec.frame) << s.page_shift) & ADDR_MASK;
    rec.target = (longint'(rec.new_frame) << s.page_shift) & ADDR_MASK;
    rec.lines = (1 << s.page_shift) / 64;
    for (int i = 0; i < rec.lines; i++) begin
      longint unsigned from = ((rec.source >> 6) + i) & (ADDR_MASK >> 6);
      longint unsigned to = ((rec.target >> 6) + i) & (ADDR_MASK >> 6);
      rec.target_before.push_back(mem.lines.exists(to) ? mem.lines[to] : '0);
      mem.lines[to] = mem.lines.exists(from) ? mem.lines[from] : '0;
    end

    // Updates
    write_count(rec.new_count_addr, 1);
    free_head = (free_head + 1 == free_size) ? 0 : free_head + 1;
    entry.frame = rec.new_frame;
    mem.write_dword(rec.entry_addr, entry);
    write_count(rec.count_addr, 16'(rec.count - 1));
    rec.copied = 1;
    copies++;
    claim_result[c] = {s.inum, 1'b1, 1'b1, 2'b0, 28'(rec.new_frame)};
    if (verbose) $display("model: claim %s", rec.show());
    return TRAP_NONE;
  endfunction

  // A bus error discards every uncommitted CLAIM of the context: none of them writes
  // CLAIM_RESULT or counts a copy. Memory is set by claim_partial.
  function void discard_claims(int c, int unsigned oldest);
    for (int i = claims.size() - 1; i >= 0; i--) begin
      elk_claim_rec rec = claims[i];
      if (rec.ctx != c || rec.inum < oldest || rec.discarded || rec.cause != TRAP_NONE) continue;
      rec.discarded = 1;
      claim_result[c] = rec.prev_result;
      if (rec.copied) copies--;
    end
  endfunction

  // Memory and FREE_HEAD after a discarded claim that had issued the update writes up to stage.
  // STAGE_NONE leaves the copy's target as it was before, and the caller takes the lines the
  // design wrote.
  function void claim_partial(elk_claim_rec rec, elk_claim_stage_e stage);
    elk_bt_entry_t entry = rec.entry;
    if (!rec.copied) return;
    if (stage == STAGE_ALL) return;
    write_count(rec.count_addr, 16'(rec.count));
    if (stage == STAGE_ENTRY) return;
    mem.write_dword(rec.entry_addr, entry);
    if (stage == STAGE_COUNT_NEW) return;
    write_count(rec.new_count_addr, rec.new_count_before);
    free_head = rec.head;
    for (int i = 0; i < rec.lines; i++)
      mem.lines[((rec.target >> 6) + i) & (ADDR_MASK >> 6)] = rec.target_before[i];
  endfunction

  // Undo of claims tried in one order, so that another order can be tried
  function void mark(ref elk_model_mark saved);
    saved = new();
    saved.claims = claims.size();
    saved.free_head = free_head;
    saved.copies = copies;
    saved.any_trap = any_trap;
    foreach (ctx[c]) begin
      saved.results[c] = claim_result[c];
      saved.inum[c] = ctx[c].inum;
      saved.commits[c] = ctx[c].commits;
      saved.trap[c] = {ctx[c].trap.valid, ctx[c].trap.imprecise};
      saved.trap_cause[c] = ctx[c].trap.cause;
      saved.trap_inum[c] = ctx[c].trap.inum;
      saved.trap_info[c] = ctx[c].trap.info;
    end
  endfunction

  function void rewind(elk_model_mark saved);
    while (claims.size() > saved.claims) claim_partial(claims.pop_back(), STAGE_NONE);
    free_head = saved.free_head;
    copies = saved.copies;
    any_trap = saved.any_trap;
    foreach (ctx[c]) begin
      claim_result[c] = saved.results[c];
      ctx[c].inum = saved.inum[c];
      ctx[c].commits = saved.commits[c];
      {ctx[c].trap.valid, ctx[c].trap.imprecise} = saved.trap[c];
      ctx[c].trap.cause = saved.trap_cause[c];
      ctx[c].trap.inum = saved.trap_inum[c];
      ctx[c].trap.info = saved.trap_info[c];
    end
  endfunction

  // CLAIM REGISTERS
  function void claim_reg_write(bit [APB_ADDR_W-1:0] addr, bit [31:0] data);
    claim_regs_used = 1;
    case (addr)
      ADDR_CLAIM_CTRL: claim_hold = data[0];
      ADDR_COUNT_BASE_LO: count_base = {count_base[39:32], data[31:6], 6'b0};
      ADDR_COUNT_BASE_HI: count_base = {data[7:0], count_base[31:0]};
      ADDR_FREE_BASE_LO: free_base = {free_base[39:32], data[31:6], 6'b0};
      ADDR_FREE_BASE_HI: free_base = {data[7:0], free_base[31:0]};
      ADDR_FREE_SIZE: free_size = data[23:0];
      ADDR_FREE_HEAD: if (data < free_size) free_head = data;
      ADDR_FREE_TAIL: if (data < free_size) free_tail = data;
      default: ;
    endcase
  endfunction

  // The value a read returns while the engine is idle.
  function bit [31:0] claim_reg_read(bit [APB_ADDR_W-1:0] addr);
    if (addr >= ADDR_CLAIM_RESULT && addr < ADDR_CLAIM_RESULT + 8 * NUM_CTX)
      return claim_result[(addr-ADDR_CLAIM_RESULT)/8][32*addr[2]+:32];
    case (addr)
      ADDR_CNT_COPIES: return copies[31:0];
      ADDR_CNT_COPIES + 4: return copies[63:32];
      ADDR_CLAIM_CTRL: return 32'(claim_hold);
      ADDR_COUNT_BASE_LO: return {count_base[31:6], 6'b0};
      ADDR_COUNT_BASE_HI: return 32'(count_base[39:32]);
      ADDR_FREE_BASE_LO: return {free_base[31:6], 6'b0};
      ADDR_FREE_BASE_HI: return 32'(free_base[39:32]);
      ADDR_FREE_SIZE: return free_size;
      ADDR_FREE_HEAD: return free_head;
      ADDR_FREE_TAIL: return free_tail;
      default: return 0;
    endcase
  endfunction

  function f32_t qk_score(int c, bit [7:0] kgroup[], bit [7:0] scales[], int j, int h, int so);
    int fmt = ctx[c].fmt;
    int ebytes = (fmt == KV_BF16) ? 2 : 1;
    int per_group = GROUP_BYTES / ebytes;
    int groups = HEAD_DIM / per_group;
    int offset = j * token_bytes(c);
    bf16_t q[];
    bf16_t k[];
    f32_t sums[];
    f32_t dot;
    q = new[per_group];
    k = new[per_group];
    sums = new[groups];
    for (int g = 0; g < groups; g++) begin
      for (int i = 0; i < per_group; i++) begin
        int d = g * per_group + i;
        q[i] = get_bf16(ctx[c].query, h * HEAD_DIM + d);
        k[i] = kv_elem(kgroup, offset, d, fmt);
      end
      sums[g] = qk_group_sum(q, k);
    end

    // Pairwise tree in group order
    for (int width = groups / 2; width > 0; width /= 2) begin
      for (int i = 0; i < width; i++) sums[i] = f32_add(sums[2*i], sums[2*i+1]);
    end
    dot = sums[0];
    if (fmt == KV_INT8) dot = f32_mul(dot, bf16_to_f32(get_bf16(scales, so + j)));
    return dot;
  endfunction

  // Registers written by an ALU operation whose source group has n registers.
  static function int alu_dest_regs(elk_op_e op, int n);
    if (op inside {OP_RMAX, OP_RSUM, OP_RSUMB}) return 1;
    if (op == OP_EXP2B) return (n + 1) / 2;
    return n;
  endfunction

  function void alu(elk_op_e op, int vl, f32_t imm, bit [7:0] a[], bit [7:0] b[],
                    ref bit [7:0] out[]);
    case (op)
      OP_RMAX, OP_RSUM, OP_RSUMB: begin
        for (int r = 0; r < 8; r++) begin
          f32_t best = F32_NINF;
          f32_t part[4] = '{default: 32'h0};
          for (int j = 0; r + 8 * j < vl; j++) begin
            f32_t x = (op == OP_RSUMB) ? bf16_to_f32(get_bf16(a, r + 8 * j)) : get_f32(a, r + 8 * j);
            if (op == OP_RMAX) best = f32_max(best, x);
            else part[j%4] = f32_add(part[j%4], x);
          end
          put_f32(out, r, (op == OP_RMAX) ? best : f32_add(
                  f32_add(part[0], part[1]), f32_add(part[2], part[3])));
        end
      end
      OP_CVTFB: for (int e = 0; e < vl; e++) put_bf16(out, e, f32_to_bf16(get_f32(a, e)));
      OP_EXP2B:
      for (int e = 0; e < vl; e++)
      put_bf16(out, e, f32_to_bf16(f32_exp2(f32_add(f32_mul(get_f32(a, e), imm), get_f32(b, e % 8)))));
      OP_CVTBF: for (int e = 0; e < vl; e++) put_f32(out, e, bf16_to_f32(get_bf16(a, e)));
      default: begin
        for (int e = 0; e < vl; e++) begin
          f32_t x = get_f32(a, e);
          f32_t y;
          f32_t r;
          case (op)
            OP_VADD, OP_VMUL, OP_VMAX: y = get_f32(b, e);
            OP_VADDR, OP_VMULR, OP_VMAXR, OP_EXP2: y = get_f32(b, e % 8);
            default: y = imm;
          endcase
          case (op)
            OP_VADD, OP_VADDR, OP_VADDI: r = f32_add(x, y);
            OP_VMUL, OP_VMULR, OP_VMULI: r = f32_mul(x, y);
            OP_VMAX, OP_VMAXR, OP_VMAXI: r = f32_max(x, y);
            OP_EXP2: begin
              r = f32_exp2(f32_add(f32_mul(x, imm), y));
              if (verbose)
                $display(
                    "model: exp2 element %0d: x %08h imm %08h row %08h argument %08h -> %08h",
                    e,
                    x,
                    imm,
                    y,
                    f32_add(
                        f32_mul(x, imm), y
                    ),
                    r
                );
            end
            OP_RECIP: r = f32_recip(x);
            OP_CEIL: r = f32_ceil(x);
            default: r = x;  // VMOV, bit for bit
          endcase
          put_f32(out, e, r);
        end
      end
    endcase
  endfunction

endclass

// RESULTS FOR THE COMMIT MONITOR
// Registers vd onwards as one instruction left them, kept until the instruction commits.
class elk_result_rec;
  int vd;
  bit [7:0] bytes[];

  function bit [GROUP_W-1:0] group(int r, int g);
    bit [GROUP_W-1:0] value;
    for (int b = 0; b < GROUP_BYTES; b++)
    value[8*b+:8] = bytes[(r*GROUPS_PER_REG+g)*GROUP_BYTES+b];
    return value;
  endfunction
endclass

class elk_model_results;
  elk_result_rec results[longint unsigned];

  static function longint unsigned key(int c, int unsigned inum);
    return (longint'(c) << 32) | inum;
  endfunction

  static function bit writes_vd(bit [63:0] word);
    return word[63:58] inside {OP_GATHER, OP_SGATHER, OP_LOAD, OP_QK, OP_ACCRD} ||
        word[63:58] >= 6'h20;
  endfunction

  // A number that runs again after a trap takes the newer result.
  function void record(elk_model model, int c, bit [63:0] word);
    elk_result_rec rec;
    int regs;
    if (!writes_vd(word)) return;
    rec = new();
    rec.vd = word[57:53];
    regs = (NUM_AREGS - rec.vd < MAX_GROUP_REGS) ? NUM_AREGS - rec.vd : MAX_GROUP_REGS;
    rec.bytes = new[MAX_GROUP_REGS * REG_BYTES];
    for (int r = 0; r < regs; r++)
    for (int b = 0; b < REG_BYTES; b++) rec.bytes[r*REG_BYTES+b] = model.ctx[c].vreg[rec.vd+r][b];
    results[key(c, model.ctx[c].inum - 1)] = rec;
  endfunction

  function elk_result_rec take(int c, int unsigned inum);
    elk_result_rec rec;
    if (!results.exists(key(c, inum))) return null;
    rec = results[key(c, inum)];
    results.delete(key(c, inum));
    return rec;
  endfunction
endclass
