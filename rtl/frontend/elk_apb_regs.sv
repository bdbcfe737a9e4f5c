// APB4 register block of the vector unit.
module elk_apb_regs
  import elk_pkg::*;
  import elk_frontend_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 SLAVE
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  hold_i,  // quiescing or stopped, PREADY held low
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [          31:0] pwdata_i,
    output logic [          31:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // CONTEXT STATE
    input  logic          [NUM_CTX-1:0] trapped_i,
    input  logic          [NUM_CTX-1:0] cmdq_empty_i,
    input  logic          [NUM_CTX-1:0] drained_i,
    input  logic                        trap_valid_i,
    input  logic          [  CTX_W-1:0] trap_ctx_i,
    input  elk_trap_rec_t               trap_rec_i,
    output logic          [NUM_CTX-1:0] resume_o,
    output logic                        irq_o,

    // UNIT REGISTERS
    output elk_reg_req_t                     qos_reg_req_o,
    input  logic         [        31:0]      qos_reg_rdata_i,
    output logic                             xl_inv_valid_o,
    output logic         [SEQ_ID_W-1:0]      xl_inv_seq_o,
    output logic         [ NUM_CTX-1:0][7:0] cap_rob_o,
    output logic         [ NUM_CTX-1:0][7:0] cap_iq_o,
    output logic         [ NUM_CTX-1:0][7:0] cap_preg_o,
    output logic         [ NUM_CTX-1:0][7:0] cap_store_o,
    output logic         [        31:0]      ret_idle_o,
    output logic         [        15:0]      ret_wake_o,

    // CLAIM ENGINE
    output elk_claim_regs_t   claim_regs_o,
    input  logic              claim_busy_i,
    input  logic              claim_head_adv_i,
    input  logic              claim_result_valid_i,
    input  elk_claim_result_t claim_result_i,

    // COUNTERS
    input  logic [COUNTER_SLOTS-1:0][63:0] count_i,
    output logic                          count_clear_o
);

  `include "elk_assert.svh"

  localparam logic [23:0] ID_MAGIC = 24'h454c4b;
  localparam logic [3:0] ID_BUILD = (AXI_DATA_W == 128) ? 4'd1 : 4'd0;
  localparam logic [7:0] CAP_ROB_RESET = 8'd48;
  localparam logic [7:0] CAP_IQ_RESET = 8'd12;
  localparam logic [7:0] CAP_PREG_RESET = 8'((NUM_PREGS - NUM_AREGS * NUM_CTX) / 2);
  localparam logic [7:0] CAP_STORE_RESET = 8'd8;
  localparam logic [31:0] RET_IDLE_RESET = 32'd1024;
  localparam logic [15:0] RET_WAKE_RESET = 16'd32;
  localparam logic [APB_ADDR_W-1:0] QOS_END = APB_QOS_BASE + APB_ADDR_W'(4096);
  localparam int unsigned COUNTER_W = $clog2(COUNTER_SLOTS);
  localparam logic [APB_ADDR_W-1:0] COUNTER_END = APB_CNT_CYCLES + APB_ADDR_W'(8 * COUNTER_SLOTS);
  localparam int unsigned BASE_LO_W = 26;  // base bits 31:6
  localparam int unsigned BASE_HI_W = ADDR_W - 32;

  // CAPS LIMITS
  // Below ROOM_MARGIN the pool-room checks never pass, so a write is clamped into range.
  localparam logic [7:0] CAP_MIN = 8'(ROOM_MARGIN);
  localparam logic [7:0] CAP_ROB_MAX = 8'(1 << ROB_W);
  localparam logic [7:0] CAP_IQ_MAX = 8'(IQ_DEPTH);
  localparam logic [7:0] CAP_PREG_MAX = 8'(NUM_PREGS - NUM_AREGS * NUM_CTX);
  localparam logic [7:0] CAP_STORE_MAX = 8'(STORE_ENTRIES);

  function automatic logic [COUNTER_SLOTS-1:0] counter_mask();
    for (int unsigned slot = 0; slot < COUNTER_SLOTS; slot++) begin
      counter_mask[slot] = counter_mapped(slot);
    end
  endfunction

  localparam logic [COUNTER_SLOTS-1:0] COUNTER_MASK = counter_mask();

  function automatic logic [7:0] clamp(input logic [7:0] value, input logic [7:0] max);
    if (value < CAP_MIN) return CAP_MIN;
    if (value > max) return max;
    return value;
  endfunction

  // ACCESS PHASE
  elk_apb_state_e state_q;
  elk_apb_state_e state_d;
  logic           access;
  logic           qos_hit;
  logic           wr;
  logic           rd;

  assign access  = psel_i && penable_i && (state_q == APB_IDLE) && !hold_i;
  assign qos_hit = (paddr_i >= APB_QOS_BASE) && (paddr_i < QOS_END);
  assign wr      = access && pwrite_i && !qos_hit;
  assign rd      = access && !pwrite_i && !qos_hit;

  always_comb begin
    state_d = state_q;
    case (state_q)
      APB_IDLE: if (access) state_d = qos_hit ? APB_QREQ : APB_DONE;
      APB_QREQ: state_d = APB_QDATA;
      APB_DONE, APB_QDATA: state_d = APB_IDLE;
      default: state_d = APB_IDLE;
    endcase
  end

  // ADDRESS DECODE
  logic [APB_ADDR_W-1:0] caps_off;
  logic [APB_ADDR_W-1:0] trap_off;
  logic                  aligned;
  logic                  caps_hit;
  logic                  trap_hit;
  logic                  count_hit;
  logic [     CTX_W-1:0] caps_ctx;
  logic [     CTX_W-1:0] trap_ctx;
  logic [           1:0] trap_word;
  logic [ COUNTER_W-1:0] count_idx;
  logic                  count_high;
  logic [APB_ADDR_W-1:0] result_off;
  logic                  result_hit;
  logic [     CTX_W-1:0] result_ctx;
  logic                  result_high;

  assign aligned     = (paddr_i[1:0] == 2'b00);
  assign caps_off    = paddr_i - APB_CAPS;
  assign trap_off    = paddr_i - APB_TRAP;
  assign caps_hit    = aligned && (paddr_i >= APB_CAPS) && (caps_off < APB_ADDR_W'(4 * NUM_CTX));
  assign trap_hit    = aligned && (paddr_i >= APB_TRAP) && (trap_off < APB_ADDR_W'(16 * NUM_CTX));
  assign caps_ctx    = CTX_W'(caps_off[APB_ADDR_W-1:2]);
  assign trap_ctx    = CTX_W'(trap_off[APB_ADDR_W-1:4]);
  assign trap_word   = trap_off[3:2];
  assign count_high  = paddr_i[2];
  assign count_idx   = paddr_i[COUNTER_W+2:3];
  assign count_hit   = aligned && (paddr_i >= APB_CNT_CYCLES) && (paddr_i < COUNTER_END)
                    && COUNTER_MASK[count_idx];
  assign result_off  = paddr_i - APB_CLAIM_RESULT;
  assign result_hit  = aligned && (paddr_i >= APB_CLAIM_RESULT)
                    && (result_off < APB_ADDR_W'(8 * NUM_CTX));
  assign result_ctx  = CTX_W'(result_off[APB_ADDR_W-1:3]);
  assign result_high = result_off[2];

  // CLAIM REGISTERS
  logic                               claim_hold_q;
  logic [  ADDR_W-7:0]                count_base_q;
  logic [  ADDR_W-7:0]                free_base_q;
  logic [FREE_IDX_W-1:0]              free_size_q;
  logic [FREE_IDX_W-1:0]              free_head_q;
  logic [FREE_IDX_W-1:0]              free_tail_q;
  logic [FREE_IDX_W-1:0]              head_next;
  logic                               head_write;
  logic                               tail_write;
  logic [   NUM_CTX-1:0]              result_valid_q;
  logic [   NUM_CTX-1:0]              result_copied_q;
  logic [   NUM_CTX-1:0][FRAME_W-1:0] result_frame_q;
  logic [   NUM_CTX-1:0][ INUM_W-1:0] result_inum_q;

  // REGISTERS
  logic          [  NUM_CTX-1:0]      irq_enable_q;
  logic          [         31:0]      ret_idle_q;
  logic          [         15:0]      ret_wake_q;
  logic          [  NUM_CTX-1:0][7:0] cap_rob_q;
  logic          [  NUM_CTX-1:0][7:0] cap_iq_q;
  logic          [  NUM_CTX-1:0][7:0] cap_preg_q;
  logic          [  NUM_CTX-1:0][7:0] cap_store_q;
  logic          [  NUM_CTX-1:0]      resume_q;
  logic                               xl_inv_valid_q;
  logic          [ SEQ_ID_W-1:0]      xl_inv_seq_q;
  logic                               count_clear_q;
  elk_reg_req_t                       qos_req_q;
  logic          [  NUM_CTX-1:0]      rec_valid_q;
  logic          [  NUM_CTX-1:0]      rec_valid_d;
  elk_trap_rec_t [  NUM_CTX-1:0]      rec_q;
  logic                               irq_q;
  logic          [         31:0]      hi_latch_q;
  logic          [COUNTER_W-1:0]      hi_idx_q;
  logic                               hi_valid_q;
  logic          [         31:0]      prdata_q;
  logic                               pslverr_q;

  // READ DATA
  logic          [         31:0]      rdata;
  logic                               mapped;
  elk_trap_rec_t                      rec_sel;

  assign rec_sel = rec_q[trap_ctx];

  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    if (caps_hit) begin
      rdata = {
        cap_store_q[caps_ctx], cap_preg_q[caps_ctx], cap_iq_q[caps_ctx], cap_rob_q[caps_ctx]
      };
    end else if (trap_hit) begin
      case (trap_word)
        2'd0: rdata = {rec_valid_q[trap_ctx], 22'd0, rec_sel.imprecise, 5'd0, rec_sel.cause};
        2'd1: rdata = rec_sel.inum;
        2'd2: rdata = rec_sel.info[31:0];
        default: rdata = 32'(rec_sel.info[ADDR_W-1:32]);
      endcase
    end else if (result_hit) begin
      if (!result_high) begin
        rdata = {
          result_valid_q[result_ctx],
          result_copied_q[result_ctx],
          2'b00,
          result_frame_q[result_ctx]
        };
      end else begin
        rdata = result_inum_q[result_ctx];
      end
    end else if (count_hit) begin
      if (!count_high) begin
        rdata = count_i[count_idx][31:0];
      end else if (hi_valid_q && (hi_idx_q == count_idx)) begin
        rdata = hi_latch_q;
      end else begin
        rdata = count_i[count_idx][63:32];
      end
    end else begin
      case (paddr_i)
        APB_ID:         rdata = {ID_MAGIC, 4'(NUM_CTX), ID_BUILD};
        APB_CTRL:       rdata = '0;
        APB_IRQ_STATUS: rdata = 32'(rec_valid_q);
        APB_IRQ_ENABLE: rdata = 32'(irq_enable_q);
        APB_RESUME:     rdata = '0;
        APB_XLATE_INV:  rdata = '0;
        APB_RET_IDLE:   rdata = ret_idle_q;
        APB_RET_WAKE:   rdata = 32'(ret_wake_q);
        APB_CTX_STATUS: begin
          for (int c = 0; c < NUM_CTX; c++) begin
            rdata[8*c+:3] = {drained_i[c], cmdq_empty_i[c], trapped_i[c]};
          end
        end
        APB_CLAIM_CTRL:    rdata = {30'd0, claim_busy_i, claim_hold_q};
        APB_COUNT_BASE_LO: rdata = {count_base_q[BASE_LO_W-1:0], 6'd0};
        APB_COUNT_BASE_HI: rdata = 32'(count_base_q[ADDR_W-7:BASE_LO_W]);
        APB_FREE_BASE_LO:  rdata = {free_base_q[BASE_LO_W-1:0], 6'd0};
        APB_FREE_BASE_HI:  rdata = 32'(free_base_q[ADDR_W-7:BASE_LO_W]);
        APB_FREE_SIZE:     rdata = 32'(free_size_q);
        APB_FREE_HEAD:     rdata = 32'(free_head_q);
        APB_FREE_TAIL:     rdata = 32'(free_tail_q);
        default:        mapped = 1'b0;
      endcase
    end
  end

  // TRAP RECORDS
  logic [NUM_CTX-1:0] irq_enable_d;

  assign irq_enable_d = (wr && (paddr_i == APB_IRQ_ENABLE)) ? pwdata_i[NUM_CTX-1:0] : irq_enable_q;

  always_comb begin
    rec_valid_d = rec_valid_q & ~resume_q;
    if (trap_valid_i && (!rec_valid_q[trap_ctx_i] || resume_q[trap_ctx_i])) begin
      rec_valid_d[trap_ctx_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      rec_q       <= '0;
    end else begin
      rec_valid_q <= rec_valid_d;
      if (trap_valid_i && (!rec_valid_q[trap_ctx_i] || resume_q[trap_ctx_i])) begin
        rec_q[trap_ctx_i] <= trap_rec_i;
      end
    end
  end

  // WRITES AND PULSES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= APB_IDLE;
      irq_enable_q   <= '1;
      ret_idle_q     <= RET_IDLE_RESET;
      ret_wake_q     <= RET_WAKE_RESET;
      cap_rob_q      <= {NUM_CTX{CAP_ROB_RESET}};
      cap_iq_q       <= {NUM_CTX{CAP_IQ_RESET}};
      cap_preg_q     <= {NUM_CTX{CAP_PREG_RESET}};
      cap_store_q    <= {NUM_CTX{CAP_STORE_RESET}};
      resume_q       <= '0;
      xl_inv_valid_q <= 1'b0;
      xl_inv_seq_q   <= '0;
      count_clear_q  <= 1'b0;
      qos_req_q      <= '0;
      irq_q          <= 1'b0;
      hi_latch_q     <= '0;
      hi_idx_q       <= '0;
      hi_valid_q     <= 1'b0;
      prdata_q       <= '0;
      pslverr_q      <= 1'b0;
    end else begin
      state_q        <= state_d;
      resume_q       <= '0;
      xl_inv_valid_q <= 1'b0;
      count_clear_q  <= 1'b0;
      qos_req_q      <= '0;
      irq_enable_q   <= irq_enable_d;
      irq_q          <= |(rec_valid_d & irq_enable_d);

      if (access) begin
        prdata_q  <= pwrite_i ? 32'd0 : rdata;
        pslverr_q <= !qos_hit && !mapped;
      end

      if (access && qos_hit) begin
        qos_req_q <= '{
            valid: 1'b1,
            write: pwrite_i,
            addr: REG_ADDR_W'(paddr_i - APB_QOS_BASE),
            wdata: pwdata_i
        };
      end

      // The latch serves only the access right after the low-word read.
      if (access) begin
        hi_valid_q <= rd && count_hit && !count_high;
      end
      if (rd && count_hit && !count_high) begin
        hi_latch_q <= count_i[count_idx][63:32];
        hi_idx_q   <= count_idx;
      end

      if (wr && caps_hit) begin
        cap_rob_q[caps_ctx]   <= clamp(pwdata_i[7:0], CAP_ROB_MAX);
        cap_iq_q[caps_ctx]    <= clamp(pwdata_i[15:8], CAP_IQ_MAX);
        cap_preg_q[caps_ctx]  <= clamp(pwdata_i[23:16], CAP_PREG_MAX);
        cap_store_q[caps_ctx] <= clamp(pwdata_i[31:24], CAP_STORE_MAX);
      end

      if (wr && !caps_hit && !trap_hit && !count_hit) begin
        case (paddr_i)
          APB_CTRL:     count_clear_q <= pwdata_i[0];
          APB_RESUME:   resume_q <= pwdata_i[NUM_CTX-1:0];
          APB_XLATE_INV: begin
            xl_inv_valid_q <= 1'b1;
            xl_inv_seq_q   <= pwdata_i[SEQ_ID_W-1:0];
          end
          APB_RET_IDLE: ret_idle_q <= pwdata_i;
          APB_RET_WAKE: ret_wake_q <= pwdata_i[15:0];
          default:      ;
        endcase
      end
    end
  end

  // CLAIM STATE
  // A head or tail write at or above the ring size is dropped. An APB write of the head wins
  // over an advance by the engine in the same cycle.
  logic [FREE_IDX_W-1:0] head_inc;

  assign head_inc   = free_head_q + FREE_IDX_W'(1);
  assign head_next  = (head_inc == free_size_q) ? '0 : head_inc;
  assign head_write = wr && (paddr_i == APB_FREE_HEAD)
                   && (pwdata_i[FREE_IDX_W-1:0] < free_size_q);
  assign tail_write = wr && (paddr_i == APB_FREE_TAIL)
                   && (pwdata_i[FREE_IDX_W-1:0] < free_size_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_hold_q <= 1'b0;
      count_base_q <= '0;
      free_base_q  <= '0;
      free_size_q  <= '0;
      free_head_q  <= '0;
      free_tail_q  <= '0;
    end else begin
      if (wr) begin
        case (paddr_i)
          APB_CLAIM_CTRL:    claim_hold_q <= pwdata_i[0];
          APB_COUNT_BASE_LO: count_base_q[BASE_LO_W-1:0] <= pwdata_i[31:6];
          APB_COUNT_BASE_HI: count_base_q[ADDR_W-7:BASE_LO_W] <= pwdata_i[BASE_HI_W-1:0];
          APB_FREE_BASE_LO:  free_base_q[BASE_LO_W-1:0] <= pwdata_i[31:6];
          APB_FREE_BASE_HI:  free_base_q[ADDR_W-7:BASE_LO_W] <= pwdata_i[BASE_HI_W-1:0];
          APB_FREE_SIZE:     free_size_q <= pwdata_i[FREE_IDX_W-1:0];
          default:           ;
        endcase
      end
      if (head_write) begin
        free_head_q <= pwdata_i[FREE_IDX_W-1:0];
      end else if (claim_head_adv_i) begin
        free_head_q <= head_next;
      end
      if (tail_write) begin
        free_tail_q <= pwdata_i[FREE_IDX_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q  <= '0;
      result_copied_q <= '0;
      result_frame_q  <= '0;
      result_inum_q   <= '0;
    end else if (claim_result_valid_i) begin
      result_valid_q[claim_result_i.ctx]  <= 1'b1;
      result_copied_q[claim_result_i.ctx] <= claim_result_i.copied;
      result_frame_q[claim_result_i.ctx]  <= claim_result_i.frame;
      result_inum_q[claim_result_i.ctx]   <= claim_result_i.inum;
    end
  end

  assign claim_regs_o = '{
          count_base: count_base_q,
          free_base: free_base_q,
          free_size: free_size_q,
          free_head: free_head_q,
          free_tail: free_tail_q,
          hold: claim_hold_q
      };

  // OUTPUTS
  assign pready_o       = (state_q == APB_DONE) || (state_q == APB_QDATA);
  assign prdata_o       = (state_q == APB_QDATA) ? qos_reg_rdata_i : prdata_q;
  assign pslverr_o      = (state_q == APB_DONE) && pslverr_q;
  assign resume_o       = resume_q;
  assign irq_o          = irq_q;
  assign qos_reg_req_o  = qos_req_q;
  assign xl_inv_valid_o = xl_inv_valid_q;
  assign xl_inv_seq_o   = xl_inv_seq_q;
  assign cap_rob_o      = cap_rob_q;
  assign cap_iq_o       = cap_iq_q;
  assign cap_preg_o     = cap_preg_q;
  assign cap_store_o    = cap_store_q;
  assign ret_idle_o     = ret_idle_q;
  assign ret_wake_o     = ret_wake_q;
  assign count_clear_o  = count_clear_q;

  // ASSERTIONS
  `ELK_ASSERT_KNOWN(a_apb_ctrl_known, {psel_i, penable_i})
  `ELK_ASSERT(a_apb_addr_known, psel_i |-> !$isunknown({pwrite_i, paddr_i}))
  `ELK_ASSERT(a_apb_stable, psel_i && penable_i && !pready_o |=> $stable({pwrite_i, paddr_i}))
  `ELK_ASSERT(a_qos_one_cycle, qos_reg_req_o.valid |=> !qos_reg_req_o.valid)
  `ELK_ASSERT(a_pready_pulse, pready_o |=> !pready_o)
  `ELK_ASSERT(a_irq_matches, irq_o == |(rec_valid_q & irq_enable_q))
  `ELK_ASSERT_INIT(a_counters_aligned, 32'(APB_CNT_CYCLES) % (8 * COUNTER_SLOTS) == 0)
  `ELK_ASSERT(a_no_ready_on_hold, hold_i && state_q == APB_IDLE |-> !pready_o)
  `ELK_ASSERT_INIT(a_caps_reset_legal, CAP_PREG_RESET <= CAP_PREG_MAX && CAP_ROB_RESET <= CAP_ROB_MAX
                   && CAP_IQ_RESET <= CAP_IQ_MAX && CAP_STORE_RESET <= CAP_STORE_MAX)
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_caps_assert
    `ELK_ASSERT(a_caps_in_range, cap_rob_q[c] >= CAP_MIN && cap_rob_q[c] <= CAP_ROB_MAX
                && cap_iq_q[c] >= CAP_MIN && cap_iq_q[c] <= CAP_IQ_MAX && cap_preg_q[c] >= CAP_MIN
                && cap_preg_q[c] <= CAP_PREG_MAX && cap_store_q[c] >= CAP_MIN
                && cap_store_q[c] <= CAP_STORE_MAX)
  end
  `ELK_ASSERT_KNOWN(a_claim_events_known, {claim_head_adv_i, claim_result_valid_i})
  `ELK_COVER(c_slverr, pslverr_o)
  `ELK_COVER(c_head_wrap, claim_head_adv_i && head_next == '0)
  `ELK_COVER(c_head_write_wins, head_write && claim_head_adv_i)
  `ELK_COVER(c_free_write_dropped, wr && (paddr_i inside {APB_FREE_HEAD, APB_FREE_TAIL})
             && !head_write && !tail_write)
  `ELK_COVER(c_hold_wait, hold_i && psel_i && penable_i)
  `ELK_COVER(c_qos_read, pready_o && state_q == APB_QDATA && !pwrite_i)

endmodule
