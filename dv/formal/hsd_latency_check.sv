module hsd_latency_check #(
    parameter int LATENCY = hsd_pkg::LATENCY,
    // cycles from a tone's acceptance at the port to i_tone
    parameter int FRONT   = 0,
    parameter int ID_W    = 1
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_tone,
    input logic            i_tone_hold,
    input logic [ID_W-1:0] i_tone_id,
    input logic            i_llr_tvalid,
    input logic            i_llr_tready,
    input logic [ID_W-1:0] i_llr_id
);

  // a tone's place is the number of cycles without an output stall since its acceptance,
  // and its beat is presented while the place is LATENCY
  localparam int PLACES = LATENCY + 1;
  localparam int PLACE_W = $clog2(FRONT + 1);

  logic                         stall;
  logic                         tone;
  logic                         hold_r;
  logic [ PLACES-1:0]           place_valid_r;
  logic [ PLACES-1:0][ID_W-1:0] place_id_r;
  logic [ PLACES-1:0]           place_valid_nxt;
  logic [ PLACES-1:0][ID_W-1:0] place_id_nxt;
  logic [PLACE_W-1:0]           arrival;

  assign stall = i_llr_tvalid && !i_llr_tready;

  // a held tone was placed when it arrived
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_r <= 1'b0;
    else hold_r <= i_tone_hold;
  end

  assign tone = i_tone && !hold_r;

  if (FRONT == 0) begin : g_no_front
    assign arrival = '0;
  end else begin : g_front
    logic [FRONT-1:0] moved_r;

    always_ff @(posedge i_clk) moved_r <= {moved_r[FRONT-2:0], !stall};

    always_comb begin
      arrival = '0;
      for (int cycle = 0; cycle < FRONT; cycle++) arrival += PLACE_W'(moved_r[cycle]);
    end
  end

  always_comb begin
    place_valid_nxt = place_valid_r;
    place_id_nxt = place_id_r;
    if (tone) begin
      place_valid_nxt[arrival] = 1'b1;
      place_id_nxt[arrival] = i_tone_id;
    end
    if (!stall) begin
      place_valid_nxt = {place_valid_nxt[PLACES-2:0], 1'b0};
      place_id_nxt = {place_id_nxt[PLACES-2:0], ID_W'(0)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) place_valid_r <= '0;
    else place_valid_r <= place_valid_nxt;
    place_id_r <= place_id_nxt;
  end

  logic presented_on_time;

  assign presented_on_time = i_llr_tvalid == place_valid_r[LATENCY] &&
      (!i_llr_tvalid || i_llr_id == place_id_r[LATENCY]);

`ifndef FORMAL
  a_latency_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_llr_tvalid == place_valid_r[LATENCY]);
  a_latency_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_llr_tvalid |-> i_llr_id == place_id_r[LATENCY]);
`endif

  // one-expression form
  assert property (@(posedge i_clk) !i_rst_n || presented_on_time);

endmodule
