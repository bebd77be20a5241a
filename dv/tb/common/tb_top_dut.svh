// verilog_syntax: parse-as-module-body
// the including module imports hsd_pkg and declares clk

logic rst_n;
logic ch_tvalid;
logic ch_tready;
logic [CH_TDATA_W-1:0] ch_tdata;
logic [CH_TUSER_W-1:0] ch_tuser;
logic ch_tlast;
logic data_tvalid;
logic data_tready;
logic [DATA_TDATA_W-1:0] data_tdata;
logic [DATA_TUSER_W-1:0] data_tuser;
logic data_tlast;
logic ap_tvalid;
logic ap_tready;
logic [AP_TDATA_W-1:0] ap_tdata;
logic [AP_TKEEP_W-1:0] ap_tkeep;
logic [AP_TUSER_W-1:0] ap_tuser;
logic ap_tlast;
logic llr_tvalid;
logic llr_tready;
logic [LLR_TDATA_W-1:0] llr_tdata;
logic [LLR_TKEEP_W-1:0] llr_tkeep;
logic [LLR_TUSER_W-1:0] llr_tuser;
logic llr_tlast;
logic psel;
logic penable;
logic pwrite;
logic [APB_ADDR_W-1:0] paddr;
logic [APB_DATA_W-1:0] pwdata;
logic [APB_DATA_W/8-1:0] pstrb;
logic [2:0] pprot;
logic [APB_DATA_W-1:0] prdata;
logic pready;
logic pslverr;
logic irq;

// stream inputs that must not reach the stream handshake outputs within a cycle
`define TB_STREAM_INPUTS {ch_tvalid, ch_tuser, ch_tlast, data_tvalid, data_tuser, data_tlast, ap_tvalid, ap_tuser, \
    ap_tlast, llr_tready}
`define TB_STREAM_HANDSHAKES {ch_tready, data_tready, ap_tready, llr_tvalid}

// the a priori port stays idle unless the including testbench drives it
initial begin
  ap_tvalid = 1'b0;
  ap_tdata  = '0;
  ap_tkeep  = '0;
  ap_tuser  = '0;
  ap_tlast  = 1'b0;
end

hsd_top dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_ch_tvalid(ch_tvalid),
    .o_ch_tready(ch_tready),
    .i_ch_tdata(ch_tdata),
    .i_ch_tuser(ch_tuser),
    .i_ch_tlast(ch_tlast),
    .i_data_tvalid(data_tvalid),
    .o_data_tready(data_tready),
    .i_data_tdata(data_tdata),
    .i_data_tuser(data_tuser),
    .i_data_tlast(data_tlast),
    .i_ap_tvalid(ap_tvalid),
    .o_ap_tready(ap_tready),
    .i_ap_tdata(ap_tdata),
    .i_ap_tkeep(ap_tkeep),
    .i_ap_tuser(ap_tuser),
    .i_ap_tlast(ap_tlast),
    .o_llr_tvalid(llr_tvalid),
    .i_llr_tready(llr_tready),
    .o_llr_tdata(llr_tdata),
    .o_llr_tkeep(llr_tkeep),
    .o_llr_tuser(llr_tuser),
    .o_llr_tlast(llr_tlast),
    .i_psel(psel),
    .i_penable(penable),
    .i_pwrite(pwrite),
    .i_paddr(paddr),
    .i_pwdata(pwdata),
    .i_pstrb(pstrb),
    .i_pprot(pprot),
    .o_prdata(prdata),
    .o_pready(pready),
    .o_pslverr(pslverr),
    .o_irq(irq)
);
