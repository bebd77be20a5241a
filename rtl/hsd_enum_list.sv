module hsd_enum_list
  import hsd_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int K_BEST   = hsd_pkg::K_BEST,
    parameter int PAM_MAX  = hsd_pkg::PAM_MAX,
    // verilator lint_on VARHIDDEN
    parameter int PAD      = 1,
    parameter int ST_ENTRY = 9,
    parameter int STAGES   = 9,
    parameter int A_LOW_W  = 11,
    parameter int A_HIGH_W = PD_W / 2 + 1 - A_LOW_W
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_freeze,
    input  logic           [        ENUM_DEPTH:0] valid_tap,
    input  level_row_t                            row_tap           [ENUM_DEPTH+1],
    input  survivor_t      [          K_BEST-1:0] parents_tap       [ENUM_DEPTH+1],
    input  logic           [      2*A_HIGH_W-1:0] sq_square_high_r  [      K_BEST],
    input  logic           [A_HIGH_W+A_LOW_W-1:0] sq_square_middle_r[      K_BEST],
    input  logic           [       2*A_LOW_W-1:0] sq_square_low_r   [      K_BEST],
    input  logic           [ PD_W/2+A_HIGH_W-1:0] sq_cross_high_r   [      K_BEST],
    input  logic           [  PD_W/2+A_LOW_W-1:0] sq_cross_low_r    [      K_BEST],
    input  logic           [          K_BEST-1:0] sq_up_r,
    input  logic           [          KIDX_W-1:0] sq_toward_count_r [      K_BEST],
    input  logic           [          KIDX_W-1:0] sq_away_count_r   [      K_BEST],
    input  logic signed    [           SYM_W-1:0] sq_symbol_r       [      K_BEST],
    input  logic           [          K_BEST-1:0] sq_clamp_r,
    input  logic           [            PD_W-1:0] sq_r2_r,
    input  logic                                  sq_large_r,
    output child_list_t    [          K_BEST-1:0] o_lists,
    output level_apriori_t                        o_apriori,
    output logic           [            PD_W-1:0] o_r2x8
);

  localparam int BITS_MAX = $clog2(PAM_MAX);
  localparam int BITS = BITS_AXIS_MAX;

  // widths
  localparam int HALF_W = PD_W / 2;
  localparam int CLAMP_W = HALF_W + 1;
  localparam int SQ_W = 2 * CLAMP_W;
  localparam int CROSS_W = HALF_W + CLAMP_W;
  localparam int WIDE_W = PD_W + 5;
  localparam int METRIC_W = PM_W + 2;
  localparam int PAIR_W = WEIGHT_W + 1;
  localparam int QUAD_W = WEIGHT_W + 2;

  localparam logic signed [WIDE_W-1:0] WIDE_SAT = WIDE_W'(PD_SAT);
  localparam logic signed [METRIC_W-1:0] METRIC_SAT = METRIC_W'(PM_SAT);

  // stage numbers, the penalty and weight stages run beside the distance stages
  localparam int ST_FOLD = ST_ENTRY + 1;
  localparam int ST_PART = ST_FOLD + 1;
  localparam int ST_SUM = ST_PART + 1;
  localparam int ST_CLIP = ST_SUM + 1;
  localparam int ST_FRONT = ST_CLIP + 1;
  localparam int ST_FIRST = ST_FRONT + 1;
  localparam int ST_SECOND = ST_FIRST + 1;
  localparam int ST_MAGNITUDE = ST_ENTRY - 1;
  localparam int ST_WEIGHT = ST_ENTRY;

  if (ST_SECOND != ST_ENTRY + STAGES || PAD + ST_SECOND != ENUM_DEPTH) begin : g_bad_stages
    $error("hsd_enum_list: stage count differs from the enumerator's");
  end

  localparam int COPIES = (K_BEST >= 4) ? 4 : 1;
  localparam int PARENTS_PER_COPY = (K_BEST + COPIES - 1) / COPIES;

  typedef logic [BITS-1:0][WEIGHT_W-1:0] weights_t;

  // one step of a ray: the bit whose label flips and whether the penalty rises
  typedef struct packed {
    logic [BITS-1:0] flip;
    logic            rise;
  } step_t;

  // per parent fields carried from the slice to the front metrics
  typedef struct packed {
    logic                    up;
    logic [KIDX_W-1:0]       toward_count;
    logic [KIDX_W-1:0]       away_count;
    logic signed [SYM_W-1:0] symbol;
  } carry_t;

  // a list between its emissions
  typedef struct packed {
    logic        up;
    child_t      nearest;
    ray_t        toward;
    ray_t        away;
    step_t [1:0] toward_step;
    step_t [1:0] away_step;
  } emit_t;

  function automatic logic [PD_W-1:0] usat_wide(input logic signed [WIDE_W-1:0] value);
    if (value < 0) return '0;
    if (value > WIDE_SAT) return PD_SAT;
    return value[PD_W-1:0];
  endfunction

  function automatic logic [PM_W-1:0] usat_metric(input logic signed [METRIC_W-1:0] value);
    if (value < 0) return '0;
    if (value > METRIC_SAT) return PM_SAT;
    return value[PM_W-1:0];
  endfunction

  function automatic logic [2:0] axis_bits(input logic [2:0] bits);
    return (bits > 3'(BITS_MAX)) ? 3'(BITS_MAX) : bits;
  endfunction

  function automatic logic signed [SYM_W:0] top_symbol(input logic [2:0] bits);
    return (SYM_W + 1)'((1 << axis_bits(bits)) - 1);
  endfunction

  function automatic logic [BITS-1:0] low_bits(input logic [2:0] bits);
    return BITS'((1 << bits) - 1);
  endfunction

  // bits b_k of the gray label of a symbol, b_0 the msb of the label
  function automatic logic [BITS-1:0] label_of(input logic signed [SYM_W-1:0] symbol, input logic [2:0] bits);
    logic [BITS-1:0] index;
    logic [BITS-1:0] gray;
    logic [BITS-1:0] label;
    index = pam_index(symbol, bits);
    gray  = index ^ (index >> 1);
    label = '0;
    for (int k = 0; k < BITS; k++) begin
      if (k < int'(bits)) label[k] = gray[int'(bits)-1-k];
    end
    return label;
  endfunction

  function automatic logic [BITS-1:0] mask_of(input logic signed [SYM_W-1:0] symbol, input logic [2:0] bits,
                                              input logic [BITS-1:0] hard);
    return symbol_inside(symbol, bits) ? (label_of(symbol, bits) ^ hard) & low_bits(bits) : '0;
  endfunction

  function automatic step_t step_of(input logic signed [SYM_W-1:0] from, input logic signed [SYM_W-1:0] to,
                                    input logic [2:0] bits, input logic [BITS-1:0] hard);
    step_t step;
    logic [BITS-1:0] after;
    after = label_of(to, bits);
    step.flip = label_of(from, bits) ^ after;
    step.rise = |(step.flip & (after ^ hard));
    return step;
  endfunction

  // a ray moves to its next symbol, the penalty changes by the weight of the one flipped bit
  function automatic ray_t advance(input ray_t ray, input logic increasing, input step_t step, input weights_t weight,
                                   input logic [PD_W-1:0] r2x8);
    ray_t moved;
    logic [WEIGHT_W-1:0] change;
    logic signed [PM_W+1:0] term;
    logic [PD_W:0] delta_sum;
    change = '0;
    for (int k = 0; k < BITS; k++) change |= step.flip[k] ? weight[k] : '0;
    term = (PM_W + 2)'(ray.delta) + (step.rise ? (PM_W + 2)'(change) : -(PM_W + 2)'(change));
    moved.metric = (ray.delta == PD_SAT) ? PM_SAT : metric_add(ray.metric, term);
    delta_sum = {1'b0, ray.delta} + {1'b0, r2x8};
    moved.delta = delta_sum[PD_W] ? PD_SAT : delta_sum[PD_W-1:0];
    moved.symbol = increasing ? ray.symbol + SYM_W'(2) : ray.symbol - SYM_W'(2);
    moved.count = ray.count - 1'b1;
    return moved;
  endfunction

  // one emission: the least front leaves the list and its ray steps
  function automatic void emit(input emit_t list, input weights_t weight, input logic [PD_W-1:0] r2x8,
                               output child_t child, output emit_t after);
    ray_t  toward_moved;
    ray_t  away_moved;
    pick_e pick;
    pick = front_pick(list.nearest, list.toward, list.away);
    toward_moved = advance(list.toward, list.up, list.toward_step[0], weight, r2x8);
    away_moved = advance(list.away, !list.up, list.away_step[0], weight, r2x8);
    after = list;
    child = '{valid: 1'b0, metric: list.nearest.metric, symbol: list.nearest.symbol};
    case (pick)
      PICK_NEAR: begin
        child.valid = 1'b1;
        after.nearest.valid = 1'b0;
      end
      PICK_TOWARD: begin
        child = '{valid: 1'b1, metric: list.toward.metric, symbol: list.toward.symbol};
        after.toward = toward_moved;
        after.toward_step[0] = list.toward_step[1];
      end
      PICK_AWAY: begin
        child = '{valid: 1'b1, metric: list.away.metric, symbol: list.away.symbol};
        after.away = away_moved;
        after.away_step[0] = list.away_step[1];
      end
      default: ;
    endcase
  endfunction

  // a priori magnitudes and hard bits, the byte -128 reads as -127
  logic [BITS-1:0][6:0] magnitude_q_r;
  logic [BITS-1:0]      magnitude_hard_r;
  logic [     2:0]      magnitude_bits_r;

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      logic [2:0] bits;
      bits = axis_bits(row_tap[PAD+ST_MAGNITUDE-1].cfg.bits);
      magnitude_bits_r <= bits;
      for (int k = 0; k < BITS; k++) begin
        logic signed [LLR_W-1:0] byte_value;
        logic [LLR_W-1:0] size;
        byte_value = row_tap[PAD+ST_MAGNITUDE-1].ap_llr[k];
        size = byte_value[LLR_W-1] ? -byte_value : byte_value;
        if (k >= int'(bits)) begin
          magnitude_q_r[k] <= '0;
          magnitude_hard_r[k] <= 1'b0;
        end else begin
          magnitude_q_r[k] <= (size > LLR_W'(AP_MAG_MAX)) ? 7'(AP_MAG_MAX) : size[6:0];
          magnitude_hard_r[k] <= byte_value[LLR_W-1];
        end
      end
    end
  end

  // the level's setup, w_k = q_k * P * 256, carried to the output beside the lists
  level_apriori_t setup_r[ST_WEIGHT:ST_SECOND];

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      setup_r[ST_WEIGHT].bits <= magnitude_bits_r;
      setup_r[ST_WEIGHT].hard <= magnitude_hard_r;
      for (int k = 0; k < BITS; k++) begin
        setup_r[ST_WEIGHT].weight[k] <= {
          (WEIGHT_W - WEIGHT_SHIFT)'(magnitude_q_r[k]) * (WEIGHT_W - WEIGHT_SHIFT)'(row_tap[PAD+ST_WEIGHT-1].ap_product),
          WEIGHT_SHIFT'(0)
        };
      end
      for (int stage = ST_WEIGHT + 1; stage <= ST_SECOND; stage++) setup_r[stage] <= setup_r[stage-1];
    end
  end

  // a^2 and R * a from their parts, 4R^2 and 12R^2
  logic        [   SQ_W-1:0] fold_square_nxt[           K_BEST];
  logic        [CROSS_W-1:0] fold_cross_nxt [           K_BEST];
  logic        [   SQ_W-1:0] fold_square_r  [           K_BEST];
  logic        [CROSS_W-1:0] fold_cross_r   [           K_BEST];
  carry_t                    fold_carry_r   [           K_BEST];
  logic        [ K_BEST-1:0] fold_clamp_r;
  logic                      fold_large_r;
  logic        [   PD_W-1:0] r2x8_r         [ST_FOLD:ST_SECOND];

  (* dont_touch = "true" *)logic signed [ WIDE_W-1:0] fold_r2x4_r    [           COPIES];
  (* dont_touch = "true" *)logic signed [ WIDE_W-1:0] fold_r2x12_r   [           COPIES];

  always_comb begin
    for (int parent = 0; parent < K_BEST; parent++) begin
      fold_square_nxt[parent] = (SQ_W'(sq_square_high_r[parent]) << (2 * A_LOW_W)) +
          (SQ_W'(sq_square_middle_r[parent]) << (A_LOW_W + 1)) + SQ_W'(sq_square_low_r[parent]);
      fold_cross_nxt[parent] = (CROSS_W'(sq_cross_high_r[parent]) << A_LOW_W) + CROSS_W'(sq_cross_low_r[parent]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      fold_square_r <= fold_square_nxt;
      fold_cross_r  <= fold_cross_nxt;
      for (int parent = 0; parent < K_BEST; parent++) begin
        fold_carry_r[parent] <= '{
            up: sq_up_r[parent],
            toward_count: sq_toward_count_r[parent],
            away_count: sq_away_count_r[parent],
            symbol: sq_symbol_r[parent]
        };
      end
      fold_clamp_r <= sq_clamp_r;
      for (int copy = 0; copy < COPIES; copy++) begin
        fold_r2x4_r[copy]  <= WIDE_W'(sq_r2_r) << 2;
        fold_r2x12_r[copy] <= (WIDE_W'(sq_r2_r) << 3) + (WIDE_W'(sq_r2_r) << 2);
      end
      r2x8_r[ST_FOLD] <= (sq_large_r || sq_r2_r[2*HALF_W-1-:3] != '0) ? PD_SAT : {sq_r2_r[PD_W-4:0], 3'b000};
      for (int stage = ST_FOLD + 1; stage <= ST_SECOND; stage++) r2x8_r[stage] <= r2x8_r[stage-1];
      fold_large_r <= sq_large_r;
    end
  end

  // penalty masks of the nearest symbol and both ray fronts, and the first two steps of each ray
  logic  [BITS-1:0] label_mask_r       [K_BEST] [3];
  step_t [     1:0] label_toward_step_r[K_BEST];
  step_t [     1:0] label_away_step_r  [K_BEST];

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      logic [2:0] bits;
      logic [BITS-1:0] hard;
      bits = setup_r[ST_WEIGHT].bits;
      hard = setup_r[ST_WEIGHT].hard;
      for (int parent = 0; parent < K_BEST; parent++) begin
        logic signed [SYM_W-1:0] symbol;
        logic signed [SYM_W-1:0] step;
        logic signed [SYM_W-1:0] toward[3];
        logic signed [SYM_W-1:0] away[3];
        symbol = sq_symbol_r[parent];
        step   = sq_up_r[parent] ? SYM_W'(2) : -SYM_W'(2);
        for (int point = 0; point < 3; point++) begin
          toward[point] = symbol + SYM_W'(point + 1) * step;
          away[point]   = symbol - SYM_W'(point + 1) * step;
        end
        label_mask_r[parent][0] <= mask_of(symbol, bits, hard);
        label_mask_r[parent][1] <= mask_of(toward[0], bits, hard);
        label_mask_r[parent][2] <= mask_of(away[0], bits, hard);
        label_toward_step_r[parent][0] <= step_of(toward[0], toward[1], bits, hard);
        label_toward_step_r[parent][1] <= step_of(toward[1], toward[2], bits, hard);
        label_away_step_r[parent][0] <= step_of(away[0], away[1], bits, hard);
        label_away_step_r[parent][1] <= step_of(away[1], away[2], bits, hard);
      end
    end
  end

  // penalties: masked weights in pairs, then two sums of their own
  (* dont_touch = "true" *)weights_t              pair_weight_copy_r   [COPIES];

  logic     [PAIR_W-1:0] pair_sum_r           [K_BEST] [3] [3];
  step_t    [       1:0] pair_toward_step_r   [K_BEST];
  step_t    [       1:0] pair_away_step_r     [K_BEST];
  logic     [QUAD_W-1:0] quad_sum_r           [K_BEST] [3];
  logic     [PAIR_W-1:0] quad_rest_r          [K_BEST] [3];
  step_t    [       1:0] quad_toward_step_r   [K_BEST];
  step_t    [       1:0] quad_away_step_r     [K_BEST];
  logic     [APEN_W-1:0] penalty_r            [K_BEST] [3];
  step_t    [       1:0] penalty_toward_step_r[K_BEST];
  step_t    [       1:0] penalty_away_step_r  [K_BEST];

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      for (int copy = 0; copy < COPIES; copy++) pair_weight_copy_r[copy] <= setup_r[ST_WEIGHT].weight;
      for (int parent = 0; parent < K_BEST; parent++) begin
        for (int front = 0; front < 3; front++) begin
          // The pairs cover six label bits. Masks and weights are zero-extended to six first, because
          // a narrower build would otherwise read past its labels.
          logic [5:0]               mask;
          logic [5:0][WEIGHT_W-1:0] weight;
          mask   = 6'(label_mask_r[parent][front]);
          weight = (6 * WEIGHT_W)'(pair_weight_copy_r[parent/PARENTS_PER_COPY]);
          for (int pair = 0; pair < 3; pair++) begin
            logic [WEIGHT_W-1:0] first;
            logic [WEIGHT_W-1:0] second;
            first  = mask[2*pair] ? weight[2*pair] : '0;
            second = mask[2*pair+1] ? weight[2*pair+1] : '0;
            pair_sum_r[parent][front][pair] <= PAIR_W'(first) + PAIR_W'(second);
          end
          quad_sum_r[parent][front]  <= QUAD_W'(pair_sum_r[parent][front][0]) + QUAD_W'(pair_sum_r[parent][front][1]);
          quad_rest_r[parent][front] <= pair_sum_r[parent][front][2];
          penalty_r[parent][front]   <= APEN_W'(quad_sum_r[parent][front]) + APEN_W'(quad_rest_r[parent][front]);
        end
      end
      pair_toward_step_r <= label_toward_step_r;
      pair_away_step_r <= label_away_step_r;
      quad_toward_step_r <= pair_toward_step_r;
      quad_away_step_r <= pair_away_step_r;
      penalty_toward_step_r <= quad_toward_step_r;
      penalty_away_step_r <= quad_away_step_r;
    end
  end

  // first sums, D + a^2 and the ray terms
  logic signed [METRIC_W-1:0] part_base_nxt        [K_BEST];
  logic signed [  WIDE_W-1:0] part_toward_nxt      [K_BEST];
  logic signed [  WIDE_W-1:0] part_away_nxt        [K_BEST];
  logic signed [  WIDE_W-1:0] part_toward_delta_nxt[K_BEST];
  logic signed [  WIDE_W-1:0] part_away_delta_nxt  [K_BEST];
  logic        [  K_BEST-1:0] part_full_nxt;
  logic signed [METRIC_W-1:0] part_base_r          [K_BEST];
  logic signed [  WIDE_W-1:0] part_toward_r        [K_BEST];
  logic signed [  WIDE_W-1:0] part_away_r          [K_BEST];
  logic signed [  WIDE_W-1:0] part_toward_delta_r  [K_BEST];
  logic signed [  WIDE_W-1:0] part_away_delta_r    [K_BEST];
  logic        [  K_BEST-1:0] part_full_r;
  carry_t                     part_carry_r         [K_BEST];
  logic        [  K_BEST-1:0] part_clamp_r;
  logic                       part_large_r;

  always_comb begin
    survivor_t [K_BEST-1:0] parents;
    parents = parents_tap[PAD+ST_PART-1];
    for (int parent = 0; parent < K_BEST; parent++) begin
      logic signed [WIDE_W-1:0] cross4;
      cross4 = WIDE_W'(fold_cross_r[parent]) << 2;
      part_full_nxt[parent] = parents[parent].pd == PM_SAT;
      part_base_nxt[parent] = METRIC_W'(parents[parent].pd) + METRIC_W'(fold_square_r[parent]);
      part_toward_nxt[parent] = fold_r2x4_r[parent/PARENTS_PER_COPY] - cross4;
      part_away_nxt[parent] = fold_r2x4_r[parent/PARENTS_PER_COPY] + cross4;
      part_toward_delta_nxt[parent] = fold_r2x12_r[parent/PARENTS_PER_COPY] - cross4;
      part_away_delta_nxt[parent] = fold_r2x12_r[parent/PARENTS_PER_COPY] + cross4;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      part_base_r <= part_base_nxt;
      part_toward_r <= part_toward_nxt;
      part_away_r <= part_away_nxt;
      part_toward_delta_r <= part_toward_delta_nxt;
      part_away_delta_r <= part_away_delta_nxt;
      part_full_r <= part_full_nxt;
      part_carry_r <= fold_carry_r;
      part_clamp_r <= fold_clamp_r;
      part_large_r <= fold_large_r;
    end
  end

  // euclidean first metrics of the rays, saturated increments
  logic signed [METRIC_W-1:0] sum_toward_r       [K_BEST];
  logic signed [METRIC_W-1:0] sum_away_r         [K_BEST];
  logic signed [METRIC_W-1:0] sum_base_r         [K_BEST];
  logic        [    PD_W-1:0] sum_toward_delta_r [K_BEST];
  logic        [    PD_W-1:0] sum_away_delta_r   [K_BEST];
  logic        [  K_BEST-1:0] sum_near_blocked_r;
  logic        [  K_BEST-1:0] sum_ray_blocked_r;
  carry_t                     sum_carry_r        [K_BEST];
  logic                       sum_large_r;

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      for (int parent = 0; parent < K_BEST; parent++) begin
        sum_toward_r[parent] <= part_base_r[parent] + METRIC_W'(part_toward_r[parent]);
        sum_away_r[parent] <= part_base_r[parent] + METRIC_W'(part_away_r[parent]);
        sum_toward_delta_r[parent] <= usat_wide(part_toward_delta_r[parent]);
        sum_away_delta_r[parent] <= usat_wide(part_away_delta_r[parent]);
      end
      sum_base_r <= part_base_r;
      sum_near_blocked_r <= part_full_r | part_clamp_r;
      sum_ray_blocked_r <= part_full_r | part_clamp_r | {K_BEST{part_large_r}};
      sum_carry_r <= part_carry_r;
      sum_large_r <= part_large_r;
    end
  end

  // E0, Et and Ea
  logic   [PM_W-1:0] clip_near_r        [K_BEST];
  logic   [PM_W-1:0] clip_toward_r      [K_BEST];
  logic   [PM_W-1:0] clip_away_r        [K_BEST];
  logic   [PD_W-1:0] clip_toward_delta_r[K_BEST];
  logic   [PD_W-1:0] clip_away_delta_r  [K_BEST];
  carry_t            clip_carry_r       [K_BEST];

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      for (int parent = 0; parent < K_BEST; parent++) begin
        clip_near_r[parent] <= sum_near_blocked_r[parent] ? PM_SAT : usat_metric(sum_base_r[parent]);
        clip_toward_r[parent] <= sum_ray_blocked_r[parent] ? PM_SAT : usat_metric(sum_toward_r[parent]);
        clip_away_r[parent] <= sum_ray_blocked_r[parent] ? PM_SAT : usat_metric(sum_away_r[parent]);
        clip_toward_delta_r[parent] <= sum_large_r ? PD_SAT : sum_toward_delta_r[parent];
        clip_away_delta_r[parent] <= sum_large_r ? PD_SAT : sum_away_delta_r[parent];
      end
      clip_carry_r <= sum_carry_r;
    end
  end

  // front metrics with their penalties
  emit_t               front_r            [K_BEST];

  (* dont_touch = "true" *)weights_t            first_weight_copy_r[COPIES];
  (* dont_touch = "true" *)logic     [PD_W-1:0] first_r2x8_copy_r  [COPIES];

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      for (int parent = 0; parent < K_BEST; parent++) begin
        logic signed [SYM_W-1:0] step;
        step = clip_carry_r[parent].up ? SYM_W'(2) : -SYM_W'(2);
        front_r[parent].up <= clip_carry_r[parent].up;
        front_r[parent].nearest <= '{
            valid: 1'b1,
            metric: metric_add(clip_near_r[parent], (PM_W + 2)'(penalty_r[parent][0])),
            symbol: clip_carry_r[parent].symbol
        };
        front_r[parent].toward <= '{
            metric: metric_add(clip_toward_r[parent], (PM_W + 2)'(penalty_r[parent][1])),
            delta: clip_toward_delta_r[parent],
            symbol: clip_carry_r[parent].symbol + step,
            count: clip_carry_r[parent].toward_count
        };
        front_r[parent].away <= '{
            metric: metric_add(clip_away_r[parent], (PM_W + 2)'(penalty_r[parent][2])),
            delta: clip_away_delta_r[parent],
            symbol: clip_carry_r[parent].symbol - step,
            count: clip_carry_r[parent].away_count
        };
        front_r[parent].toward_step <= penalty_toward_step_r[parent];
        front_r[parent].away_step <= penalty_away_step_r[parent];
      end
      for (int copy = 0; copy < COPIES; copy++) begin
        first_weight_copy_r[copy] <= setup_r[ST_FRONT-1].weight;
        first_r2x8_copy_r[copy]   <= r2x8_r[ST_FRONT-1];
      end
    end
  end

  // first emission, the head
  child_t              first_child         [K_BEST];
  emit_t               first_nxt           [K_BEST];
  child_t              first_head_r        [K_BEST];
  emit_t               first_r             [K_BEST];

  (* dont_touch = "true" *)weights_t            second_weight_copy_r[COPIES];
  (* dont_touch = "true" *)logic     [PD_W-1:0] second_r2x8_copy_r  [COPIES];

  always_comb begin
    for (int parent = 0; parent < K_BEST; parent++) begin
      emit(front_r[parent], first_weight_copy_r[parent/PARENTS_PER_COPY], first_r2x8_copy_r[parent/PARENTS_PER_COPY],
           first_child[parent], first_nxt[parent]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      first_head_r <= first_child;
      first_r <= first_nxt;
      for (int copy = 0; copy < COPIES; copy++) begin
        second_weight_copy_r[copy] <= setup_r[ST_FIRST-1].weight;
        second_r2x8_copy_r[copy]   <= r2x8_r[ST_FIRST-1];
      end
    end
  end

  // second emission, the next child and the list as the merge takes it
  child_t                   second_child[K_BEST];
  emit_t                    second_nxt  [K_BEST];
  child_list_t [K_BEST-1:0] list_nxt;
  child_list_t [K_BEST-1:0] list_r;

  always_comb begin
    survivor_t [K_BEST-1:0] parents;
    parents = parents_tap[PAD+ST_SECOND-1];
    for (int parent = 0; parent < K_BEST; parent++) begin
      logic valid;
      valid = parents[parent].valid;
      emit(first_r[parent], second_weight_copy_r[parent/PARENTS_PER_COPY], second_r2x8_copy_r[parent/PARENTS_PER_COPY],
           second_child[parent], second_nxt[parent]);
      list_nxt[parent].valid = valid;
      list_nxt[parent].up = first_r[parent].up;
      list_nxt[parent].head = first_head_r[parent];
      list_nxt[parent].head.valid = valid;
      list_nxt[parent].next = second_child[parent];
      list_nxt[parent].next.valid = valid && second_child[parent].valid;
      list_nxt[parent].nearest = second_nxt[parent].nearest;
      list_nxt[parent].nearest.valid = valid && second_nxt[parent].nearest.valid;
      list_nxt[parent].toward = second_nxt[parent].toward;
      list_nxt[parent].away = second_nxt[parent].away;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) list_r <= list_nxt;
  end

  assign o_lists   = list_r;
  assign o_apriori = setup_r[ST_SECOND];
  assign o_r2x8    = r2x8_r[ST_SECOND];

`ifndef SYNTHESIS
  // verilator lint_off UNUSEDSIGNAL
  logic lists_in_constellation;
  logic lists_ordered;
  logic emissions_least;

  // every symbol a list can emit is odd and inside the constellation, a level without bits has the one child 0
  always_comb begin
    logic signed [SYM_W:0] top;
    logic [2:0] bits;
    bits = o_apriori.bits;
    top = top_symbol(bits);
    lists_in_constellation = 1'b1;
    for (int parent = 0; parent < K_BEST; parent++) begin
      child_list_t list;
      logic signed [SYM_W:0] symbol[5];
      logic signed [SYM_W:0] toward_last;
      logic signed [SYM_W:0] away_last;
      logic [4:0] used;
      list = list_r[parent];
      symbol[0] = (SYM_W + 1)'(list.head.symbol);
      symbol[1] = (SYM_W + 1)'(list.next.symbol);
      symbol[2] = (SYM_W + 1)'(list.nearest.symbol);
      symbol[3] = (SYM_W + 1)'(list.toward.symbol);
      symbol[4] = (SYM_W + 1)'(list.away.symbol);
      toward_last = list.up ? symbol[3] + (SYM_W + 1)'({list.toward.count, 1'b0}) - 2 :
          symbol[3] - (SYM_W + 1)'({list.toward.count, 1'b0}) + 2;
      away_last = list.up ? symbol[4] - (SYM_W + 1)'({list.away.count, 1'b0}) + 2 :
          symbol[4] + (SYM_W + 1)'({list.away.count, 1'b0}) - 2;
      used = {list.away.count != '0, list.toward.count != '0, list.nearest.valid, list.next.valid, 1'b1};
      if (list.valid) begin
        if (bits == 0 && (list.head.symbol != '0 || list.next.valid || list.nearest.valid ||
                          list.toward.count != '0 || list.away.count != '0))
          lists_in_constellation = 1'b0;
        for (int field = 0; field < 5; field++) begin
          if (bits != 0 && used[field] && (!symbol[field][0] || symbol[field] > top || symbol[field] < -top))
            lists_in_constellation = 1'b0;
        end
        if (used[3] && (toward_last > top || toward_last < -top)) lists_in_constellation = 1'b0;
        if (used[4] && (away_last > top || away_last < -top)) lists_in_constellation = 1'b0;
      end
    end
  end

  // without a priori information a list never decreases: head, then next, then every front left
  always_comb begin
    lists_ordered = 1'b1;
    if (o_apriori.weight == '0) begin
      for (int parent = 0; parent < K_BEST; parent++) begin
        if (list_r[parent].valid && list_r[parent].next.valid) begin
          if (list_r[parent].next.metric < list_r[parent].head.metric) lists_ordered = 1'b0;
          if (list_r[parent].nearest.valid && list_r[parent].nearest.metric < list_r[parent].next.metric)
            lists_ordered = 1'b0;
          if (list_r[parent].toward.count != '0 && list_r[parent].toward.metric < list_r[parent].next.metric)
            lists_ordered = 1'b0;
          if (list_r[parent].away.count != '0 && list_r[parent].away.metric < list_r[parent].next.metric)
            lists_ordered = 1'b0;
        end
      end
    end
  end

  // each emission takes a front that no other available front undercuts
  function automatic logic least_front(input emit_t list, input child_t child);
    logic least;
    least = child.valid;
    if (list.nearest.valid && list.nearest.metric < child.metric) least = 1'b0;
    if (list.toward.count != '0 && list.toward.metric < child.metric) least = 1'b0;
    if (list.away.count != '0 && list.away.metric < child.metric) least = 1'b0;
    if (!list.nearest.valid && list.toward.count == '0 && list.away.count == '0) least = !child.valid;
    return least;
  endfunction

  // an emission takes an open front, and every front ahead of it in the tie order is strictly heavier
  function automatic logic front_in_order(input emit_t list, input child_t child);
    logic nearest_open;
    logic toward_open;
    logic away_open;
    nearest_open = list.nearest.valid;
    toward_open = list.toward.count != '0;
    away_open = list.away.count != '0;
    if (!child.valid) return 1'b1;
    if (nearest_open && child.symbol == list.nearest.symbol) return child.metric == list.nearest.metric;
    if (toward_open && child.symbol == list.toward.symbol)
      return child.metric == list.toward.metric && (!nearest_open || list.nearest.metric > child.metric);
    if (away_open && child.symbol == list.away.symbol)
      return child.metric == list.away.metric && (!nearest_open || list.nearest.metric > child.metric) &&
          (!toward_open || list.toward.metric > child.metric);
    return 1'b0;
  endfunction

  logic emissions_ordered;

  always_comb begin
    emissions_least   = 1'b1;
    emissions_ordered = 1'b1;
    for (int parent = 0; parent < K_BEST; parent++) begin
      if (valid_tap[PAD+ST_FIRST-1] && parents_tap[PAD+ST_FIRST-1][parent].valid) begin
        if (!least_front(front_r[parent], first_child[parent])) emissions_least = 1'b0;
        if (!front_in_order(front_r[parent], first_child[parent])) emissions_ordered = 1'b0;
      end
      if (valid_tap[PAD+ST_SECOND-1] && parents_tap[PAD+ST_SECOND-1][parent].valid) begin
        if (!least_front(first_r[parent], second_child[parent])) emissions_least = 1'b0;
        if (!front_in_order(first_r[parent], second_child[parent])) emissions_ordered = 1'b0;
      end
    end
  end

`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_tap[ENUM_DEPTH] |-> lists_in_constellation);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_tap[ENUM_DEPTH] |-> lists_ordered);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_freeze |-> emissions_least);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_freeze |-> emissions_ordered);
`endif

  // one-expression forms
  assert property (@(posedge i_clk) !i_rst_n || !valid_tap[ENUM_DEPTH] || lists_in_constellation);
  assert property (@(posedge i_clk) !i_rst_n || !valid_tap[ENUM_DEPTH] || lists_ordered);
  assert property (@(posedge i_clk) !i_rst_n || i_freeze || emissions_least);
  assert property (@(posedge i_clk) !i_rst_n || i_freeze || emissions_ordered);
  // verilator lint_on UNUSEDSIGNAL
`endif

endmodule
