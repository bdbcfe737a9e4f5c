// Vector ALU sequencer: turns the head instruction into lane beats in program order.
module elk_valu_seq
  import elk_pkg::*;
  import elk_valu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        head_valid_i,
    input  valu_instr_t head_i,
    input  logic        head_killed_i,
    input  logic        head_passed_i,
    output logic        head_free_o,

    input  logic               opa_valid_i,
    input  logic [GROUP_W-1:0] opa_data_i,
    output logic               opa_pop_o,
    input  logic               opb_valid_i,
    input  logic [GROUP_W-1:0] opb_data_i,
    output logic               opb_pop_o,

    input logic [         NUM_CHAINS-1:0] busy_i,         // partial sums with a write pending
    input logic                           retire_push_i,  // a writing beat leaves the lanes
    input logic [$clog2(OUT_DEPTH+1)-1:0] out_count_i,

    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    output valu_ctl_t              s0_ctl_o,
    output valu_opnd_t [LANES-1:0] s0_opnd_o
);

  `include "elk_assert.svh"

  localparam int unsigned OCNT_W = $clog2(OUT_DEPTH + 1);

  valu_phase_e                        phase_q;
  valu_phase_e                        phase_d;
  valu_phase_e                        phase;
  logic        [    GIDX_W-1:0]       cnt_q;
  logic        [    GIDX_W-1:0]       cnt_d;
  logic        [     LAT_W-1:0]       remain_q;  // cycles until the youngest beat leaves the lanes
  logic        [    OCNT_W-1:0]       inflight_q;  // writing beats inside the lanes
  logic        [    QHEADS-1:0][31:0] row_q;
  logic        [NUM_CHAINS-1:0]       touched_q;  // partial sums written by this reduction

  /* verilator lint_off UNUSEDSIGNAL */
  valu_instr_t                        head;  // source registers are read by the fetch stage only
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               needs_row;

  assign head      = head_i;
  assign needs_row = head.kind == K_ROW || head.kind == K_EXP2;
  assign phase     = (phase_q == P_ROW && !needs_row) ? P_DATA : phase_q;

  // BEAT CONSTRUCTION
  valu_ctl_t                   beat;
  valu_opnd_t [     LANES-1:0] opnd;
  logic                        beat_valid;
  logic                        uses_a;
  logic                        uses_b;
  logic                        pop_a;
  logic                        pop_b;
  logic                        row_load;
  logic                        phase_end;
  logic                        first_acc;
  logic       [NUM_CHAINS-1:0] reads;
  logic       [NUM_CHAINS-1:0] writes;
  logic       [    GIDX_W-1:0] data_beats;
  logic       [    GIDX_W-1:0] write_group;
  logic       [        VL_W:0] elem_base;
  logic       [        VL_W:0] elem;
  logic       [           4:0] slot;
  logic       [          31:0] row_value;

  always_comb begin
    beat        = '0;
    opnd        = '0;
    beat_valid  = 1'b0;
    uses_a      = 1'b0;
    uses_b      = 1'b0;
    pop_a       = 1'b0;
    pop_b       = 1'b0;
    row_load    = 1'b0;
    phase_end   = 1'b0;
    first_acc   = 1'b0;
    reads       = '0;
    writes      = '0;
    write_group = cnt_q;
    elem_base   = (VL_W + 1)'(cnt_q) * (VL_W + 1)'(LANES);
    data_beats  = (head.kind == K_CVTFB) ? (head.ndata + GIDX_W'(1)) & ~GIDX_W'(1) : head.ndata;
    elem        = '0;
    slot        = '0;
    row_value   = '0;

    beat.ctx    = head.ctx;
    beat.rob    = head.rob;
    beat.entry  = head.entry;
    beat.afn    = head.afn;
    beat.xfn    = head.xfn;

    unique case (phase)
      P_ROW: begin
        row_load  = opb_valid_i;
        pop_b     = opb_valid_i;
        phase_end = cnt_q == GIDX_W'(ROW_GROUPS - 1);
      end

      P_DATA: begin
        beat_valid = 1'b1;
        phase_end  = cnt_q + GIDX_W'(1) == data_beats;
        first_acc  = cnt_q == '0;
        unique case (head.kind)
          K_CVTFB: begin
            uses_a       = cnt_q < head.ndata;
            pop_a        = uses_a;
            beat.push    = cnt_q[0];
            beat.pack_lo = !cnt_q[0];
            beat.pack_hi = cnt_q[0];
            write_group  = cnt_q >> 1;
          end
          K_CVTBF: begin
            uses_a    = 1'b1;
            pop_a     = cnt_q[0] || cnt_q + GIDX_W'(1) == head.ndata;
            beat.push = 1'b1;
          end
          K_RED: begin
            uses_a = 1'b1;
            pop_a  = 1'b1;
          end
          default: begin
            uses_a    = 1'b1;
            pop_a     = 1'b1;
            uses_b    = head.kind == K_VV;
            pop_b     = uses_b;
            beat.push = 1'b1;
          end
        endcase
        for (int lane = 0; lane < LANES; lane++) begin
          elem            = elem_base + (VL_W + 1)'(lane);
          row_value       = row_q[elem[2:0]];
          beat.mask[lane] = elem < {1'b0, head.vl} && (head.kind != K_CVTFB || cnt_q < head.ndata);
          opnd[lane].x    = opa_data_i[32*lane+:32];
          opnd[lane].z    = row_value;
          if (head.kind == K_CVTBF) begin
            opnd[lane].x = {opa_data_i[16*(lane+(cnt_q[0]?LANES : 0))+:16], 16'd0};
          end
          unique case (head.kind)
            K_VV:          opnd[lane].y = opb_data_i[32*lane+:32];
            K_ROW:         opnd[lane].y = row_value;
            K_IMM, K_EXP2: opnd[lane].y = head.imm;
            default:       opnd[lane].y = '0;
          endcase
          if (head.kind == K_RED) begin
            opnd[lane].y_acc    = 1'b1;
            opnd[lane].y_chain  = elem[CHAIN_W-1:0];
            opnd[lane].y_init   = first_acc || !touched_q[elem[CHAIN_W-1:0]];
            beat.wb[lane]       = beat.mask[lane];
            beat.wb_chain[lane] = elem[CHAIN_W-1:0];
            if (beat.mask[lane]) begin
              writes[elem[CHAIN_W-1:0]] = 1'b1;
              if (!opnd[lane].y_init) begin
                reads[elem[CHAIN_W-1:0]] = 1'b1;
              end
            end
          end
        end
      end

      // Pairs: S0 + S1 into S0 and S2 + S3 into S2 of every row.
      P_TAIL1: begin
        beat_valid = 1'b1;
        phase_end  = cnt_q == GIDX_W'(TAIL1_BEATS - 1);
        beat.entry = ENTRY_A;
        beat.xfn   = XFN_PASS;
        for (int lane = 0; lane < LANES; lane++) begin
          slot = 5'(elem_base) + 5'(lane);
          if (slot < 5'(2 * QHEADS)) begin
            opnd[lane].x_acc          = 1'b1;
            opnd[lane].x_chain        = CHAIN_W'({slot[3], 1'b0, slot[2:0]});
            opnd[lane].x_init         = !touched_q[opnd[lane].x_chain];
            opnd[lane].y_acc          = 1'b1;
            opnd[lane].y_chain        = CHAIN_W'({slot[3], 1'b1, slot[2:0]});
            opnd[lane].y_init         = !touched_q[opnd[lane].y_chain];
            beat.wb[lane]             = 1'b1;
            beat.wb_chain[lane]       = opnd[lane].x_chain;
            reads[opnd[lane].x_chain] = 1'b1;
            reads[opnd[lane].y_chain] = 1'b1;
          end
        end
      end

      // Final sum (S0 + S1) + (S2 + S3) into S0.
      P_TAIL2: begin
        beat_valid = 1'b1;
        phase_end  = cnt_q == GIDX_W'(TAIL2_BEATS - 1);
        beat.entry = ENTRY_A;
        beat.xfn   = XFN_PASS;
        for (int lane = 0; lane < LANES; lane++) begin
          slot = 5'(elem_base) + 5'(lane);
          if (slot < 5'(QHEADS)) begin
            opnd[lane].x_acc          = 1'b1;
            opnd[lane].x_chain        = CHAIN_W'({2'b00, slot[2:0]});
            opnd[lane].y_acc          = 1'b1;
            opnd[lane].y_chain        = CHAIN_W'({2'b10, slot[2:0]});
            beat.wb[lane]             = 1'b1;
            beat.wb_chain[lane]       = opnd[lane].x_chain;
            reads[opnd[lane].x_chain] = 1'b1;
            reads[opnd[lane].y_chain] = 1'b1;
          end
        end
      end

      P_OUT: begin
        beat_valid = 1'b1;
        phase_end  = cnt_q + GIDX_W'(1) == head.ngroups;
        beat.entry = ENTRY_X;
        beat.afn   = AFN_PASS;
        beat.xfn   = XFN_MOV;
        beat.push  = 1'b1;
        beat.mask  = '1;
        for (int lane = 0; lane < LANES; lane++) begin
          elem = elem_base + (VL_W + 1)'(lane);
          if (head.kind == K_RED && elem < (VL_W + 1)'(QHEADS)) begin
            opnd[lane].x_acc = 1'b1;
            opnd[lane].x_chain = elem[CHAIN_W-1:0];
            reads[elem[CHAIN_W-1:0]] = 1'b1;
          end
        end
      end

      default: ;
    endcase

    beat.preg  = head.pdst[2'(write_group>>2)];
    beat.group = write_group[GRP_W-1:0];
    beat.last  = beat.push && write_group + GIDX_W'(1) == head.ngroups;
  end

  // ISSUE
  logic issue;
  logic done;
  logic out_room;
  logic order_ok;

  assign out_room = ({1'b0, inflight_q} + {1'b0, out_count_i}) < (OCNT_W + 1)'(OUT_DEPTH);

  // A beat may only leave the lanes after every older beat, which also keeps two beats from
  // entering one stage together.
  assign order_ok = entry_latency(beat.entry) > remain_q;

  assign issue = head_valid_i && !head_killed_i && beat_valid && (!uses_a || opa_valid_i)
      && (!uses_b || opb_valid_i) && (reads & busy_i) == '0 && order_ok
      && (!beat.push || out_room);

  assign opa_pop_o = issue && pop_a;
  assign opb_pop_o = (issue && pop_b) || (head_valid_i && !head_killed_i && row_load);
  assign done = (issue && beat.last) || phase == P_DONE || (head_valid_i && head_killed_i);
  assign head_free_o = head_valid_i && done && head_passed_i;

  always_comb begin
    phase_d = phase_q;
    cnt_d   = cnt_q;
    if (head_free_o) begin
      phase_d = P_ROW;
      cnt_d   = '0;
    end else if (issue && beat.last) begin
      phase_d = P_DONE;
    end else if (issue || (head_valid_i && !head_killed_i && row_load)) begin
      phase_d = phase;
      cnt_d   = cnt_q + GIDX_W'(1);
      if (phase_end) begin
        cnt_d = '0;
        unique case (phase)
          P_ROW:   phase_d = P_DATA;
          P_DATA: begin
            if (head.kind == K_RED) begin
              phase_d = P_TAIL1;
            end else begin
              phase_d = P_OUT;
              cnt_d   = head.out_start;
            end
          end
          P_TAIL1: phase_d = P_TAIL2;
          P_TAIL2: phase_d = P_OUT;
          default: phase_d = P_DONE;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q    <= P_ROW;
      cnt_q      <= '0;
      remain_q   <= '0;
      inflight_q <= '0;
      touched_q  <= '0;
      s0_ctl_o   <= '0;
    end else begin
      phase_q    <= phase_d;
      cnt_q      <= cnt_d;
      inflight_q <= inflight_q + OCNT_W'(issue && beat.push) - OCNT_W'(retire_push_i);
      if (issue) begin
        remain_q <= entry_latency(beat.entry) - LAT_W'(1);
      end else if (remain_q != '0) begin
        remain_q <= remain_q - LAT_W'(1);
      end
      if (issue && phase == P_DATA && head.kind == K_RED) begin
        touched_q <= (first_acc ? '0 : touched_q) | writes;
      end
      s0_ctl_o       <= beat;
      s0_ctl_o.valid <= issue;
      s0_ctl_o.dead  <= flush_valid_i && flush_ctx_i == head.ctx;
    end
  end

  always_ff @(posedge clk_i) begin
    s0_opnd_o <= opnd;
    if (head_valid_i && !head_killed_i && row_load) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (32'(cnt_q) * LANES + lane < QHEADS) begin
          row_q[32'(cnt_q)*LANES+lane] <= opb_data_i[32*lane+:32];
        end
      end
    end
  end

  // ASSERTIONS
  `ELK_ASSERT(a_inflight_bound, 32'(inflight_q) <= OUT_DEPTH)
  `ELK_ASSERT(a_free_done, head_free_o |-> head_passed_i)
  `ELK_ASSERT(a_retire_counted, retire_push_i |-> inflight_q != '0)
  `ELK_COVER(c_chain_stall, head_valid_i && beat_valid && (reads & busy_i) != '0)
  `ELK_COVER(c_order_stall, head_valid_i && beat_valid && !order_ok)
  `ELK_COVER(c_out_full, head_valid_i && beat_valid && beat.push && !out_room)

endmodule
