// Scatter intake, store-data entries and the commit queue.
module elk_scatter_store
  import elk_pkg::*;
  import elk_mem_pkg::*;
  import elk_scatter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     si_valid_i,
    // Only the fields of a scatter are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  elk_uop_t si_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     si_ready_o,

    output logic                        vrf_rd_valid_o,
    output elk_vrf_addr_t               vrf_rd_addr_o,
    input  logic                        vrf_rd_ready_i,
    input  logic                        vrf_rd_rvalid_i,
    input  logic          [GROUP_W-1:0] vrf_rd_rdata_i,

    input logic             cmt_valid_i,
    input logic [CTX_W-1:0] cmt_ctx_i,
    input logic [ROB_W-1:0] cmt_rob_i,
    input logic [GEN_W-1:0] cmt_gen_i,
    input logic             cmt_strict_i,
    input logic             flush_valid_i,
    input logic [CTX_W-1:0] flush_ctx_i,

    input  logic [NUM_CTX-1:0][7:0] cap_store_i,
    output logic [NUM_CTX-1:0]      store_data_room_o,

    output logic     cpl_valid_o,
    output elk_cpl_t cpl_o,

    output logic                           mq_valid_o,
    output elk_store_t                     mq_store_o,
    output logic       [        GEN_W-1:0] mq_gen_o,
    output logic                           mq_strict_o,
    input  logic                           mq_pop_i,
    input  logic                           m_re_i,
    input  logic       [STORE_ENTRY_W-1:0] m_raddr_i,
    output logic       [      GROUP_W-1:0] m_rdata_o,
    input  logic                           merged_i,

    output logic [NUM_CTX-1:0] merge_busy_o,
    output logic [ QSAT_W-1:0] qsat_o,
    output logic               idle_o
);

  `include "elk_assert.svh"

  localparam int unsigned RET_DEPTH = 4;
  localparam int unsigned RET_W = $clog2(RET_DEPTH);
  localparam int unsigned ECNT_W = $clog2(STORE_ENTRIES + 1);

  // STORE TABLE
  logic       [   NUM_STORES-1:0]             valid_q;
  logic       [   NUM_STORES-1:0]             done_q;
  logic       [   NUM_STORES-1:0]             committed_q;
  elk_store_t [   NUM_STORES-1:0]             store_q;
  logic       [   NUM_STORES-1:0][PREG_W-1:0] src_q;
  logic       [   NUM_STORES-1:0][ GEN_W-1:0] gen_q;
  logic       [   NUM_STORES-1:0]             strict_q;

  // ENTRY POOL
  logic       [STORE_ENTRIES-1:0]             ebusy_q;
  logic       [STORE_ENTRIES-1:0][ CTX_W-1:0] eowner_q;
  logic       [       ECNT_W-1:0]             efree_cnt;
  logic       [      NUM_CTX-1:0][ECNT_W-1:0] eused;

  always_comb begin
    efree_cnt = '0;
    eused     = '0;
    for (int e = 0; e < STORE_ENTRIES; e++) begin
      if (!ebusy_q[e]) begin
        efree_cnt = efree_cnt + ECNT_W'(1);
      end else begin
        eused[eowner_q[e]] = eused[eowner_q[e]] + ECNT_W'(1);
      end
    end
  end

  // FLUSH EPOCHS
  logic [NUM_CTX-1:0][EPOCH_W-1:0] epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (flush_valid_i) begin
      epoch_q[flush_ctx_i] <= epoch_q[flush_ctx_i] + EPOCH_W'(1);
    end
  end

  // INTAKE
  logic       [         CTX_W-1:0]                    in_ctx;
  logic                                               in_quant;
  logic       [       BYTES_W-1:0]                    in_bytes;
  logic       [               2:0]                    in_groups;
  logic       [               2:0]                    in_reads;  // source groups
  logic                                               rec_found;
  logic       [         SID_W-1:0]                    rec_free;
  logic       [GROUPS_PER_REG-1:0][STORE_ENTRY_W-1:0] in_entry;
  logic       [ STORE_ENTRIES-1:0]                    in_mask;
  logic                                               in_fits;
  logic                                               rq_room;
  logic                                               accept;
  elk_store_t                                         in_store;

  assign in_ctx = si_i.dec.ctx;
  assign in_quant = (si_i.dec.op == OP_QSCATTER);
  assign in_bytes = in_quant ? BYTES_W'(si_i.dec.cfg.vl) :
                               BYTES_W'(si_i.dec.cfg.vl) << si_i.dec.word[33:32];
  assign in_groups = 3'((in_bytes + BYTES_W'(GROUP_BYTES - 1)) >> GB_SHIFT);
  assign in_reads = in_quant ? 3'(({1'b0, in_bytes} + (BYTES_W + 1)'(GROUP_BYTES / 2 - 1)) >>
                                  (GB_SHIFT - 1)) : in_groups;

  always_comb begin
    logic [STORE_ENTRIES-1:0] left;
    rec_found = 1'b0;
    rec_free  = '0;
    for (int s = NUM_STORES - 1; s >= 0; s--) begin
      if (!valid_q[s]) begin
        rec_found = 1'b1;
        rec_free  = SID_W'(s);
      end
    end
    // The first free entries, one per group, lowest first. They are found for a whole
    // register, so the search does not wait for the offered scatter's group count.
    left     = ~ebusy_q;
    in_entry = '0;
    in_mask  = '0;
    for (int g = 0; g < GROUPS_PER_REG; g++) begin
      for (int e = STORE_ENTRIES - 1; e >= 0; e--) begin
        if (left[e]) in_entry[g] = STORE_ENTRY_W'(e);
      end
      left[in_entry[g]] = 1'b0;
    end
    for (int g = 0; g < GROUPS_PER_REG; g++) begin
      if (3'(g) < in_groups) in_mask[in_entry[g]] = 1'b1;
    end
  end

  // Room is judged for a whole register, four entries, so the ready does not wait for the
  // entry count of the offered scatter. A context holding no entry may always take one scatter.
  // The cap is registered first, which keeps the ports' path to the ready short.
  logic [NUM_CTX-1:0]      ctx_fits;
  logic [NUM_CTX-1:0][7:0] cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_q <= '0;
    end else begin
      cap_q <= cap_store_i;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_fits[c] = (eused[c] == '0) ||
                    ({1'b0, 8'(eused[c])} + 9'(GROUPS_PER_REG) <= {1'b0, cap_q[c]});
    end
  end

  assign in_fits = rec_found && (efree_cnt >= ECNT_W'(GROUPS_PER_REG)) && ctx_fits[in_ctx];
  // The fit depends on the offered uop, whose fields are unknown while nothing is offered.
  assign si_ready_o = si_valid_i && in_fits && rq_room;
  assign accept = si_valid_i && si_ready_o && !(flush_valid_i && flush_ctx_i == in_ctx);

  always_comb begin
    in_store            = '0;
    in_store.ctx        = in_ctx;
    in_store.rob        = si_i.rob;
    in_store.ring       = si_i.dec.word[35:34];
    in_store.cls        = si_i.dec.cfg.qos_class;
    in_store.base       = si_i.dec.cfg.ring.base;
    in_store.size       = si_i.dec.cfg.ring.size;
    in_store.wptr       = si_i.dec.cfg.ring.wptr;
    in_store.bytes      = in_bytes;
    in_store.groups     = in_groups;
    in_store.entry      = in_entry;
    in_store.entry_mask = in_mask;
    in_store.quant      = in_quant;
    in_store.qfmt       = word_qfmt(si_i.dec.word[WORD_KEPT_W-1:0]);
    in_store.qmul       = word_qmul(si_i.dec.word[WORD_KEPT_W-1:0]);
  end

  // READ QUEUE
  // Scatters are read in the order they were accepted. Entries of a flushed context are skipped.
  logic [   NUM_STORES-1:0][SID_W-1:0] rq_sid_q;
  logic [   NUM_STORES-1:0][CTX_W-1:0] rq_ctx_q;
  logic [   NUM_STORES-1:0]            rq_kill_q;
  logic [   NUM_STORES-1:0][      2:0] rq_reads_q;
  logic [        SID_W-1:0]            rq_head_q;
  logic [        SID_W-1:0]            rq_tail_q;
  logic [          SID_W:0]            rq_count_q;
  logic [              1:0]            rd_grp_q;
  logic [        SID_W-1:0]            rd_sid;
  logic                                rd_last;
  logic                                rd_issue;
  logic                                rq_pop;
  logic                                rd_quant;
  logic [STORE_ENTRY_W-1:0]            rd_entry;
  logic [      BYTES_W-1:0]            rd_left;
  logic [      QELEM_W-1:0]            rd_elems;

  assign rq_room = (rq_count_q != (SID_W + 1)'(NUM_STORES));
  assign rd_sid = rq_sid_q[rq_head_q];
  assign rd_last = (3'(rd_grp_q) + 3'd1) == rq_reads_q[rq_head_q];
  assign rd_quant = store_q[rd_sid].quant;
  assign rd_entry = rd_quant ? store_q[rd_sid].entry[rd_grp_q[1]] : store_q[rd_sid].entry[rd_grp_q];
  assign rd_left = store_q[rd_sid].bytes - (BYTES_W'(rd_grp_q) << (GB_SHIFT - 1));
  assign rd_elems = (rd_left > BYTES_W'(QELEMS)) ? QELEM_W'(QELEMS) : QELEM_W'(rd_left);

  // RETURN QUEUE
  logic [RET_DEPTH-1:0][        SID_W-1:0] ret_sid_q;
  logic [RET_DEPTH-1:0][STORE_ENTRY_W-1:0] ret_entry_q;
  logic [RET_DEPTH-1:0][        CTX_W-1:0] ret_ctx_q;
  logic [RET_DEPTH-1:0]                    ret_last_q;
  logic [RET_DEPTH-1:0]                    ret_kill_q;
  logic [RET_DEPTH-1:0]                    ret_quant_q;
  logic [RET_DEPTH-1:0]                    ret_half_q;
  logic [RET_DEPTH-1:0][      QELEM_W-1:0] ret_elems_q;
  logic [      RET_W:0]                    ret_quant_count_q;
  logic [    RET_W-1:0]                    ret_head_q;
  logic [    RET_W-1:0]                    ret_tail_q;
  logic [      RET_W:0]                    ret_count_q;
  logic                                    ret_room;

  assign ret_room = (ret_count_q < (RET_W + 1)'(RET_DEPTH - 1));

  // A SCATTER waits until no QSCATTER group is left before the entry write, because it writes
  // at the data return and would meet the converted groups at the single write port.
  logic rq_head_live;
  logic quant_busy;
  logic conv_busy;
  logic pack_busy;

  assign quant_busy = (ret_quant_count_q != '0) || conv_busy || pack_busy;
  assign rq_head_live   = (rq_count_q != '0) && !rq_kill_q[rq_head_q] &&
                          !(flush_valid_i && flush_ctx_i == rq_ctx_q[rq_head_q]);
  assign vrf_rd_valid_o = rq_head_live && ret_room && (rd_quant || !quant_busy);
  assign vrf_rd_addr_o = '{preg: src_q[rd_sid], group: rd_grp_q};
  assign rd_issue = vrf_rd_valid_o && vrf_rd_ready_i;
  assign rq_pop = (rq_count_q != '0) && (rq_kill_q[rq_head_q] || (rd_issue && rd_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_sid_q    <= '0;
      rq_ctx_q    <= '0;
      rq_kill_q   <= '0;
      rq_reads_q  <= '0;
      rq_head_q   <= '0;
      rq_tail_q   <= '0;
      rq_count_q  <= '0;
      rd_grp_q    <= '0;
      ret_sid_q   <= '0;
      ret_entry_q <= '0;
      ret_ctx_q   <= '0;
      ret_last_q  <= '0;
      ret_kill_q  <= '0;
      ret_quant_q <= '0;
      ret_half_q  <= '0;
      ret_elems_q <= '0;
      ret_quant_count_q <= '0;
      ret_head_q  <= '0;
      ret_tail_q  <= '0;
      ret_count_q <= '0;
    end else begin
      // read queue
      if (flush_valid_i) begin
        for (int i = 0; i < NUM_STORES; i++) begin
          if (rq_ctx_q[i] == flush_ctx_i) rq_kill_q[i] <= 1'b1;
        end
        if (rq_count_q != '0 && rq_ctx_q[rq_head_q] == flush_ctx_i && !rq_pop) begin
          rd_grp_q <= '0;
        end
      end
      if (accept) begin
        rq_sid_q[rq_tail_q]   <= rec_free;
        rq_ctx_q[rq_tail_q]   <= in_ctx;
        rq_kill_q[rq_tail_q]  <= 1'b0;
        rq_reads_q[rq_tail_q] <= in_reads;
        rq_tail_q             <= rq_tail_q + SID_W'(1);
      end
      if (rq_pop) begin
        rq_head_q <= rq_head_q + SID_W'(1);
        rd_grp_q  <= '0;
      end else if (rd_issue) begin
        rd_grp_q <= rd_grp_q + 2'd1;
      end
      rq_count_q <= rq_count_q + (SID_W + 1)'(accept) - (SID_W + 1)'(rq_pop);

      // return queue
      if (flush_valid_i) begin
        for (int i = 0; i < RET_DEPTH; i++) begin
          if (ret_ctx_q[i] == flush_ctx_i) ret_kill_q[i] <= 1'b1;
        end
      end
      if (rd_issue) begin
        ret_sid_q[ret_tail_q]   <= rd_sid;
        ret_entry_q[ret_tail_q] <= rd_entry;
        ret_ctx_q[ret_tail_q]   <= rq_ctx_q[rq_head_q];
        ret_last_q[ret_tail_q]  <= rd_last;
        ret_kill_q[ret_tail_q]  <= 1'b0;
        ret_quant_q[ret_tail_q] <= rd_quant;
        ret_half_q[ret_tail_q]  <= rd_grp_q[0];
        ret_elems_q[ret_tail_q] <= rd_elems;
        ret_tail_q              <= ret_tail_q + RET_W'(1);
      end
      if (vrf_rd_rvalid_i) begin
        ret_head_q <= ret_head_q + RET_W'(1);
      end
      ret_count_q <= ret_count_q + (RET_W + 1)'(rd_issue) - (RET_W + 1)'(vrf_rd_rvalid_i);
      ret_quant_count_q <= ret_quant_count_q + (RET_W + 1)'(rd_issue && rd_quant) -
                           (RET_W + 1)'(vrf_rd_rvalid_i && ret_quant_q[ret_head_q]);
    end
  end

  // DATA RETURN
  logic ret_keep;
  logic ret_done;
  logic ret_copy;

  assign ret_keep = vrf_rd_rvalid_i && !ret_kill_q[ret_head_q] &&
                    !(flush_valid_i && flush_ctx_i == ret_ctx_q[ret_head_q]);
  assign ret_copy = ret_keep && !ret_quant_q[ret_head_q];
  assign ret_done = ret_copy && ret_last_q[ret_head_q];

  // CONVERTER
  elk_quant_tag_t                conv_tag;
  logic                          conv_valid;
  logic           [8*QELEMS-1:0] conv_data;
  logic           [  QELEMS-1:0] conv_sat;
  elk_quant_tag_t                conv_out_tag;

  always_comb begin
    conv_tag       = '0;
    conv_tag.sid   = ret_sid_q[ret_head_q];
    conv_tag.ctx   = ret_ctx_q[ret_head_q];
    conv_tag.epoch = epoch_q[ret_ctx_q[ret_head_q]];
    conv_tag.entry = ret_entry_q[ret_head_q];
    conv_tag.half  = ret_half_q[ret_head_q];
    conv_tag.last  = ret_last_q[ret_head_q];
    conv_tag.elems = ret_elems_q[ret_head_q];
  end

  elk_scatter_quant u_quant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (ret_keep && ret_quant_q[ret_head_q]),
      .in_data_i    (vrf_rd_rdata_i),
      .in_fmt_i     (store_q[ret_sid_q[ret_head_q]].qfmt),
      .in_qmul_i    (store_q[ret_sid_q[ret_head_q]].qmul),
      .in_tag_i     (conv_tag),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .out_valid_o  (conv_valid),
      .out_data_o   (conv_data),
      .out_sat_o    (conv_sat),
      .out_tag_o    (conv_out_tag),
      .busy_o       (conv_busy)
  );

  // PACKER
  logic                         pack_valid;
  logic           [GROUP_W-1:0] pack_data;
  logic           [  QELEM_W:0] pack_sat;
  // The half and the element count are used up in the packer.
  /* verilator lint_off UNUSEDSIGNAL */
  elk_quant_tag_t               pack_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         pack_live;
  logic                         pack_done;

  elk_scatter_pack u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (conv_valid),
      .in_data_i    (conv_data),
      .in_sat_i     (conv_sat),
      .in_tag_i     (conv_out_tag),
      .flush_valid_i(flush_valid_i),
      .flush_ctx_i  (flush_ctx_i),
      .wr_valid_o   (pack_valid),
      .wr_data_o    (pack_data),
      .wr_sat_o     (pack_sat),
      .wr_tag_o     (pack_tag),
      .busy_o       (pack_busy)
  );

  // The entry write drops a group whose record was freed or taken again since its data returned.
  // The converter and packer already remove a flushed context's groups in every stage, their
  // outputs included, so the drop is a guard for the entries of other records and never fires.
  assign pack_live = pack_valid && valid_q[pack_tag.sid] && !committed_q[pack_tag.sid] &&
                     (store_q[pack_tag.sid].ctx == pack_tag.ctx) &&
                     (epoch_q[pack_tag.ctx] == pack_tag.epoch) &&
                     !(flush_valid_i && flush_ctx_i == pack_tag.ctx);
  assign pack_done = pack_live && pack_tag.last;

  // STORE DATA
  elk_ram_1r1w #(
      .DEPTH(STORE_ENTRIES),
      .WIDTH(GROUP_W)
  ) u_data (
      .clk_i  (clk_i),
      .re_i   (m_re_i),
      .raddr_i(m_raddr_i),
      .rdata_o(m_rdata_o),
      .we_i   (ret_copy || pack_live),
      .waddr_i(pack_live ? pack_tag.entry : ret_entry_q[ret_head_q]),
      .wdata_i(pack_live ? pack_data : vrf_rd_rdata_i)
  );

  // COMMIT AND MERGE QUEUE
  logic                             cmt_found;
  logic [     SID_W-1:0]            cmt_sid;
  logic [NUM_STORES-1:0][SID_W-1:0] mq_sid_q;
  logic [     SID_W-1:0]            mq_head_q;
  logic [     SID_W-1:0]            mq_tail_q;
  logic [       SID_W:0]            mq_count_q;

  always_comb begin
    cmt_found = 1'b0;
    cmt_sid   = '0;
    for (int s = 0; s < NUM_STORES; s++) begin
      if (cmt_valid_i && valid_q[s] && !committed_q[s] && store_q[s].ctx == cmt_ctx_i &&
          store_q[s].rob == cmt_rob_i) begin
        cmt_found = 1'b1;
        cmt_sid   = SID_W'(s);
      end
    end
  end

  assign mq_valid_o = (mq_count_q != '0);
  assign mq_store_o = store_q[mq_sid_q[mq_head_q]];
  assign mq_gen_o    = gen_q[mq_sid_q[mq_head_q]];
  assign mq_strict_o = strict_q[mq_sid_q[mq_head_q]];

  // The store being merged is the one popped last; it is freed when its last line is written.
  logic [SID_W-1:0] merging_sid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      done_q        <= '0;
      committed_q   <= '0;
      store_q       <= '0;
      src_q         <= '0;
      gen_q         <= '0;
      strict_q      <= '0;
      ebusy_q       <= '0;
      eowner_q      <= '0;
      mq_sid_q      <= '0;
      mq_head_q     <= '0;
      mq_tail_q     <= '0;
      mq_count_q    <= '0;
      merging_sid_q <= '0;
    end else begin
      if (ret_done) begin
        done_q[ret_sid_q[ret_head_q]] <= 1'b1;
      end
      if (pack_done) begin
        done_q[pack_tag.sid] <= 1'b1;
      end
      if (pack_live) begin
        store_q[pack_tag.sid].qsat <= store_q[pack_tag.sid].qsat + QSAT_W'(pack_sat);
      end
      if (cmt_found) begin
        committed_q[cmt_sid] <= 1'b1;
        gen_q[cmt_sid]       <= cmt_gen_i;
        strict_q[cmt_sid]    <= cmt_strict_i;
        mq_sid_q[mq_tail_q]  <= cmt_sid;
        mq_tail_q            <= mq_tail_q + SID_W'(1);
      end
      if (mq_pop_i) begin
        merging_sid_q <= mq_sid_q[mq_head_q];
        mq_head_q     <= mq_head_q + SID_W'(1);
      end
      mq_count_q <= mq_count_q + (SID_W + 1)'(cmt_found) - (SID_W + 1)'(mq_pop_i);
      if (merged_i) begin
        valid_q[merging_sid_q] <= 1'b0;
        ebusy_q                <= ebusy_q & ~store_q[merging_sid_q].entry_mask;
      end
      if (flush_valid_i) begin
        for (int s = 0; s < NUM_STORES; s++) begin
          if (valid_q[s] && !committed_q[s] && store_q[s].ctx == flush_ctx_i &&
              !(cmt_found && cmt_sid == SID_W'(s))) begin
            valid_q[s] <= 1'b0;
            for (int e = 0; e < STORE_ENTRIES; e++) begin
              if (store_q[s].entry_mask[e]) ebusy_q[e] <= 1'b0;
            end
          end
        end
      end
      if (accept) begin
        valid_q[rec_free]     <= 1'b1;
        done_q[rec_free]      <= 1'b0;
        committed_q[rec_free] <= 1'b0;
        store_q[rec_free]     <= in_store;
        src_q[rec_free]       <= si_i.psrc_a[0];
        for (int e = 0; e < STORE_ENTRIES; e++) begin
          if (in_mask[e]) begin
            ebusy_q[e]  <= 1'b1;
            eowner_q[e] <= in_ctx;
          end
        end
      end
    end
  end

  // COMPLETION
  logic                 cpl_q;
  elk_cpl_t             cpl_rec_q;
  logic     [SID_W-1:0] cpl_sid;

  assign cpl_sid = pack_done ? pack_tag.sid : ret_sid_q[ret_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_q     <= 1'b0;
      cpl_rec_q <= '0;
    end else begin
      cpl_q <= ret_done || pack_done;
      if (ret_done || pack_done) begin
        cpl_rec_q <= '{
            ctx: store_q[cpl_sid].ctx,
            rob: store_q[cpl_sid].rob,
            trap: TRAP_NONE,
            info: '0
        };
      end
    end
  end

  // SATURATION COUNT AT COMMIT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qsat_o <= '0;
    end else begin
      qsat_o <= (cmt_found && store_q[cmt_sid].quant) ? store_q[cmt_sid].qsat : '0;
    end
  end

  assign cpl_o       = cpl_rec_q;
  assign cpl_valid_o = cpl_q && !(flush_valid_i && flush_ctx_i == cpl_rec_q.ctx);

  // ROOM AND STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_data_room_o <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        store_data_room_o[c] <= (efree_cnt >= ECNT_W'(ROOM_MARGIN)) &&
                                ({1'b0, 8'(eused[c])} + 9'(ROOM_MARGIN) <= {1'b0, cap_store_i[c]});
      end
    end
  end

  always_comb begin
    merge_busy_o = '0;
    for (int s = 0; s < NUM_STORES; s++) begin
      if (valid_q[s] && committed_q[s]) merge_busy_o[store_q[s].ctx] = 1'b1;
    end
  end

  assign idle_o = (valid_q == '0);

  // ASSERTIONS
  `ELK_ASSERT(CommitFindsStore, cmt_valid_i |-> cmt_found)
  `ELK_ASSERT(CommitAfterDone, cmt_found |-> done_q[cmt_sid])
  `ELK_ASSERT(ReadQueueNoOverflow, accept |-> rq_room)
  `ELK_ASSERT(ReturnExpected, vrf_rd_rvalid_i |-> ret_count_q != '0)
  `ELK_ASSERT(MergeQueueNoOverflow, cmt_found |-> mq_count_q != (SID_W + 1)'(NUM_STORES))
  `ELK_ASSERT(EntriesFree, accept |-> (ebusy_q & in_mask) == '0)
  // A flush of the head's context withdraws its read in the flush cycle itself. The register
  // file keeps nothing of a refused read, so the withdrawal is allowed.
  `ELK_ASSERT_HS_DROP(VrfReadHs, vrf_rd_valid_o, vrf_rd_ready_i, vrf_rd_addr_o,
                      flush_valid_i && flush_ctx_i == rq_ctx_q[rq_head_q])
  `ELK_ASSERT(OneEntryWriter, !(ret_copy && pack_valid))
  `ELK_ASSERT(OneCompletion, !(ret_done && pack_done))
  `ELK_ASSERT(QuantCountInRange, ret_quant_count_q <= ret_count_q)
  `ELK_ASSERT(QuantGroupLive, pack_valid |-> pack_live)
  `ELK_COVER(CoverScatterWaits, rq_head_live && ret_room && !rd_quant && quant_busy)
  `ELK_ASSERT_KNOWN(SiReadyKnown, si_ready_o)
  `ELK_COVER(CoverCapReached, si_valid_i && rec_found && !in_fits)

endmodule
