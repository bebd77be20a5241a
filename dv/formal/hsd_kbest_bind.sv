bind hsd_kbest hsd_kbest_check #(
    .LEVEL (LEVEL),
    .K_BEST(K_BEST)
) u_selection_check (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_freeze   (i_freeze),
    .i_valid    (i_valid),
    .i_lists    (i_lists),
    .i_paths    (i_paths),
    .i_r2x8     (i_r2x8),
    .i_apriori  (i_apriori),
    .o_valid    (o_valid),
    .o_survivors(o_survivors),
    .o_sorted   ()
);
