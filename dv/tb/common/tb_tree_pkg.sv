package tb_tree_pkg;
  import hsd_pkg::*;
  import tb_util_pkg::*;

  localparam int ROW_TOKENS = 12;
  localparam int APRIORI_ROW_TOKENS = ROW_TOKENS + BITS_AXIS_MAX + 1;
  localparam int APRIORI_TOKENS = 2 + BITS_AXIS_MAX;

  // a level row as twelve tokens from base on, without a priori information
  function automatic level_row_t row_from_tokens(const ref token_row_t tokens, input int base);
    level_row_t row;
    row = '0;
    row.cfg.bits = 3'(tokens[base]);
    row.cfg.stream = 2'(tokens[base+1]);
    row.z = Z_W'(tokens[base+2]);
    row.r_diag = REFF_W'(tokens[base+3]);
    for (int column = 0; column < N_STREAM - 1; column++) begin
      row.r_off[column].re = REFF_W'(tokens[base+4+2*column]);
      row.r_off[column].im = REFF_W'(tokens[base+5+2*column]);
    end
    row.inv_r.exponent = INVR_EXP_W'(tokens[base+10]);
    row.inv_r.mantissa = RECIP_MANT_W'(tokens[base+11]);
    return row;
  endfunction

  // the same twelve tokens, then the a priori byte of every bit and the product
  function automatic level_row_t apriori_row_from_tokens(const ref token_row_t tokens, input int base);
    level_row_t row;
    row = row_from_tokens(tokens, base);
    for (int k = 0; k < BITS_AXIS_MAX; k++) row.ap_llr[k] = LLR_W'(tokens[base+ROW_TOKENS+k]);
    row.ap_product = AP_PRODUCT_W'(tokens[base+ROW_TOKENS+BITS_AXIS_MAX]);
    return row;
  endfunction

  // a level's a priori setup: bits, hard bits, then one weight per bit
  function automatic level_apriori_t apriori_from_tokens(const ref token_row_t tokens, input int base);
    level_apriori_t setup;
    setup.bits = 3'(tokens[base]);
    setup.hard = BITS_AXIS_MAX'(tokens[base+1]);
    for (int k = 0; k < BITS_AXIS_MAX; k++) setup.weight[k] = WEIGHT_W'(tokens[base+2+k]);
    return setup;
  endfunction

  function automatic bit path_matches(input logic [N_LEVEL-1:0][SYM_W-1:0] path, const ref token_row_t tokens,
                                      input int base);
    bit same;
    same = 1;
    for (int level = 0; level < N_LEVEL; level++) begin
      if (path[level] !== SYM_W'(tokens[base+level])) same = 0;
    end
    return same;
  endfunction

  // a survivor against its tokens (valid, metric, path), empty when it matches
  function automatic string survivor_mismatch(input survivor_t survivor, const ref token_row_t tokens, input int base);
    bit valid;
    valid = tokens[base] != 0;
    if (survivor.valid !== valid) return $sformatf("valid %0d, expected %0d", survivor.valid, valid);
    if (!valid) return "";
    if (survivor.pd !== PM_W'(tokens[base+1]))
      return $sformatf("metric %0d, expected %0d", survivor.pd, tokens[base+1]);
    if (!path_matches(survivor.path, tokens, base + 2)) return "path";
    return "";
  endfunction

endpackage
