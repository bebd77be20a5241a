module hsd_list_advance
  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
(
    input  list_state_t            i_state,
    input  logic        [PD_W-1:0] i_r2x8,
    output child_t                 o_head,
    output list_state_t            o_state
);

  localparam logic signed [SYM_W-1:0] SYM_STEP = SYM_W'(2);

  function automatic logic [PD_W-1:0] add_usat(input logic [PD_W-1:0] a, input logic [PD_W-1:0] b);
    logic [PD_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[PD_W] ? PD_SAT : sum[PD_W-1:0];
  endfunction

  function automatic ray_t ray_step(input ray_t ray, input logic [PD_W-1:0] r2x8, input logic increasing);
    ray_t stepped;
    stepped.distance = add_usat(ray.distance, ray.delta);
    stepped.delta    = add_usat(ray.delta, r2x8);
    stepped.symbol   = increasing ? ray.symbol + SYM_STEP : ray.symbol - SYM_STEP;
    stepped.count    = ray.count - 1'b1;
    return stepped;
  endfunction

  logic toward_ok;
  logic away_ok;
  logic take_toward;
  logic take_away;
  ray_t toward_stepped;
  ray_t away_stepped;

  assign o_head = i_state.head;

  // ray fronts, toward wins a tie
  assign toward_ok = i_state.toward.count != '0;
  assign away_ok = i_state.away.count != '0;
  assign take_toward = toward_ok && (!away_ok || i_state.toward.distance <= i_state.away.distance);
  assign take_away = away_ok && !take_toward;

  assign toward_stepped = ray_step(i_state.toward, i_r2x8, i_state.up);
  assign away_stepped = ray_step(i_state.away, i_r2x8, !i_state.up);

  always_comb begin
    o_state.index = i_state.index;
    o_state.up = i_state.up;
    o_state.head = i_state.next;
    o_state.next.valid = i_state.next.valid && (toward_ok || away_ok);
    o_state.next.distance = take_toward ? i_state.toward.distance : i_state.away.distance;
    o_state.next.symbol = take_toward ? i_state.toward.symbol : i_state.away.symbol;
    o_state.toward = take_toward ? toward_stepped : i_state.toward;
    o_state.away = take_away ? away_stepped : i_state.away;
  end

`ifndef SYNTHESIS
  logic rays_forward;

  // a ray never steps back
  assign rays_forward = (!toward_ok || toward_stepped.distance >= i_state.toward.distance) &&
      (!away_ok || away_stepped.distance >= i_state.away.distance);

`ifdef FORMAL
  always_comb assert (rays_forward);
`else
  // an unknown state is an empty pipeline slot
  always_comb assert final ($isunknown(i_state) || rays_forward);
`endif
`endif

endmodule
