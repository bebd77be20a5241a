bind hsd_enum hsd_enum_check #(
    .K_BEST (K_BEST),
    .PAM_MAX(PAM_MAX)
) u_order_check (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .o_valid  (o_valid),
    .o_lists  (o_lists),
    .o_r2x8   (o_r2x8),
    .o_apriori(o_apriori),
    .i_track  ('0)
);
