module hsd_llr
  import hsd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_freeze,
    input  logic                       i_valid,
    input  survivor_t [    K_BEST-1:0] i_survivors,
    input  llr_side_t                  i_side,
    input  logic                       i_tree_overflow,
    output logic                       o_ap_read,
    output logic      [ AP_SLOT_W-1:0] o_ap_read_slot,
    input  logic      [AP_TDATA_W-1:0] i_ap_read_data,
    output logic                       o_valid,
    output llr_beat_t                  o_beat
);

  // minimum searches, four candidates a stage
  localparam int GROUP = 4;
  localparam int GROUPS = K_BEST / GROUP;

  // |v| times the scale mantissa in four pieces of |v|, low to high
  localparam int ABS_W = PM_W + 1;
  localparam int PIECE_W = 16;
  localparam int TOP_PIECE_W = ABS_W - 3 * PIECE_W;
  localparam int PIECE_PRODUCT_W = PIECE_W + LLR_SCALE_MANT_W;
  localparam int TOP_PRODUCT_W = TOP_PIECE_W + LLR_SCALE_MANT_W;
  localparam int LOW_SUM_W = PIECE_PRODUCT_W + 1;
  localparam int HIGH_SUM_W = TOP_PRODUCT_W + PIECE_W + 1;
  localparam int PRESHIFT = LLR_SCALE_BIAS - 1;
  localparam int SHIFTED_W = ABS_W + LLR_SCALE_MANT_W - PRESHIFT;
  localparam int COARSE_STEP = 8;
  localparam int HALF_W = LLR_W + 1;
  localparam int MAG_W = LLR_W - 1;
  localparam int APMAG_W = $clog2(AP_MAG_MAX + 1);
  localparam int PENALTY_W = WEIGHT_W - WEIGHT_SHIFT;
  localparam int GRAY_INDEX_W = $clog2($size(GRAY_TABLE));

  // stages holding each result
  localparam int AP_STAGE = 6;
  localparam int DELTA_STAGE = 7;
  localparam int ABS_STAGE = 9;
  localparam int COARSE_STAGE = 13;
  localparam int MAG_STAGE = 15;
  localparam int LANE_STAGE = 16;
  localparam int OUT_PAD = LLR_DEPTH - LANE_STAGE;
  localparam int SIDE_DELAY = LANE_STAGE - 1;

  typedef logic [BITS_AXIS_MAX-1:0] axis_bits_t;
  typedef logic [LLR_W-1:0] llr_t;
  typedef logic [PM_W-1:0] metric_t;
  typedef logic [LLR_SCALE_MANT_W-1:0] mantissa_t;
  typedef logic [AP_PRODUCT_W-1:0] product_t;
  typedef axis_bits_t [N_LEVEL-1:0] labels_t;

  typedef struct packed {
    logic    valid;
    metric_t metric;
    labels_t labels;
  } candidate_t;

  // Four at a time, all six compares side by side, then one select. Two
  // levels of compare and 50-bit select in a row miss the clock.
  function automatic logic [GROUP-1:0] first_least(input logic [GROUP-1:0][PM_W:0] key);
    logic [GROUP-1:0][GROUP-1:0] below;
    logic [GROUP-1:0] wins;
    // a lower index wins a tie, and each pair has one compare
    below = '0;
    for (int i = 0; i < GROUP; i++) begin
      for (int j = i + 1; j < GROUP; j++) begin
        below[i][j] = key[i] <= key[j];
        below[j][i] = !below[i][j];
      end
    end
    for (int i = 0; i < GROUP; i++) begin
      wins[i] = 1'b1;
      for (int j = 0; j < GROUP; j++) begin
        if (j != i) wins[i] = wins[i] && below[i][j];
      end
    end
    return wins;
  endfunction

  // invalid survivors lose to any valid one
  function automatic candidate_t best_of(input candidate_t [GROUP-1:0] candidate);
    logic [GROUP-1:0][PM_W:0] key;
    logic [GROUP-1:0] wins;
    candidate_t best;
    for (int i = 0; i < GROUP; i++) key[i] = {!candidate[i].valid, candidate[i].metric};
    wins = first_least(key);
    best = '0;
    for (int i = 0; i < GROUP; i++) best = best | (wins[i] ? candidate[i] : '0);
    return best;
  endfunction

  function automatic metric_t least_of(input metric_t [GROUP-1:0] metric);
    logic [GROUP-1:0][PM_W:0] key;
    logic [GROUP-1:0] wins;
    metric_t least;
    for (int i = 0; i < GROUP; i++) key[i] = {1'b0, metric[i]};
    wins  = first_least(key);
    least = '0;
    for (int i = 0; i < GROUP; i++) least = least | (wins[i] ? metric[i] : '0);
    return least;
  endfunction

  logic                                                                 enable;
  logic       [  LLR_DEPTH-1:0]                                         valid_r;
  llr_side_t                                                            side_r           [             SIDE_DELAY];
  logic       [ LANE_STAGE-1:0]                                         overflow_r;

  labels_t    [     K_BEST-1:0]                                         label_nxt;
  labels_t    [     K_BEST-1:0]                                         label_r          [                      3];
  logic       [     K_BEST-1:0]                                         survivor_valid_r [                      3];
  metric_t    [     K_BEST-1:0]                                         metric_r         [                      4];

  candidate_t [     GROUPS-1:0]                                         group_best_nxt;
  candidate_t [     GROUPS-1:0]                                         group_best_r;
  candidate_t                                                           best_nxt;
  labels_t                                                              best_labels_r;
  logic       [ LANE_STAGE-4:0]                                         best_valid_r;
  metric_t                                                              best_metric_r    [                      3];
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][         K_BEST-1:0] differs_nxt;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][         K_BEST-1:0] differs_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0]                      differs_any_r    [                      2];

  metric_t    [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][         GROUPS-1:0] group_least_nxt;
  metric_t    [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][         GROUPS-1:0] group_least_r;
  metric_t    [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0]                      counter_nxt;
  metric_t    [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0]                      counter_r;
  labels_t                                                              best_bit_r       [                      5];

  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][        APMAG_W-1:0] ap_magnitude_nxt;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][        APMAG_W-1:0] ap_magnitude_r;
  labels_t                                                              ap_hard_nxt;
  labels_t                                                              ap_hard_r;

  metric_t    [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0]                      delta_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][      PENALTY_W-1:0] penalty_r;
  labels_t                                                              agree_r;
  labels_t                                                              found_r          [MAG_STAGE - DELTA_STAGE];

  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][            ABS_W:0] value_r;
  labels_t                                                              negative;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][          ABS_W-1:0] abs_r;
  labels_t                                                              sign_r           [  MAG_STAGE - ABS_STAGE];

  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][PIECE_PRODUCT_W-1:0] low_product_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][PIECE_PRODUCT_W-1:0] middle_product_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][PIECE_PRODUCT_W-1:0] upper_product_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][  TOP_PRODUCT_W-1:0] top_product_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][      LOW_SUM_W-1:0] low_sum_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][     HIGH_SUM_W-1:0] high_sum_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][      SHIFTED_W-1:0] shifted_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][      SHIFTED_W-1:0] coarse_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][          LLR_W-1:0] fine_nxt;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][          LLR_W-1:0] fine_r;
  labels_t                                                              large_nxt;
  labels_t                                                              large_r;

  llr_t       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0]                      axis_llr_nxt;
  llr_t       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0]                      axis_llr_r;
  labels_t                                                              axis_clip_r;
  labels_t                                                              axis_limit_nxt;
  labels_t                                                              axis_limit_r;
  logic       [      MAG_W-1:0]                                         clip_value;

  llr_t       [   N_STREAM-1:0][     LANE_LLR-1:0]                      lane_llr_nxt;
  logic       [   N_STREAM-1:0][     LANE_LLR-1:0]                      lane_keep_nxt;
  logic       [   N_STREAM-1:0][     LANE_LLR-1:0]                      lane_clip_nxt;
  logic       [   N_STREAM-1:0][     LANE_LLR-1:0]                      lane_limit_nxt;
  logic       [LLR_TDATA_W-1:0]                                         lane_llr_r;
  logic       [LLR_TKEEP_W-1:0]                                         lane_keep_r;
  logic       [LLR_TKEEP_W-1:0]                                         lane_clip_r;
  logic       [LLR_TKEEP_W-1:0]                                         lane_limit_r;
  logic                                                                 lane_channel_r;
  llr_beat_t                                                            beat_nxt;
  llr_beat_t                                                            beat_r           [                OUT_PAD];

  // Copies of the best metric and the a priori product for each level, and of
  // the scale mantissa for each bit, each read by its own subtractors or
  // multipliers. A single register would drive every one of them and miss
  // the clock on its fan-out.
  (* dont_touch = "true" *)metric_t    [    N_LEVEL-1:0]                                         best_copy_r;
  (* dont_touch = "true" *)product_t   [    N_LEVEL-1:0]                                         product_copy_r;
  (* dont_touch = "true" *)mantissa_t  [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0]                      mantissa_copy_r;

  assign enable = !i_freeze;

  // valid line, the only reset state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (enable) begin
      valid_r <= {valid_r[LLR_DEPTH-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LLR_DEPTH-1];

  // side information beside the data
  always_ff @(posedge i_clk) begin
    if (enable) begin
      side_r[0]  <= i_side;
      overflow_r <= {overflow_r[LANE_STAGE-2:0], i_side.overflow | i_tree_overflow};
      for (int s = 1; s < SIDE_DELAY; s++) begin
        side_r[s] <= side_r[s-1];
      end
    end
  end

  // stage 1: gray labels, b0 left-aligned in the msb
  // The package table covers 64 levels at every size. The code of an index
  // below PAM_MAX fits in BITS_AXIS_MAX bits, so the cut of each entry is exact.
  always_comb begin
    axis_bits_t index;
    axis_bits_t label;
    for (int r = 0; r < K_BEST; r++) begin
      for (int l = 0; l < N_LEVEL; l++) begin
        index = axis_bits_t'((i_survivors[r].path[l] + SYM_W'((1 << i_side.cfg[l].bits) - 1)) >> 1);
        label = axis_bits_t'(GRAY_TABLE[GRAY_INDEX_W'(index)]);
        label_nxt[r][l] = label << (3'(BITS_AXIS_MAX) - i_side.cfg[l].bits);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      label_r[0] <= label_nxt;
      for (int r = 0; r < K_BEST; r++) begin
        survivor_valid_r[0][r] <= i_survivors[r].valid;
        metric_r[0][r] <= i_survivors[r].pd;
      end
      for (int s = 1; s < 3; s++) begin
        label_r[s] <= label_r[s-1];
        survivor_valid_r[s] <= survivor_valid_r[s-1];
      end
      for (int s = 1; s < 4; s++) begin
        metric_r[s] <= metric_r[s-1];
      end
    end
  end

  // stage 2: best of each group of four
  always_comb begin
    candidate_t [GROUP-1:0] candidate;
    for (int g = 0; g < GROUPS; g++) begin
      for (int m = 0; m < GROUP; m++) begin
        candidate[m].valid  = survivor_valid_r[0][GROUP*g+m];
        candidate[m].metric = metric_r[0][GROUP*g+m];
        candidate[m].labels = label_r[0][GROUP*g+m];
      end
      group_best_nxt[g] = best_of(candidate);
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      group_best_r <= group_best_nxt;
    end
  end

  // stage 3: best of the groups, an invalid candidate in place of each group a smaller K lacks
  always_comb begin
    candidate_t [GROUP-1:0] candidate;
    for (int g = 0; g < GROUP; g++) begin
      candidate[g] = (g < GROUPS) ? group_best_r[g%GROUPS] : '{valid: 1'b0, metric: PM_SAT, labels: '0};
    end
    best_nxt = best_of(candidate);
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      best_labels_r <= best_nxt.labels;
      best_metric_r[0] <= best_nxt.metric;
      best_valid_r <= {best_valid_r[LANE_STAGE-5:0], best_nxt.valid};
    end
  end

  // stage 4: valid survivors whose bit differs from the best's
  // The mask gets a register of its own because each bit of it selects a
  // whole metric, and the label compare and that fan-out in front of two
  // comparator levels miss the clock.
  always_comb begin
    for (int l = 0; l < N_LEVEL; l++) begin
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        for (int r = 0; r < K_BEST; r++) begin
          differs_nxt[l][k][r] = survivor_valid_r[2][r] &&
              (label_r[2][r][l][BITS_AXIS_MAX-1-k] != best_labels_r[l][BITS_AXIS_MAX-1-k]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      differs_r <= differs_nxt;
      best_metric_r[1] <= best_metric_r[0];
      best_metric_r[2] <= best_metric_r[1];
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          best_bit_r[0][l][k] <= best_labels_r[l][BITS_AXIS_MAX-1-k];
        end
      end
      for (int s = 1; s < 5; s++) begin
        best_bit_r[s] <= best_bit_r[s-1];
      end
    end
  end

  // stage 5: least metric of each group among the masked survivors
  // A survivor outside the mask enters as PM_SAT, which also stands for no counter-hypothesis.
  always_comb begin
    metric_t [GROUP-1:0] masked;
    for (int l = 0; l < N_LEVEL; l++) begin
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        for (int g = 0; g < GROUPS; g++) begin
          for (int m = 0; m < GROUP; m++) begin
            masked[m] = differs_r[l][k][GROUP*g+m] ? metric_r[3][GROUP*g+m] : PM_SAT;
          end
          group_least_nxt[l][k][g] = least_of(masked);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      group_least_r <= group_least_nxt;
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          differs_any_r[0][l][k] <= |differs_r[l][k];
        end
      end
      differs_any_r[1] <= differs_any_r[0];
    end
  end

  // read port: the tone that stage 6 takes from stage 5 in the next cycle, which under a freeze is the one there now
  assign o_ap_read = i_rst_n && (i_freeze ? valid_r[AP_STAGE-2] : valid_r[AP_STAGE-3]);
  assign o_ap_read_slot = i_freeze ? side_r[AP_STAGE-2].ap_slot : side_r[AP_STAGE-3].ap_slot;

  // stage 6: counter-hypothesis metric, a priori byte of every bit
  always_comb begin
    metric_t [GROUP-1:0] group_least;
    for (int l = 0; l < N_LEVEL; l++) begin
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        for (int g = 0; g < GROUP; g++) begin
          group_least[g] = (g < GROUPS) ? group_least_r[l][k][g%GROUPS] : PM_SAT;
        end
        counter_nxt[l][k] = least_of(group_least);
      end
    end
  end

  always_comb begin
    logic [2:0] axis_bits;
    logic [LANE_LLR-1:0][LLR_W-1:0] lane;
    llr_t byte_value;
    logic [LLR_W-1:0] magnitude;
    for (int l = 0; l < N_LEVEL; l++) begin
      axis_bits = side_r[AP_STAGE-2].cfg[l].bits;
      lane = i_ap_read_data[LANE_W*int'(STREAM_W'(side_r[AP_STAGE-2].cfg[l].stream))+:LANE_W];
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        // the imaginary axis follows the real one's bits
        byte_value = '0;
        for (int j = 0; j < LANE_LLR; j++) begin
          if (((l % 2 == 1) ? int'(axis_bits) + k : k) == j) byte_value = lane[j];
        end
        magnitude = byte_value[LLR_W-1] ? -byte_value : byte_value;
        if (k >= int'(axis_bits)) begin
          ap_magnitude_nxt[l][k] = '0;
        end else if (magnitude > LLR_W'(AP_MAG_MAX)) begin
          ap_magnitude_nxt[l][k] = APMAG_W'(AP_MAG_MAX);
        end else begin
          ap_magnitude_nxt[l][k] = APMAG_W'(magnitude);
        end
        ap_hard_nxt[l][k] = byte_value[LLR_W-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      counter_r <= counter_nxt;
      ap_magnitude_r <= ap_magnitude_nxt;
      ap_hard_r <= ap_hard_nxt;
      best_copy_r <= {N_LEVEL{best_metric_r[2]}};
      product_copy_r <= {N_LEVEL{side_r[AP_STAGE-2].ap_product}};
    end
  end

  // stage 7: metric difference, never negative, and the bit's weight without its zero low byte
  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          delta_r[l][k] <= counter_r[l][k] - best_copy_r[l];
          // a saturated best makes every existing counter-hypothesis a tie, as in release 1.1
          penalty_r[l][k] <= (best_copy_r[l] == PM_SAT) ? '0 :
              PENALTY_W'(ap_magnitude_r[l][k]) * PENALTY_W'(product_copy_r[l]);
          found_r[0][l][k] <= differs_any_r[1][l][k] && (counter_r[l][k] != PM_SAT || best_copy_r[l] == PM_SAT);
        end
      end
      agree_r <= ~(best_bit_r[2] ^ ap_hard_r);
      for (int s = 1; s < MAG_STAGE - DELTA_STAGE; s++) begin
        found_r[s] <= found_r[s-1];
      end
    end
  end

  // stage 8: v = delta - s * w
  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          value_r[l][k] <= agree_r[l][k] ?
              (ABS_W + 1)'(delta_r[l][k]) - (ABS_W + 1)'({penalty_r[l][k], WEIGHT_SHIFT'(0)}) :
              (ABS_W + 1)'(delta_r[l][k]) + (ABS_W + 1)'({penalty_r[l][k], WEIGHT_SHIFT'(0)});
        end
      end
    end
  end

  // stage 9: |v| and the llr sign
  always_comb begin
    for (int l = 0; l < N_LEVEL; l++) begin
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        negative[l][k] = value_r[l][k][ABS_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          abs_r[l][k] <= negative[l][k] ? ABS_W'(-value_r[l][k]) : value_r[l][k][ABS_W-1:0];
        end
      end
      sign_r[0] <= best_bit_r[4] ^ (found_r[1] & negative);
      for (int s = 1; s < MAG_STAGE - ABS_STAGE; s++) begin
        sign_r[s] <= sign_r[s-1];
      end
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          mantissa_copy_r[l][k] <= side_r[ABS_STAGE-2].scale.mantissa;
        end
      end
    end
  end

  // stage 10: |v| times the scale mantissa in four pieces
  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          low_product_r[l][k] <= abs_r[l][k][PIECE_W-1:0] * mantissa_copy_r[l][k];
          middle_product_r[l][k] <= abs_r[l][k][2*PIECE_W-1:PIECE_W] * mantissa_copy_r[l][k];
          upper_product_r[l][k] <= abs_r[l][k][3*PIECE_W-1:2*PIECE_W] * mantissa_copy_r[l][k];
          top_product_r[l][k] <= abs_r[l][k][ABS_W-1:3*PIECE_W] * mantissa_copy_r[l][k];
        end
      end
    end
  end

  // stage 11: pairs of pieces, the low piece's own low bits never reach the result
  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          low_sum_r[l][k]  <= LOW_SUM_W'(middle_product_r[l][k]) + LOW_SUM_W'(low_product_r[l][k] >> PIECE_W);
          high_sum_r[l][k] <= HIGH_SUM_W'({top_product_r[l][k], PIECE_W'(0)}) + HIGH_SUM_W'(upper_product_r[l][k]);
        end
      end
    end
  end

  // stage 12: both pairs, and the fixed part of the shift
  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          shifted_r[l][k] <= SHIFTED_W'({HIGH_SUM_W'(high_sum_r[l][k]) + HIGH_SUM_W'(low_sum_r[l][k] >> PIECE_W),
                                         low_sum_r[l][k][PIECE_W-1:0]} >> (PRESHIFT - PIECE_W));
        end
      end
    end
  end

  // stage 13: coarse variable shift
  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          coarse_r[l][k] <= shifted_r[l][k] >> (side_r[COARSE_STAGE-2].scale.exponent & ~LLR_SCALE_EXP_W'(COARSE_STEP - 1));
        end
      end
    end
  end

  // stage 14: fine variable shift, keeping one bit below the rounding point
  always_comb begin
    logic [SHIFTED_W-1:0] fine;
    for (int l = 0; l < N_LEVEL; l++) begin
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        fine = coarse_r[l][k] >> side_r[COARSE_STAGE-1].scale.exponent[$clog2(COARSE_STEP)-1:0];
        fine_nxt[l][k] = fine[LLR_W-1:0];
        large_nxt[l][k] = |fine[SHIFTED_W-1:LLR_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      fine_r  <= fine_nxt;
      large_r <= large_nxt;
    end
  end

  // stage 15: round, limit to 1..127, clip, sign
  assign clip_value = (side_r[MAG_STAGE-2].clip == '0) ? MAG_W'(1) : side_r[MAG_STAGE-2].clip;

  always_comb begin
    logic [HALF_W-1:0] half;
    logic [ MAG_W-1:0] magnitude;
    logic              found;
    for (int l = 0; l < N_LEVEL; l++) begin
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        found = found_r[MAG_STAGE-DELTA_STAGE-1][l][k];
        half = (HALF_W'(fine_r[l][k]) + HALF_W'(1)) >> 1;
        axis_limit_nxt[l][k] = found && (large_r[l][k] || half > HALF_W'(LLR_MAX));
        if (large_r[l][k] || half > HALF_W'(LLR_MAX)) begin
          magnitude = MAG_W'(LLR_MAX);
        end else if (half == '0) begin
          magnitude = MAG_W'(1);
        end else begin
          magnitude = MAG_W'(half);
        end
        if (!found) begin
          magnitude = clip_value;
        end
        axis_llr_nxt[l][k] = sign_r[MAG_STAGE-ABS_STAGE-1][l][k] ? -LLR_W'(magnitude) : LLR_W'(magnitude);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      axis_llr_r   <= axis_llr_nxt;
      axis_clip_r  <= ~found_r[MAG_STAGE-DELTA_STAGE-1];
      axis_limit_r <= axis_limit_nxt;
    end
  end

  // stage 16: lanes in original stream order
  always_comb begin
    level_cfg_t cfg;
    logic zero;
    logic placed;
    zero = side_r[LANE_STAGE-2].no_channel || !best_valid_r[LANE_STAGE-4];
    lane_llr_nxt = '0;
    lane_keep_nxt = '0;
    lane_clip_nxt = '0;
    lane_limit_nxt = '0;
    for (int t = 0; t < N_STREAM; t++) begin
      for (int j = 0; j < LANE_LLR; j++) begin
        for (int l = 0; l < N_LEVEL; l++) begin
          cfg = side_r[LANE_STAGE-2].cfg[l];
          for (int k = 0; k < BITS_AXIS_MAX; k++) begin
            // the imaginary axis follows the real one's bits
            placed = (l % 2 == 1) ? (j == int'(cfg.bits) + k) : (j == k);
            if (placed && k < int'(cfg.bits) && cfg.stream == PERM_W'(t) && side_r[LANE_STAGE-2].lane_valid[t]) begin
              lane_keep_nxt[t][j]  = 1'b1;
              lane_llr_nxt[t][j]   = lane_llr_nxt[t][j] | (zero ? '0 : axis_llr_r[l][k]);
              lane_clip_nxt[t][j]  = lane_clip_nxt[t][j] | (!zero && axis_clip_r[l][k]);
              lane_limit_nxt[t][j] = lane_limit_nxt[t][j] | (!zero && axis_limit_r[l][k]);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      lane_llr_r <= lane_llr_nxt;
      lane_keep_r <= lane_keep_nxt;
      lane_clip_r <= lane_clip_nxt;
      lane_limit_r <= lane_limit_nxt;
      lane_channel_r <= !side_r[LANE_STAGE-2].no_channel;
    end
  end

  // stage 17: beat flags, raised only by tones that carry llrs
  always_comb begin
    beat_nxt.overflow = (lane_channel_r && |lane_keep_r && overflow_r[LANE_STAGE-1]) || |lane_limit_r;
    beat_nxt.clipped = |lane_clip_r;
    beat_nxt.keep = lane_keep_r;
    beat_nxt.llr = lane_llr_r;
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      beat_r[0] <= beat_nxt;
      for (int s = 1; s < OUT_PAD; s++) begin
        beat_r[s] <= beat_r[s-1];
      end
    end
  end

  assign o_beat = beat_r[OUT_PAD-1];

`ifndef SYNTHESIS
  initial begin
    assert (OUT_PAD >= 1)
    else $fatal(1, "llr pipeline deeper than LLR_DEPTH");
    assert (GROUPS >= 1 && GROUPS <= GROUP && K_BEST == GROUP * GROUPS)
    else $fatal(1, "the minimum searches take K_BEST of 4, 8, 12 or 16");
    assert (PRESHIFT >= PIECE_W && TOP_PIECE_W > 0 && TOP_PIECE_W <= PIECE_W)
    else $fatal(1, "metric width or scale bias does not suit the split product");
    assert (ABS_W >= WEIGHT_W + 1 && PENALTY_W >= APMAG_W + AP_PRODUCT_W)
    else $fatal(1, "weight does not fit the extrinsic difference");
  end

  property p_valid_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        o_valid
    );
  endproperty
  a_valid_known :
  assert property (p_valid_known);

  property p_known_output;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
        o_beat
    );
  endproperty
  a_known_output :
  assert property (p_known_output);

  property p_freeze_holds;
    @(posedge i_clk) disable iff (!i_rst_n) i_freeze |=> $stable(
        valid_r
    );
  endproperty
  a_freeze_holds :
  assert property (p_freeze_holds);

  property p_read_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        o_ap_read
    ) && (!o_ap_read || !$isunknown(
        o_ap_read_slot
    ));
  endproperty
  a_read_known :
  assert property (p_read_known);

  // the bytes that stage 5 takes were read for the tone it takes them with
  property p_read_slot;
    @(posedge i_clk) disable iff (!i_rst_n) valid_r[AP_STAGE-2] |-> $past(
        o_ap_read
    ) && $past(
        o_ap_read_slot
    ) == side_r[AP_STAGE-2].ap_slot;
  endproperty
  a_read_slot :
  assert property (p_read_slot);

  for (genvar r = 1; r < K_BEST; r++) begin : g_survivor_check
    property p_invalid_last;
      @(posedge i_clk) disable iff (!i_rst_n) i_valid && i_survivors[r].valid |-> i_survivors[r-1].valid;
    endproperty
    a_invalid_last :
    assert property (p_invalid_last);
  end

  for (genvar b = 0; b < LLR_TKEEP_W; b++) begin : g_byte_check
    property p_llr_range;
      @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_beat.llr[LLR_W*b+:LLR_W] != {1'b1, {(LLR_W - 1) {1'b0}}};
    endproperty
    a_llr_range :
    assert property (p_llr_range);

    property p_dropped_zero;
      @(posedge i_clk) disable iff (!i_rst_n) o_valid && !o_beat.keep[b] |-> o_beat.llr[LLR_W*b+:LLR_W] == '0;
    endproperty
    a_dropped_zero :
    assert property (p_dropped_zero);
  end

  for (genvar l = 0; l < N_LEVEL; l++) begin : g_level_check
    property p_level_bits;
      @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_side.cfg[l].bits <= 3'(BITS_AXIS_MAX);
    endproperty
    a_level_bits :
    assert property (p_level_bits);

    property p_level_stream;
      @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> int'(i_side.cfg[l].stream) < N_STREAM;
    endproperty
    a_level_stream :
    assert property (p_level_stream);
  end
`endif

`ifndef SYNTHESIS
  // last cycle's read, for the one-expression form of the read check
  logic                 read_r;
  logic [AP_SLOT_W-1:0] read_slot_r;

  always_ff @(posedge i_clk) begin
    read_r <= o_ap_read;
    read_slot_r <= o_ap_read_slot;
  end

  // Survivors are sorted when no bit of the tone carries a weight. The flag
  // is formed at the input and checked where the weights are known.
  logic sorted_nxt;
  logic sorted_r   [DELTA_STAGE];
  logic unweighted;

  always_comb begin
    sorted_nxt = 1'b1;
    for (int r = 1; r < K_BEST; r++) begin
      if (i_survivors[r].valid && i_survivors[r].pd < i_survivors[r-1].pd) sorted_nxt = 1'b0;
    end
    unweighted = penalty_r == '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      sorted_r[0] <= sorted_nxt;
      for (int stage = 1; stage < DELTA_STAGE; stage++) sorted_r[stage] <= sorted_r[stage-1];
    end
  end

  // lane positions of one bit per level and axis bit
  function automatic logic [LLR_TKEEP_W-1:0] lane_bits(input labels_t bits, input level_cfg_t [N_LEVEL-1:0] cfg);
    logic [LLR_TKEEP_W-1:0] placed;
    int axis_bits;
    placed = '0;
    for (int l = 0; l < N_LEVEL; l++) begin
      axis_bits = int'(cfg[l].bits);
      for (int k = 0; k < axis_bits && k < BITS_AXIS_MAX; k++) begin
        placed[int'(STREAM_W'(cfg[l].stream))*LANE_LLR+((l%2==1)?axis_bits+k : k)] = bits[l][k];
      end
    end
    return placed;
  endfunction

  // llr signs follow the labels of the least-metric survivor, found here
  // without the search tree and carried beside the pipeline
  logic [LLR_TKEEP_W-1:0] best_bits_nxt;
  logic [LLR_TKEEP_W-1:0] best_bits_r   [                LLR_DEPTH];
  logic [LLR_TKEEP_W-1:0] exempt_nxt;
  logic [LLR_TKEEP_W-1:0] exempt_r      [LLR_DEPTH - ABS_STAGE + 1];
  logic                   signs_agree;

  always_comb begin
    int      best;
    labels_t bits;
    best = 0;
    for (int r = 1; r < K_BEST; r++) begin
      if (i_survivors[r].valid && (!i_survivors[best].valid || i_survivors[r].pd < i_survivors[best].pd)) best = r;
    end
    for (int l = 0; l < N_LEVEL; l++) begin
      int axis_bits;
      int index;
      logic [BITS_AXIS_MAX-1:0] label;
      axis_bits = int'(i_side.cfg[l].bits);
      index = (int'($signed(i_survivors[best].path[l])) + (1 << axis_bits) - 1) / 2;
      label = axis_bits_t'(GRAY_TABLE[index%PAM_MAX]);
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        bits[l][k] = (k < axis_bits) ? label[axis_bits-1-k] : 1'b0;
      end
    end
    best_bits_nxt = lane_bits(bits, i_side.cfg);
    exempt_nxt = lane_bits(found_r[1] & negative, side_r[ABS_STAGE-2].cfg);
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      best_bits_r[0] <= best_bits_nxt;
      for (int stage = 1; stage < LLR_DEPTH; stage++) best_bits_r[stage] <= best_bits_r[stage-1];
      exempt_r[0] <= exempt_nxt;
      for (int stage = 1; stage <= LLR_DEPTH - ABS_STAGE; stage++) exempt_r[stage] <= exempt_r[stage-1];
    end
  end

  always_comb begin
    signs_agree = 1'b1;
    for (int b = 0; b < LLR_TKEEP_W; b++) begin
      if (o_beat.keep[b] && o_beat.llr[LLR_W*b+:LLR_W] != '0 && !exempt_r[LLR_DEPTH-ABS_STAGE][b] &&
          o_beat.llr[LLR_W*b+LLR_W-1] != best_bits_r[LLR_DEPTH-1][b])
        signs_agree = 1'b0;
    end
  end

`ifndef FORMAL
  a_survivors_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[DELTA_STAGE-1] && unweighted |-> sorted_r[DELTA_STAGE-1]);

  a_llr_sign_best :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> signs_agree);
`endif

  // one-expression forms
  assert property (@(posedge i_clk) !i_rst_n || !valid_r[DELTA_STAGE-1] || !unweighted || sorted_r[DELTA_STAGE-1]);
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || signs_agree);
  assert property (@(posedge i_clk) !i_rst_n || !valid_r[AP_STAGE-2] ||
                   (read_r && read_slot_r == side_r[AP_STAGE-2].ap_slot));
`endif

endmodule
