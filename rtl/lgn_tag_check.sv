// SECDED correction of one tag row and the tag compare.
module lgn_tag_check
  import lgn_pkg::*;
#(
    parameter  int unsigned WAYS        = NUM_WAYS,
    parameter  int unsigned SET_W       = 11,
    localparam int unsigned TAG_CHECK_W = 7,
    localparam int unsigned TAG_W       = LINE_ADDR_W - SET_W,
    localparam int unsigned TAG_DATA_W  = TAG_W + 2 + PART_W,
    localparam int unsigned TAG_CODE_W  = TAG_DATA_W + TAG_CHECK_W
) (
    input  logic [ WAYS-1:0][TAG_CODE_W-1:0] row_code_i,
    input  logic [TAG_W-1:0]                 tag_i,
    output logic [ WAYS-1:0][TAG_DATA_W-1:0] row_data_o,
    output logic [ WAYS-1:0]                 ce_o,
    output logic [ WAYS-1:0]                 ue_o,        // real double-bit errors, logged
    output logic [ WAYS-1:0]                 bad_o,       // uncorrectable or written as poison
    output logic [ WAYS-1:0]                 match_o
);

  logic [WAYS-1:0] poison;

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    lgn_secded_dec #(
        .DATA_W (TAG_DATA_W),
        .CHECK_W(TAG_CHECK_W)
    ) u_dec (
        .code_i  (row_code_i[way]),
        .data_o  (row_data_o[way]),
        .ce_o    (ce_o[way]),
        .ue_o    (ue_o[way]),
        .poison_o(poison[way])
    );

    // Entry fields: valid at the top, then dirty, owner and tag
    assign bad_o[way] = ue_o[way] || poison[way];
    assign match_o[way] = !bad_o[way] && row_data_o[way][TAG_DATA_W-1]
                        && row_data_o[way][TAG_W-1:0] == tag_i;
  end

endmodule
