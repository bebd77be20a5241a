package hsd_kbest_pkg;

  import hsd_pkg::*;

  typedef logic [N_LEVEL-1:0][SYM_W-1:0] path_t;

  // step from one ray front to the next: the euclidean increment plus the change of penalty
  localparam int GAP_W = WEIGHT_W + 2;

  // a child together with the rank of the list it came from
  typedef struct packed {
    logic [KIDX_W-1:0] index;
    child_t            child;
  } pick_t;

  // penalty change of one ray step: +w or -w of the label bit that flips
  typedef struct packed {
    logic                             raise;
    logic [$clog2(BITS_AXIS_MAX)-1:0] bit_index;
  } flip_t;

  // A ray in the merge keeps the gap to its next front and the euclidean increment and
  // penalty change of the step after that, so a step adds once per value.
  typedef struct packed {
    logic [PM_W-1:0] metric;
    logic infinite;
    logic signed [GAP_W-1:0] gap;
    logic [PD_W-1:0] delta_next;
    flip_t flip_next;
    logic signed [SYM_W-1:0] symbol;
    logic [KIDX_W-1:0] count;
  } merge_ray_t;

  // merge state of one list: the head, the child after it, the pending nearest symbol
  // and the two rays holding every child past those
  typedef struct packed {
    logic [KIDX_W-1:0] index;
    logic              up;
    child_t            head;
    child_t            next;
    child_t            nearest;
    merge_ray_t        toward;
    merge_ray_t        away;
  } list_state_t;

  typedef logic [PM_W+KIDX_W:0] key_t;

  // merge order: valid before invalid, then metric, then list rank
  function automatic key_t order_key(input logic valid, input logic [PM_W-1:0] metric, input logic [KIDX_W-1:0] index);
    return {!valid, valid ? metric : '0, index};
  endfunction

  // The pam index of an odd symbol is its bits n:1 with bit n-1 inverted. Stepping up flips the
  // label bit at the trailing ones of the index, stepping down the one at its trailing zeros, and
  // the flipped bit takes index bit j+1 (inverted going up).
  function automatic flip_t flip_of(input logic signed [SYM_W-1:0] symbol, input logic increasing,
                                    input logic [2:0] bits);
    logic [BITS_AXIS_MAX:0] index;
    logic found;
    int position;
    flip_t flip;
    index = '0;
    for (int j = 0; j < BITS_AXIS_MAX; j++) begin
      if (j < int'(bits)) index[j] = symbol[j+1] ^ (j == int'(bits) - 1);
    end
    found = 1'b0;
    position = 0;
    for (int j = 0; j < BITS_AXIS_MAX; j++) begin
      if (!found && index[j] != increasing) begin
        found = 1'b1;
        position = j;
      end
    end
    flip.raise = 1'b0;
    flip.bit_index = '0;
    for (int j = 0; j < BITS_AXIS_MAX; j++) begin
      if (j == position) flip.raise = index[j+1] ^ increasing;
      if (j == position) flip.bit_index = $clog2(BITS_AXIS_MAX)'(int'(bits) - 1 - j);
    end
    return flip;
  endfunction

  // signed penalty change of a flip under the level's weights and hard bits
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic signed [GAP_W-1:0] flip_change(input flip_t flip, input level_apriori_t setup);
    logic [WEIGHT_W-1:0] weight;
    logic hard;
    weight = '0;
    hard   = 1'b0;
    for (int k = 0; k < BITS_AXIS_MAX; k++) begin
      if (flip.bit_index == $clog2(BITS_AXIS_MAX)'(k)) begin
        weight = setup.weight[k];
        hard   = setup.hard[k];
      end
    end
    return (flip.raise != hard) ? $signed({2'b00, weight}) : -$signed({2'b00, weight});
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // a level without a priori weight, whose lists are sorted
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic apriori_plain(input level_apriori_t setup);
    return setup.weight == '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [PD_W-1:0] delta_add(input logic [PD_W-1:0] delta, input logic [PD_W-1:0] r2x8);
    logic [PD_W:0] sum;
    sum = {1'b0, delta} + {1'b0, r2x8};
    return sum[PD_W] ? PD_SAT : sum[PD_W-1:0];
  endfunction

  // ray of a child list in merge form
  function automatic merge_ray_t merge_ray(input ray_t ray, input logic increasing, input logic [PD_W-1:0] r2x8,
                                           input level_apriori_t setup);
    merge_ray_t merged;
    logic signed [SYM_W-1:0] symbol_after;
    symbol_after = increasing ? ray.symbol + SYM_W'(2) : ray.symbol - SYM_W'(2);
    merged.metric = ray.metric;
    merged.infinite = ray.delta == PD_SAT;
    merged.gap = $signed({(GAP_W - PD_W)'(0), ray.delta}) +
        flip_change(flip_of(ray.symbol, increasing, setup.bits), setup);
    merged.delta_next = delta_add(ray.delta, r2x8);
    merged.flip_next = flip_of(symbol_after, increasing, setup.bits);
    merged.symbol = ray.symbol;
    merged.count = ray.count;
    return merged;
  endfunction

  // merge state of a list from the enumerator; nothing of an invalid list is read
  function automatic list_state_t list_entry(input child_list_t list, input logic [KIDX_W-1:0] index,
                                             input logic [PD_W-1:0] r2x8, input level_apriori_t setup);
    list_state_t state;
    state.index = index;
    state.up = list.up;
    state.head = list.head;
    state.head.valid = list.valid;
    state.next = list.next;
    state.next.valid = list.valid && list.next.valid;
    state.nearest = list.nearest;
    state.nearest.valid = list.valid && list.nearest.valid;
    state.toward = merge_ray(list.toward, list.up, r2x8, setup);
    state.away = merge_ray(list.away, !list.up, r2x8, setup);
    if (!list.valid) begin
      state.toward.count = '0;
      state.away.count   = '0;
    end
    return state;
  endfunction

endpackage
