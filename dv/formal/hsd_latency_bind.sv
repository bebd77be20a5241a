// a job that reaches the ingress boundary left the data slice INGRESS_DEPTH - 1 cycles before, unless the boundary held it
bind hsd_top hsd_latency_check #(
    .LATENCY(hsd_pkg::LATENCY),
    .FRONT  (hsd_pkg::INGRESS_DEPTH),
    .ID_W   (1)
) u_latency_check (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_tone      (job_valid),
    .i_tone_hold (freeze_ingress),
    .i_tone_id   (1'b0),
    .i_llr_tvalid(o_llr_tvalid),
    .i_llr_tready(i_llr_tready),
    .i_llr_id    (1'b0)
);
