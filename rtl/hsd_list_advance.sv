module hsd_list_advance
  import hsd_pkg::*;
  import hsd_kbest_pkg::*;
(
    input  list_state_t               i_state,
    input  logic           [PD_W-1:0] i_r2x8,
    input  level_apriori_t            i_apriori,
    output child_t                    o_head,
    output pick_e                     o_front,
    output list_state_t               o_state
);

  function automatic merge_ray_t ray_advance(input merge_ray_t ray, input logic increasing, input logic [PD_W-1:0] r2x8,
                                             input level_apriori_t setup);
    merge_ray_t stepped;
    logic signed [SYM_W-1:0] symbol_after;
    logic signed [SYM_W-1:0] symbol_beyond;
    symbol_after = increasing ? ray.symbol + SYM_W'(2) : ray.symbol - SYM_W'(2);
    symbol_beyond = increasing ? ray.symbol + SYM_W'(4) : ray.symbol - SYM_W'(4);
    stepped.metric = ray.infinite ? PM_SAT : metric_add(ray.metric, (PM_W + 2)'(ray.gap));
    stepped.infinite = ray.delta_next == PD_SAT;
    stepped.gap = $signed({(GAP_W - PD_W)'(0), ray.delta_next}) + flip_change(ray.flip_next, setup);
    stepped.delta_next = delta_add(ray.delta_next, r2x8);
    stepped.flip_next = flip_of(symbol_beyond, increasing, setup.bits);
    stepped.symbol = symbol_after;
    stepped.count = ray.count - 1'b1;
    return stepped;
  endfunction

  // front choice on the registered metrics alone
  child_t nearest;
  ray_t   toward_front;
  ray_t   away_front;
  pick_e  front;
  child_t emitted;

  assign nearest = i_state.nearest;
  assign toward_front = '{
          metric: i_state.toward.metric,
          delta: '0,
          symbol: i_state.toward.symbol,
          count: i_state.toward.count
      };
  assign away_front = '{
          metric: i_state.away.metric,
          delta: '0,
          symbol: i_state.away.symbol,
          count: i_state.away.count
      };
  assign front = front_pick(nearest, toward_front, away_front);

  always_comb begin
    case (front)
      PICK_NEAR: emitted = nearest;
      PICK_TOWARD: emitted = '{valid: 1'b1, metric: i_state.toward.metric, symbol: i_state.toward.symbol};
      PICK_AWAY: emitted = '{valid: 1'b1, metric: i_state.away.metric, symbol: i_state.away.symbol};
      default: emitted = '{valid: 1'b0, metric: i_state.away.metric, symbol: i_state.away.symbol};
    endcase
    emitted.valid = emitted.valid && i_state.next.valid;
  end

  // the rays step beside the choice, which only selects
  merge_ray_t toward_stepped;
  merge_ray_t away_stepped;

  assign toward_stepped = ray_advance(i_state.toward, i_state.up, i_r2x8, i_apriori);
  assign away_stepped   = ray_advance(i_state.away, !i_state.up, i_r2x8, i_apriori);

  always_comb begin
    o_state = i_state;
    o_state.head = i_state.next;
    o_state.next = emitted;
    if (front == PICK_NEAR) o_state.nearest.valid = 1'b0;
    if (front == PICK_TOWARD) o_state.toward = toward_stepped;
    if (front == PICK_AWAY) o_state.away = away_stepped;
  end

  assign o_head  = i_state.head;
  assign o_front = front;

`ifndef SYNTHESIS
  logic plain;
  logic rays_forward;

  assign plain = apriori_plain(i_apriori);

  // without a priori weights a ray never steps back
  assign rays_forward = !plain || ((i_state.toward.count == '0 || toward_stepped.metric >= i_state.toward.metric) &&
                                   (i_state.away.count == '0 || away_stepped.metric >= i_state.away.metric));

`ifdef FORMAL
  always_comb assert (rays_forward);
`else
  // an unknown state is an empty pipeline slot
  always_comb assert final ($isunknown(i_state) || $isunknown(i_apriori) || rays_forward);
`endif
`endif

endmodule
