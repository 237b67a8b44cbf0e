// Covers of the deeper slice proofs, bound into lgn_slice_fv beside the slice checkers.
module lgn_slice_deep_fv
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic open_i  // the neighbours are free
);

`ifdef LGN_FV_DEEP_CLEAN
  // CLEAN READS
  // The tasks cut the data array and line buffer reads. Formal flips no bit and every
  // word is written through its encoder, so no decoder of either flags an error here.
  localparam int unsigned LB_BANKS = 4;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_array_bank
    for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_word
      always_comb begin
        assume (!u_slice.u_data_array.g_bank[bank].u_bank.g_dec[word].u_dec.ce_o);
        assume (!u_slice.u_data_array.g_bank[bank].u_bank.g_dec[word].u_dec.ue_o);
      end
    end
  end

  for (genvar bank = 0; bank < LB_BANKS; bank++) begin : g_buffer_bank
    for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_word
      always_comb begin
        assume (!u_slice.u_line_buffer.g_bank[bank].g_word[word].u_dec.ce_o);
        assume (!u_slice.u_line_buffer.g_bank[bank].g_word[word].u_dec.ue_o);
      end
    end
    always_comb begin
      assume (!u_slice.u_line_buffer.g_bank[bank].u_strb_dec.ce_o);
      assume (!u_slice.u_line_buffer.g_bank[bank].u_strb_dec.ue_o);
    end
  end
`endif

`ifdef LGN_FV_DEEP_RESP
  // FRESH REQUEST
  // The symbolic pair of lgn_slice_resp_fv is offered again only after the last response
  // of the pair, so once a header of the pair is taken with the neighbours free, every
  // later response of the pair answers a request sent after the busy start.
  logic fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else if (open_i && u_resp_fv.header_fire && u_resp_fv.header_tracked &&
                 u_resp_fv.header_pair == u_resp_fv.sym_pair) begin
      fresh_q <= 1'b1;
    end
  end

  logic fresh_last;

  assign fresh_last = fresh_q && u_resp_fv.sym_pop && u_resp_fv.sym_head.last;

  always_ff @(posedge clk_i) begin
    if (open_i) begin
`ifndef LGN_FV_DEEP_ACK_ONLY
      cover (fresh_last && u_resp_fv.sym_head.rtype == RSP_DATA &&
             u_resp_fv.beats_q[u_resp_fv.sym_pair] == 2'd1);
`endif
      cover (fresh_last && u_resp_fv.sym_head.rtype == RSP_ACK);
    end
  end
`endif

`ifdef LGN_FV_DEEP_DRAIN
  // DRAIN EVICTION
  // A drain step at T4 that took a line from its partition, seen where the drain property
  // of lgn_slice_own_fv checks it
  always_ff @(posedge clk_i) begin
    if (rst_ni && u_own_fv.checked_q) begin
      cover (u_own_fv.opened_q && |u_own_fv.drain_fell);
    end
  end
`endif

endmodule

bind lgn_slice_fv lgn_slice_deep_fv u_deep_fv (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .open_i(open)
);
