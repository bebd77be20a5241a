bind hsd_chstore hsd_chstore_check #(
    .TONE_COUNT(TONE_COUNT)
) u_record_check (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_claim        (i_claim),
    .o_claim_bank   (o_claim_bank),
    .o_bank_live    (o_bank_live),
    .o_pairs_written(o_pairs_written),
    .i_write_valid  (i_write_valid),
    .i_write_bank   (i_write_bank),
    .i_write_tone   (i_write_tone),
    .i_write_record (i_write_record),
    .i_read_enable  (i_read_enable),
    .i_read_bank    (i_read_bank),
    .i_read_pair    (i_read_pair),
    .i_result_take  (i_result_take),
    .i_result_odd   (i_result_odd),
    .i_freeze       (i_freeze),
    .o_record       (o_record)
);
