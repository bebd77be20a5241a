module hsd_ingress_tag_compare
  import hsd_pkg::*;
  import hsd_ingress_pkg::*;
(
    input ap_tag_t                  i_tag,
    input ap_tag_t                  i_head,
    input logic    [PPDU_NUM_W-1:0] i_current,

    // order of the tag against the data head
    output logic o_below,
    output logic o_equal,
    output logic o_below_in_ppdu,

    // ppdu field of the tag against the current ppdu
    output logic o_earlier,
    output logic o_current
);

  logic [PPDU_NUM_W-1:0] head_ahead;
  logic [PPDU_NUM_W-1:0] current_ahead;
  logic ppdu_equal;
  logic ppdu_below;
  logic number_below;
  logic number_equal;
  logic tone_below;
  logic tone_equal;

  // ppdu fields 1 to 7 ahead are later, 8 to 15 ahead earlier
  assign head_ahead = i_tag.ppdu - i_head.ppdu;
  assign current_ahead = i_tag.ppdu - i_current;
  assign ppdu_equal = head_ahead == '0;
  assign ppdu_below = head_ahead[PPDU_NUM_W-1];

  assign number_below = i_tag.symbol < i_head.symbol;
  assign number_equal = i_tag.symbol == i_head.symbol;
  assign tone_below = i_tag.tone < i_head.tone;
  assign tone_equal = i_tag.tone == i_head.tone;

  assign o_below_in_ppdu = ppdu_equal && (number_below || (number_equal && tone_below));
  assign o_below = ppdu_below || o_below_in_ppdu;
  assign o_equal = ppdu_equal && number_equal && tone_equal;

  assign o_earlier = current_ahead[PPDU_NUM_W-1];
  assign o_current = current_ahead == '0;

endmodule
