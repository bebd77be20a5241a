package tb_tree_pkg;
  import hsd_pkg::*;
  import tb_util_pkg::*;

  // a level row as twelve tokens from base on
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

  function automatic bit path_matches(input logic [N_LEVEL-1:0][SYM_W-1:0] path, const ref token_row_t tokens,
                                      input int base);
    bit same;
    same = 1;
    for (int level = 0; level < N_LEVEL; level++) begin
      if (path[level] !== SYM_W'(tokens[base+level])) same = 0;
    end
    return same;
  endfunction

endpackage
