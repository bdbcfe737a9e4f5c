// Beat assembly of the vector ALU for its issue register.
module elk_valu_beat
  import elk_pkg::*;
  import elk_valu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                      rd_valid_i,
    input logic                      rd_dead_i,
    input valu_instr_t               rd_instr_i,
    input valu_prog_t                rd_prog_i,
    input logic                      rd_swap_i,    // stream A read vs2 and stream B vs1
    input logic                      rd_twice_i,   // stream A data is both sources
    input logic                      rd_slow_i,    // built a cycle later than usual
    input logic                      rd_b_late_i,  // stream B data arrives in this cycle
    input logic                      a_rvalid_i,
    input logic        [GROUP_W-1:0] a_rdata_i,
    input logic                      b_rvalid_i,
    input logic        [GROUP_W-1:0] b_rdata_i,

    output valu_ctl_t              s0_ctl_o,
    output valu_opnd_t [LANES-1:0] s0_opnd_o
);

  // OPERAND DATA
  // Stream A data arrives a cycle before stream B data and waits here for it. A slow beat is
  // built a cycle later, from stream A data held once more and from stream B data held or,
  // for a late stream B read, arriving in that cycle.
  logic [GROUP_W-1:0] a_data_q;
  logic [GROUP_W-1:0] a_held_q;
  logic [GROUP_W-1:0] b_data_q;
  logic [GROUP_W-1:0] a_data;
  logic [GROUP_W-1:0] b_data;

  always_ff @(posedge clk_i) begin
    if (a_rvalid_i) begin
      a_data_q <= a_rdata_i;
    end
    a_held_q <= a_data_q;
    if (b_rvalid_i) begin
      b_data_q <= b_rdata_i;
    end
  end

  assign a_data = rd_slow_i ? a_held_q : a_data_q;
  assign b_data = rd_slow_i && !rd_b_late_i ? b_data_q : b_rdata_i;

  // Partial sums written by the current reduction of each context
  logic [NUM_CTX-1:0][NUM_CHAINS-1:0] touched_q;

  /* verilator lint_off UNUSEDSIGNAL */
  valu_instr_t instr;  // source registers were used by the pick
  /* verilator lint_on UNUSEDSIGNAL */
  valu_prog_t prog;
  logic [NUM_CHAINS-1:0] touched;

  assign instr   = rd_instr_i;
  assign prog    = rd_prog_i;
  assign touched = touched_q[instr.ctx];

  // BEAT CONSTRUCTION
  valu_ctl_t                   beat;
  valu_opnd_t [     LANES-1:0] opnd;
  logic                        first_acc;
  logic       [NUM_CHAINS-1:0] writes;
  logic       [    GIDX_W-1:0] write_group;
  logic       [        VL_W:0] elem_base;
  logic       [        VL_W:0] elem;
  logic       [           4:0] slot;
  logic       [          31:0] row_value;
  logic       [          15:0] half;

  always_comb begin
    beat         = '0;
    opnd         = '0;
    first_acc    = prog.phase == P_DATA && prog.cnt == '0;
    writes       = '0;
    write_group  = prog.cnt;
    elem_base    = (VL_W + 1)'(prog.cnt) << LANE_SHIFT;
    elem         = '0;
    slot         = '0;
    row_value    = '0;
    half         = '0;

    beat.valid   = rd_valid_i;
    beat.dead    = rd_dead_i;
    beat.ctx     = instr.ctx;
    beat.rob     = instr.rob;
    beat.epoch   = instr.epoch;
    beat.entry   = beat_entry(instr, prog);
    beat.afn     = instr.afn;
    beat.xfn     = (prog.phase == P_DATA) ? instr.xfn : XFN_PASS;
    beat.push    = beat_push(instr, prog);
    beat.to_bf16 = instr.to_bf16;
    beat.last    = beat_last(instr, prog);
    beat.pdst    = instr.pdst;

    unique case (prog.phase)
      P_DATA: begin
        if (instr.pack) begin
          beat.pack_lo = !prog.cnt[0];
          beat.pack_hi = prog.cnt[0];
          write_group  = prog.cnt >> 1;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          elem            = elem_base + (VL_W + 1)'(lane);
          row_value       = b_data[32*(int'(elem[2:0])&(LANES-1))+:32];
          // BF16 input of a beat is the low or the high half of its source group.
          half            = a_data[16*(lane+(prog.cnt[0]?LANES : 0))+:16];
          beat.mask[lane] = elem < {1'b0, instr.vl};
          opnd[lane].x    = a_data[32*lane+:32];
          opnd[lane].z    = row_value;
          if (instr.kind == K_CVTBF) begin
            opnd[lane].x = {half, 16'd0};
          end else if (instr.half_in) begin
            opnd[lane].x = bf16_to_fp32(half);
          end
          unique case (instr.kind)
            K_VV:          opnd[lane].y = b_data[32*lane+:32];
            K_ROW:         opnd[lane].y = row_value;
            K_IMM, K_EXP2: opnd[lane].y = instr.imm;
            default:       opnd[lane].y = '0;
          endcase
          if (rd_swap_i) begin
            opnd[lane].x = b_data[32*lane+:32];
            opnd[lane].y = a_data[32*lane+:32];
          end else if (rd_twice_i) begin
            opnd[lane].y = a_data[32*lane+:32];
          end
          if (instr.kind == K_RED) begin
            opnd[lane].y_acc    = 1'b1;
            opnd[lane].y_chain  = elem[CHAIN_W-1:0];
            opnd[lane].y_init   = first_acc || !touched[elem[CHAIN_W-1:0]];
            beat.wb[lane]       = beat.mask[lane];
            beat.wb_chain[lane] = elem[CHAIN_W-1:0];
            if (beat.mask[lane]) begin
              writes[elem[CHAIN_W-1:0]] = 1'b1;
            end
          end
        end
      end

      // Pairs: S0 + S1 into S0 and S2 + S3 into S3 of every row. Each sum goes to a partial sum
      // whose number equals its lane modulo LANES, as in the data beats, so that every lane
      // writes only partial sums of its own and the reduction needs no write crossbar.
      P_TAIL1: begin
        for (int lane = 0; lane < LANES; lane++) begin
          slot = 5'(elem_base) + 5'(lane);
          if (slot < 5'(2 * QHEADS)) begin
            opnd[lane].x_acc    = 1'b1;
            opnd[lane].x_chain  = CHAIN_W'({slot[3], 1'b0, slot[2:0]});
            opnd[lane].x_init   = !touched[opnd[lane].x_chain];
            opnd[lane].y_acc    = 1'b1;
            opnd[lane].y_chain  = CHAIN_W'({slot[3], 1'b1, slot[2:0]});
            opnd[lane].y_init   = !touched[opnd[lane].y_chain];
            beat.wb[lane]       = 1'b1;
            beat.wb_chain[lane] = slot[3] ? opnd[lane].y_chain : opnd[lane].x_chain;
          end
        end
      end

      // Final sum (S0 + S1) + (S2 + S3) of row r, written as element r of the result.
      default: begin
        for (int lane = 0; lane < LANES; lane++) begin
          slot = 5'(elem_base) + 5'(lane);
          if (slot < 5'(QHEADS)) begin
            opnd[lane].x_acc   = 1'b1;
            opnd[lane].x_chain = CHAIN_W'({2'b00, slot[2:0]});
            opnd[lane].y_acc   = 1'b1;
            opnd[lane].y_chain = CHAIN_W'({2'b11, slot[2:0]});
            beat.mask[lane]    = 1'b1;
          end
        end
      end
    endcase

    beat.preg      = instr.pdst[2'(write_group>>2)];
    beat.group     = write_group[GRP_W-1:0];
    beat.zero_from = write_group + GIDX_W'(1);
    beat.zero_to   = instr.ngroups;
  end

  // ISSUE REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touched_q <= '0;
      s0_ctl_o  <= '0;
    end else begin
      s0_ctl_o <= beat;
      if (rd_valid_i && prog.phase == P_DATA && instr.kind == K_RED) begin
        touched_q[instr.ctx] <= (first_acc ? '0 : touched) | writes;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s0_opnd_o <= opnd;
  end

endmodule
