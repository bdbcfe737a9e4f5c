// APB4 master.
class elk_apb_driver;
  virtual elk_tb_if vif;
  int timeout = 1000;
  int errors;
  bit relaxed;  // no wait-state limit, for an access that starts in reset
  semaphore lock;

  function new(virtual elk_tb_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  task idle();
    vif.psel <= 0;
    vif.penable <= 0;
    vif.pwrite <= 0;
    vif.paddr <= 0;
    vif.pwdata <= 0;
    vif.pstrb <= 0;
    vif.pprot <= 0;
  endtask

  task transfer(bit write, bit [APB_ADDR_W-1:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit slverr);
    int waited = 0;
    lock.get();
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= 4'hf;
    vif.pprot <= 0;
    @(posedge vif.clk);
    vif.penable <= 1;
    do begin
      @(posedge vif.clk);
      if (++waited > timeout)
        $fatal(1, "apb: no PREADY for 0x%04h after %0d cycles", addr, timeout);
    end while (!vif.pready);
    if (waited > 3 && !relaxed) begin
      errors++;
      $error("apb: access to 0x%04h took %0d wait states, more than two", addr, waited - 1);
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    vif.psel <= 0;
    vif.penable <= 0;
    lock.put();
  endtask

  task write(bit [APB_ADDR_W-1:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    bit slverr;
    transfer(1, addr, data, rdata, slverr);
    if (slverr) begin
      errors++;
      $error("apb: write 0x%04h answered PSLVERR", addr);
    end
  endtask

  task read(bit [APB_ADDR_W-1:0] addr, output bit [31:0] data);
    bit slverr;
    transfer(0, addr, 0, data, slverr);
    if (slverr) begin
      errors++;
      $error("apb: read 0x%04h answered PSLVERR", addr);
    end
  endtask

  task read64(bit [APB_ADDR_W-1:0] addr, output longint unsigned data);
    bit [31:0] low;
    bit [31:0] high;
    read(addr, low);
    read(addr + 4, high);
    data = {high, low};
  endtask
endclass

// Control-core driver: one command port, a word queue per context.
class elk_cmd_driver;
  virtual elk_tb_if vif;
  bit [63:0] pending[NUM_CTX][$];
  longint unsigned accepted[NUM_CTX];
  int gap_pct = 0;
  bit blind;
  int withdraw_pct = 0;
  int spacing = 1;  // least cycles from one accepted word to the next offer
  int last_ctx;
  bit busy;

  function new(virtual elk_tb_if vif);
    this.vif = vif;
  endfunction

  function void push(int c, bit [63:0] word);
    pending[c].push_back(word);
  endfunction

  function bit empty();
    foreach (pending[c]) if (pending[c].size() != 0) return 0;
    return !busy;
  endfunction

  function void flush();
    foreach (pending[c]) pending[c].delete();
  endfunction

  // The word on the port stays until it is taken, and a new one is offered only to
  // a context whose ready was high in the sampled cycle. In blind mode the word is
  // offered whatever the ready, through reset too.
  task run();
    int held_ctx;
    int wait_left = 0;
    vif.cmd_valid <= 0;
    vif.cmd_ctx   <= 0;
    vif.cmd_word  <= 0;
    busy = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && busy && vif.cmd_valid && vif.cmd_ready[held_ctx]) begin
        void'(pending[held_ctx].pop_front());
        accepted[held_ctx]++;
        busy = 0;
        wait_left = spacing - 1;
      end
      if (!vif.rst_n && !blind) busy = 0;
      // The port lets a word be withdrawn or moved to another context at any time.
      if (busy && vif.rst_n && $urandom_range(99) < withdraw_pct) busy = 0;
      if (busy && pending[held_ctx].size() == 0) busy = 0;
      if (!busy && wait_left > 0) wait_left--;
      else if (!busy && (blind || $urandom_range(99) >= gap_pct)) begin
        for (int i = 1; i <= NUM_CTX; i++) begin
          int c = (last_ctx + i) % NUM_CTX;
          if (pending[c].size() != 0 && (blind || (vif.rst_n && vif.cmd_ready[c]))) begin
            held_ctx = c;
            last_ctx = c;
            busy = 1;
            break;
          end
        end
      end
      if (busy) begin
        vif.cmd_valid <= 1;
        vif.cmd_ctx   <= held_ctx;
        vif.cmd_word  <= pending[held_ctx][0];
      end else begin
        vif.cmd_valid <= 0;
      end
    end
  endtask
endclass
