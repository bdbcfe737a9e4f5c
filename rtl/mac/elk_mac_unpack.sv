// Element unpack of a KV or query group into the lanes' BF16 elements.
module elk_mac_unpack
  import elk_pkg::*;
  import elk_mac_pkg::*;
(
    input  logic      [  GROUP_W-1:0]                       data_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the unpack reads the kind, format and offset only
    input  mac_slot_t                                       slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [NUM_LANES-1:0][LANE_ELEMS-1:0][15:0] elem_o,
    output logic      [NUM_LANES-1:0][LANE_ELEMS-1:0]       mask_o
);

  localparam int unsigned QUERY_ELEMS = GROUP_BYTES / 2;

  always_comb begin
    elem_o = '0;
    mask_o = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      unique case (slot_i.kind)
        SLOT_QK, SLOT_PV: begin
          for (int k = 0; k < LANE_ELEMS; k++) begin
            unique case (slot_i.fmt)
              KV_FP8: begin
                elem_o[l][k] = fp8_to_bf16(data_i[(l*4+k)*8+:8]);
                mask_o[l][k] = 1'b1;
              end
              KV_INT8: begin
                elem_o[l][k] = int8_to_bf16(data_i[(l*4+k)*8+:8]);
                mask_o[l][k] = 1'b1;
              end
              default: begin
                if (k < 2) begin
                  elem_o[l][k] = data_i[(l*2+k)*16+:16];
                  mask_o[l][k] = 1'b1;
                end
              end
            endcase
          end
        end

        // A query group holds one head's dimensions in order. Lane l owns elements 2l and 2l+1
        // of a BF16 group, or 4l to 4l+3 of an 8-bit group, which a query group covers in halves.
        SLOT_QLOAD: begin
          for (int k = 0; k < LANE_ELEMS; k++) begin
            int e;
            if (slot_i.fmt == KV_BF16) begin
              e = l * 2 + k;
              if (k < 2) begin
                elem_o[l][k] = data_i[e*16+:16];
                mask_o[l][k] = 1'b1;
              end
            end else begin
              e = l * 4 + k - int'(slot_i.off);
              if (e >= 0 && e < QUERY_ELEMS) begin
                elem_o[l][k] = data_i[(e&(QUERY_ELEMS-1))*16+:16];
                mask_o[l][k] = 1'b1;
              end
            end
          end
        end

        default: ;
      endcase
    end
  end

endmodule
