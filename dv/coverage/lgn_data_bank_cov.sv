// Partial writes over an uncorrectable word in a data bank.
module lgn_data_bank_cov
  import lgn_pkg::*;
#(
    parameter int unsigned WORDS = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             write_hit,
    input logic [WORDS-1:0] ue
);

  covergroup cg_write_ue @(posedge clk_i);
    option.per_instance = 0;
    cp_write_ue: coverpoint (write_hit && ue != '0) iff (rst_ni) {
      bins write_over_ue = {1'b1};
    }
  endgroup

  cg_write_ue cg_write_ue_i = new();

endmodule

bind lgn_data_bank lgn_data_bank_cov #(
    .WORDS(WORDS_PER_BEAT)
) u_lgn_data_bank_cov (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .write_hit(c_valid_q && c_q.op == DA_WR_HIT),
    .ue       (c_ue_q)
);
