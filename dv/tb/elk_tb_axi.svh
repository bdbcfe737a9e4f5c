class elk_axi_burst;
  longint unsigned addr;
  int id;
  int beats;
  int sent;
  longint unsigned ready_cycle;
  bit [1:0] resp;
  int qos;
  longint unsigned accept_cycle;
  elk_claim_access access;  // claim engine transfers only
endclass

class elk_axi_region;
  longint unsigned low;
  longint unsigned high;  // exclusive
  int              value;  // latency, or error responses left
  bit              claim_only;  // errors: only transfers of the claim engine take them
endclass

// AXI4 slave with memory, random latency and backpressure, and protocol checks.
class elk_axi_slave;
  virtual elk_tb_if vif;
  elk_mem mem;

  // SETTINGS
  int read_latency_min = 100;
  int read_latency_max = 250;
  int write_latency_min = 10;
  int write_latency_max = 60;
  int ar_stall_pct = 10;
  int aw_stall_pct = 10;
  int w_stall_pct = 10;
  int r_gap_pct = 5;
  int b_gap_pct = 10;
  elk_axi_region slow_regions[$];
  elk_axi_region read_errors[$];
  elk_axi_region write_errors[$];
  int burst_latency[longint unsigned];  // one-shot latency of the next burst at an address
  bit r_hold;  // no data beat starts while set, walks still return
  bit r_oldest_first;  // R takes the burst that became ready first, whole

  // STATE
  elk_axi_burst reads[$];
  elk_axi_burst aw_queue[$];
  elk_axi_burst b_pending[$];
  bit [AXI_DATA_W-1:0] w_data[$];
  bit [AXI_STRB_W-1:0] w_strb[$];
  bit w_last[$];
  bit id_busy[int];
  bit line_busy[longint unsigned];  // write lines between AW and B
  elk_axi_burst r_current;
  elk_axi_burst b_current;
  longint unsigned cycle;
  int errors;

  // STATISTICS, cleared with the design's counters
  longint unsigned tag_beats;
  longint unsigned busy_cycles;
  longint unsigned walks;
  longint unsigned class_beats[NUM_CLASSES];
  longint unsigned read_bursts;
  elk_axi_region kv_regions[$];  // where the measured gathers read
  longint unsigned last_kv_cycle;  // cycle of the last R beat from those regions
  longint unsigned tag_beats_at_kv;  // tag_beats at that beat
  longint unsigned read_beats;
  longint unsigned write_bursts;
  longint unsigned error_reads[$];  // burst addresses answered with SLVERR
  longint unsigned error_writes[$];

  // CLAIM ENGINE
  elk_claim_access claim_log[$];  // every claim transfer, in AR and AW order
  longint unsigned claim_ar_cycles[$];

  // BLOCK TABLES
  // Line of the first entry and line of the last entry of every sequence configured so far.
  // Walks are checked only once a table is known.
  longint unsigned table_first[$];
  longint unsigned table_last[$];
  int walks_past_end;

  function new(virtual elk_tb_if vif, elk_mem mem);
    this.vif = vif;
    this.mem = mem;
  endfunction

  function void fail(string text);
    errors++;
    $error("axi: cycle %0d: %s", cycle, text);
  endfunction

  function void add_slow_region(longint unsigned low, longint unsigned high, int latency);
    elk_axi_region region = new();
    region.low   = low;
    region.high  = high;
    region.value = latency;
    slow_regions.push_back(region);
  endfunction

  function void add_read_error(longint unsigned low, longint unsigned high, int count = 1,
                               bit claim_only = 0);
    elk_axi_region region = new();
    region.low   = low;
    region.high  = high;
    region.value = count;
    region.claim_only = claim_only;
    read_errors.push_back(region);
  endfunction

  function void add_write_error(longint unsigned low, longint unsigned high, int count = 1,
                                bit claim_only = 0);
    elk_axi_region region = new();
    region.low   = low;
    region.high  = high;
    region.value = count;
    region.claim_only = claim_only;
    write_errors.push_back(region);
  endfunction

  function void add_table(longint unsigned base, int tokens);
    longint unsigned first = base & ~longint'(63);
    longint unsigned last;
    if (tokens == 0) return;
    last = (base + 8 * ((tokens - 1) >> 4)) & ~longint'(63);
    foreach (table_first[i]) if (table_first[i] == first && table_last[i] >= last) return;
    table_first.push_back(first);
    table_last.push_back(last);
  endfunction

  function bit walk_in_table(longint unsigned addr);
    if (table_first.size() == 0) return 1;
    foreach (table_first[i]) if (addr >= table_first[i] && addr <= table_last[i]) return 1;
    return 0;
  endfunction

  function void clear_counts();
    tag_beats = 0;
    busy_cycles = 0;
    walks = 0;
    foreach (class_beats[k]) class_beats[k] = 0;
  endfunction

  function bit outstanding();
    return reads.size() != 0 || aw_queue.size() != 0 || b_pending.size() != 0 ||
           w_data.size() != 0 || r_current != null || b_current != null;
  endfunction

  function void reset_state();
    claim_ar_cycles.delete();
    reads.delete();
    aw_queue.delete();
    b_pending.delete();
    w_data.delete();
    w_strb.delete();
    w_last.delete();
    id_busy.delete();
    line_busy.delete();
    r_current = null;
    b_current = null;
  endfunction

  static function bit hit(ref elk_axi_region regions[$], input longint unsigned addr,
                          input bit consume, input bit is_claim = 0);
    foreach (regions[i]) begin
      if (regions[i].claim_only && !is_claim) continue;
      if (addr >= regions[i].low && addr < regions[i].high && regions[i].value > 0) begin
        if (consume) regions[i].value--;
        return 1;
      end
    end
    return 0;
  endfunction

  function void set_burst_latency(longint unsigned addr, int latency);
    burst_latency[addr] = latency;
  endfunction

  function int read_latency(longint unsigned addr);
    if (burst_latency.exists(addr)) begin
      int latency = burst_latency[addr];
      burst_latency.delete(addr);
      return latency;
    end
    foreach (slow_regions[i])
    if (addr >= slow_regions[i].low && addr < slow_regions[i].high) return slow_regions[i].value;
    return $urandom_range(read_latency_max, read_latency_min);
  endfunction

  // BURST CHECKS
  function void check_burst(string channel, int id, longint unsigned addr, int len, int size,
                            int burst);
    int beats = len + 1;
    if (burst != 1) fail($sformatf("%s id %0d burst type %0d is not INCR", channel, id, burst));
    if (size != $clog2(AXI_STRB_W))
      fail($sformatf("%s id %0d size %0d is not the bus width", channel, id, size));
    if (addr % AXI_STRB_W != 0)
      fail($sformatf("%s id %0d address 0x%0h not aligned to a beat", channel, id, addr));
    if ((addr % 4096) + beats * AXI_STRB_W > 4096)
      fail($sformatf("%s id %0d address 0x%0h, %0d beats, crosses 4 KiB", channel, id, addr, beats
           ));
  endfunction

  // A claim read is one line in a slot of its own, like a walk. The engine offers at most one
  // read every 16 cycles, so five claim reads span 64 cycles, less what walks ahead of them on the
  // scheduler's path and AR backpressure can bunch up.
  function void check_claim_read(elk_axi_burst burst, int qos);
    burst.access = new();
    burst.access.id = burst.id;
    burst.access.addr = burst.addr;
    burst.access.cycle = cycle;
    claim_log.push_back(burst.access);
    if (burst.addr % 64 != 0)
      fail($sformatf("AR claim read 0x%0h not a 64-byte line", burst.addr));
    if (burst.beats != WALK_BEATS)
      fail($sformatf("AR claim id %0d ARLEN %0d is not one line", burst.id, burst.beats - 1));
    if (qos != 15) fail($sformatf("AR claim read 0x%0h with ARQOS %0d", burst.addr, qos));
    if (id_busy.exists(burst.id))
      fail($sformatf("AR claim id %0d reused while its read is outstanding", burst.id));
    id_busy[burst.id] = 1;
    claim_ar_cycles.push_back(cycle);
    if (claim_ar_cycles.size() > 5) void'(claim_ar_cycles.pop_front());
    if (claim_ar_cycles.size() == 5 && claim_ar_cycles[4] - claim_ar_cycles[0] < 32)
      fail($sformatf("five claim reads within %0d cycles, from cycle %0d",
                     claim_ar_cycles[4] - claim_ar_cycles[0], claim_ar_cycles[0]));
  endfunction

  // CYCLE
  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        reset_state();
        clear_counts();
        vif.arready <= 0;
        vif.awready <= 0;
        vif.wready  <= 0;
        vif.rvalid  <= 0;
        vif.bvalid  <= 0;
        continue;
      end
      step();
    end
  endtask

  function void step();
    // Read address
    if (vif.arvalid && vif.arready) begin
      elk_axi_burst burst = new();
      burst.addr = vif.araddr;
      burst.id = vif.arid;
      burst.beats = vif.arlen + 1;
      burst.accept_cycle = cycle;
      burst.qos = vif.arqos;
      burst.ready_cycle = cycle + read_latency(burst.addr);
      check_burst("AR", burst.id, burst.addr, vif.arlen, vif.arsize, vif.arburst);
      if (burst.id < NUM_TAGS) begin
        if (burst.beats > BURST_BEATS)
          fail($sformatf("AR tag %0d ARLEN %0d above a register", burst.id, vif.arlen));
        if (id_busy.exists(burst.id))
          fail($sformatf("AR tag %0d reused while its burst is outstanding", burst.id));
        id_busy[burst.id] = 1;
      end else if (burst.id < NUM_TAGS + NUM_WALKS) begin
        walks++;
        if (burst.addr % 64 != 0)
          fail($sformatf("AR walk address 0x%0h not a 64-byte line", burst.addr));
        if (burst.beats != WALK_BEATS)
          fail($sformatf("AR walk id %0d ARLEN %0d is not one line", burst.id, vif.arlen));
        if (!walk_in_table(burst.addr)) begin
          walks_past_end++;
          fail($sformatf("AR walk 0x%0h lies past the last entry of every block table", burst.addr));
        end
      end else if (burst.id < CLAIM_ID_BASE + CLAIM_SLOTS) begin
        check_claim_read(burst, vif.arqos);
      end else begin
        fail($sformatf("AR id %0d outside tags, walks and claim reads", burst.id));
      end
      burst.resp = hit(read_errors, burst.addr, 1, burst.access != null) ? 2'b10 : 2'b00;
      if (burst.access != null) burst.access.resp = burst.resp;
      if (burst.resp != 0) begin
        error_reads.push_back(burst.addr);
        $display("axi: cycle %0d: SLVERR injected on read id %0d address 0x%0h", cycle, burst.id,
                 burst.addr);
      end
      reads.push_back(burst);
      read_bursts++;
    end

    // Read data
    if (vif.rvalid) busy_cycles++;
    if (r_current != null && vif.rvalid && vif.rready) begin
      r_current.sent++;
      read_beats++;
      if (r_current.id < NUM_TAGS) begin
        tag_beats++;
        if (r_current.qos < NUM_CLASSES) class_beats[r_current.qos]++;
        foreach (kv_regions[i])
        if (r_current.addr >= kv_regions[i].low && r_current.addr < kv_regions[i].high) begin
          last_kv_cycle   = cycle;
          tag_beats_at_kv = tag_beats;
        end
      end
      if (r_current.sent == r_current.beats) begin
        foreach (reads[i])
        if (reads[i] == r_current) begin
          reads.delete(i);
          break;
        end
        if (r_current.id < NUM_TAGS || r_current.access != null) id_busy.delete(r_current.id);
        if (r_current.access != null) r_current.access.done_cycle = cycle;
      end
      r_current = null;
    end
    if (r_current == null) begin
      elk_axi_burst ready[$];
      bit seen[int];
      // Oldest burst of each ID only, so one ID returns in order.
      foreach (reads[i]) begin
        if (seen.exists(reads[i].id)) continue;
        seen[reads[i].id] = 1;
        if (reads[i].ready_cycle <= cycle && !(r_hold && reads[i].id < NUM_TAGS))
          ready.push_back(reads[i]);
      end
      if (ready.size() != 0 && r_oldest_first) begin
        r_current = ready[0];
        foreach (ready[i]) if (ready[i].ready_cycle < r_current.ready_cycle) r_current = ready[i];
      end else if (ready.size() != 0 && $urandom_range(99) >= r_gap_pct) begin
        r_current = ready[$urandom_range(ready.size()-1)];
      end
    end
    if (r_current != null) begin
      bit [AXI_DATA_W-1:0] beat;
      longint unsigned addr = r_current.addr + r_current.sent * AXI_STRB_W;
      for (int b = 0; b < AXI_STRB_W; b++) beat[8*b+:8] = mem.read_byte(addr + b);
      vif.rvalid <= 1;
      vif.rid <= r_current.id;
      vif.rdata <= beat;
      vif.rresp <= r_current.resp;
      vif.rlast <= (r_current.sent + 1 == r_current.beats);
    end else begin
      vif.rvalid <= 0;
      vif.rid <= 'x;
      vif.rdata <= 'x;
      vif.rresp <= 'x;
      vif.rlast <= 'x;
    end

    // Write address and data
    if (vif.awvalid && vif.awready) begin
      elk_axi_burst burst = new();
      burst.addr = vif.awaddr;
      burst.id = vif.awid;
      burst.beats = vif.awlen + 1;
      burst.accept_cycle = cycle;
      check_burst("AW", burst.id, burst.addr, vif.awlen, vif.awsize, vif.awburst);
      if (burst.addr % 64 != 0 || burst.beats != WALK_BEATS)
        fail($sformatf("AW 0x%0h, %0d beats, is not one 64-byte line", burst.addr, burst.beats));
      if (burst.id == CLAIM_ENGINE_AWID) begin
        burst.access = new();
        burst.access.write = 1;
        burst.access.id = burst.id;
        burst.access.addr = burst.addr;
        burst.access.cycle = cycle;
        claim_log.push_back(burst.access);
        if (vif.awqos != 4'd15)
          fail($sformatf("AW of the claim engine 0x%0h with AWQOS %0d", burst.addr, vif.awqos));
      end else if (burst.id >= 8) begin
        fail($sformatf("AW id %0d is neither a combining line nor the claim engine", burst.id));
      end else if (vif.awqos >= NUM_CLASSES) begin
        fail($sformatf("AW line %0d with AWQOS %0d, not a class", burst.id, vif.awqos));
      end
      if (line_busy.exists(burst.addr >> 6))
        fail($sformatf("AW 0x%0h while a write of the line is outstanding", burst.addr));
      line_busy[burst.addr>>6] = 1;
      aw_queue.push_back(burst);
    end
    if (vif.wvalid && vif.wready) begin
      w_data.push_back(vif.wdata);
      w_strb.push_back(vif.wstrb);
      w_last.push_back(vif.wlast);
    end
    while (aw_queue.size() != 0 && w_data.size() >= aw_queue[0].beats) begin
      elk_axi_burst burst = aw_queue.pop_front();
      for (int beat = 0; beat < burst.beats; beat++) begin
        bit [AXI_DATA_W-1:0] data = w_data.pop_front();
        bit [AXI_STRB_W-1:0] strb = w_strb.pop_front();
        bit last = w_last.pop_front();
        if (last != (beat == burst.beats - 1))
          fail($sformatf(
               "W beat %0d of %0d of AW 0x%0h has WLAST %0d", beat, burst.beats, burst.addr, last));
        for (int b = 0; b < AXI_STRB_W; b++)
        if (strb[b]) mem.write_byte(burst.addr + beat * AXI_STRB_W + b, data[8*b+:8]);
        if (burst.access != null) burst.access.strobe[beat*AXI_STRB_W+:AXI_STRB_W] = strb;
      end
      // Data is written even on an injected error, so memory compares stay meaningful.
      burst.resp = hit(write_errors, burst.addr, 1, burst.access != null) ? 2'b10 : 2'b00;
      if (burst.access != null) burst.access.resp = burst.resp;
      if (burst.resp != 0) begin
        error_writes.push_back(burst.addr);
        $display("axi: cycle %0d: SLVERR injected on write id %0d address 0x%0h", cycle, burst.id,
                 burst.addr);
      end
      burst.ready_cycle = cycle + $urandom_range(write_latency_max, write_latency_min);
      b_pending.push_back(burst);
      write_bursts++;
    end
    // Write response
    if (b_current != null && vif.bvalid && vif.bready) begin
      line_busy.delete(b_current.addr >> 6);
      if (b_current.access != null) b_current.access.done_cycle = cycle;
      b_current = null;
    end
    if (b_current == null && b_pending.size() != 0 && b_pending[0].ready_cycle <= cycle &&
        $urandom_range(
            99
        ) >= b_gap_pct) begin
      b_current = b_pending.pop_front();
    end
    if (b_current != null) begin
      vif.bvalid <= 1;
      vif.bid <= b_current.id;
      vif.bresp <= b_current.resp;
    end else begin
      vif.bvalid <= 0;
      vif.bid <= 'x;
      vif.bresp <= 'x;
    end

    // Backpressure
    vif.arready <= $urandom_range(99) >= ar_stall_pct;
    vif.awready <= $urandom_range(99) >= aw_stall_pct;
    vif.wready  <= $urandom_range(99) >= w_stall_pct;
  endfunction
endclass
