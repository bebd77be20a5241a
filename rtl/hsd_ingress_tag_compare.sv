module hsd_ingress_tag_compare
  import hsd_pkg::*;
  import hsd_ingress_pkg::*;
(
    input ap_tag_t i_tag,

    // fields of the open symbol's start beat, and the next tone
    input logic [PPDU_NUM_W-1:0] i_symbol_ppdu,
    input logic [  SYMCNT_W-1:0] i_symbol_number,
    input logic [    TONE_W-1:0] i_tone,

    // fields at the data port
    input logic [PPDU_NUM_W-1:0] i_port_ppdu,
    input logic [  SYMCNT_W-1:0] i_port_number,

    // order of the tag against every target, indexed by ap_target_e
    output logic [AP_TARGETS-1:0] o_at_or_above,
    output logic [AP_CARRIED-1:0] o_equal,
    output logic [AP_TARGETS-1:0] o_below_in_ppdu,

    // ppdu field of the tag earlier than the current ppdu, that of the open symbol
    output logic o_earlier
);

  typedef struct packed {
    logic above;
    logic equal;
  } order_t;

  logic [PPDU_NUM_W-1:0] symbol_ahead;
  logic [PPDU_NUM_W-1:0] port_ahead;
  order_t symbol_ppdu;
  order_t port_ppdu;
  order_t symbol_number;
  order_t port_number;
  logic tone_at_or_above;
  logic tone_equal;
  logic tone_after_at_or_above;
  logic tone_zero;

  function automatic logic at_or_above(input order_t ppdu, input order_t number, input logic tone);
    return ppdu.above || (ppdu.equal && (number.above || (number.equal && tone)));
  endfunction

  function automatic logic below_in_ppdu(input logic ppdu_equal, input order_t number, input logic tone);
    return ppdu_equal && !(number.above || (number.equal && tone));
  endfunction

  // ppdu fields 1 to 7 ahead are later, 8 to 15 ahead earlier
  assign symbol_ahead = i_tag.ppdu - i_symbol_ppdu;
  assign port_ahead = i_tag.ppdu - i_port_ppdu;
  assign symbol_ppdu = '{above: symbol_ahead != '0 && !symbol_ahead[PPDU_NUM_W-1], equal: symbol_ahead == '0};
  assign port_ppdu = '{above: port_ahead != '0 && !port_ahead[PPDU_NUM_W-1], equal: port_ahead == '0};

  // field compares, each straight from the tag and one register or port field
  assign symbol_number = '{above: i_tag.symbol > i_symbol_number, equal: i_tag.symbol == i_symbol_number};
  assign port_number = '{above: i_tag.symbol > i_port_number, equal: i_tag.symbol == i_port_number};
  assign tone_at_or_above = i_tag.tone >= i_tone;
  assign tone_equal = i_tag.tone == i_tone;
  assign tone_after_at_or_above = i_tag.tone > i_tone;
  assign tone_zero = i_tag.tone == '0;

  always_comb begin
    o_at_or_above[AT_TONE] = at_or_above(symbol_ppdu, symbol_number, tone_at_or_above);
    o_at_or_above[AT_START] = at_or_above(port_ppdu, port_number, 1'b1);
    o_at_or_above[AT_TONE_AFTER] = at_or_above(symbol_ppdu, symbol_number, tone_after_at_or_above);
    o_at_or_above[AT_START_AFTER] = at_or_above(port_ppdu, port_number, !tone_zero);

    o_equal[int'(AT_TONE)] = symbol_ppdu.equal && symbol_number.equal && tone_equal;
    o_equal[int'(AT_START)] = port_ppdu.equal && port_number.equal && tone_zero;

    o_below_in_ppdu[AT_TONE] = below_in_ppdu(symbol_ppdu.equal, symbol_number, tone_at_or_above);
    o_below_in_ppdu[AT_START] = below_in_ppdu(port_ppdu.equal, port_number, 1'b1);
    o_below_in_ppdu[AT_TONE_AFTER] = below_in_ppdu(symbol_ppdu.equal, symbol_number, tone_after_at_or_above);
    o_below_in_ppdu[AT_START_AFTER] = below_in_ppdu(port_ppdu.equal, port_number, !tone_zero);
  end

  assign o_earlier = symbol_ahead[PPDU_NUM_W-1];

endmodule
