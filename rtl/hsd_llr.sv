module hsd_llr
  import hsd_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_freeze,
    input  logic                   i_valid,
    input  survivor_t [K_BEST-1:0] i_survivors,
    input  llr_side_t              i_side,
    input  logic                   i_tree_overflow,
    output logic                   o_valid,
    output llr_beat_t              o_beat
);

  localparam int N_RIVAL = K_BEST - 1;

  // delta times the scale mantissa in three pieces of delta, low to high
  localparam int PIECE_W = 16;
  localparam int TOP_PIECE_W = PD_W - 2 * PIECE_W;
  localparam int PIECE_PRODUCT_W = PIECE_W + LLR_SCALE_MANT_W;
  localparam int TOP_PRODUCT_W = TOP_PIECE_W + LLR_SCALE_MANT_W;
  localparam int LOW_SUM_W = PIECE_PRODUCT_W + 1;
  localparam int HIGH_SUM_W = TOP_PRODUCT_W + 1;
  localparam int PRESHIFT = LLR_SCALE_BIAS - 1;
  localparam int SHIFTED_W = PD_W + LLR_SCALE_MANT_W - PRESHIFT;
  localparam int COARSE_STEP = 8;
  localparam int HALF_W = LLR_W + 1;
  localparam int MAG_W = LLR_W - 1;
  localparam int GRAY_INDEX_W = $clog2($size(GRAY_TABLE));

  // stages holding each result
  localparam int PRODUCT_STAGE = 5;
  localparam int COARSE_STAGE = 8;
  localparam int MAG_STAGE = 10;
  localparam int LANE_STAGE = 11;
  localparam int OUT_PAD = LLR_DEPTH - LANE_STAGE;
  localparam int SIDE_DELAY = LANE_STAGE - 1;
  localparam int SCALE_DELAY = COARSE_STAGE;

  typedef logic [BITS_AXIS_MAX-1:0] axis_bits_t;
  typedef logic [N_RIVAL-1:0] rival_t;
  typedef logic [LLR_W-1:0] llr_t;
  typedef logic [PD_W-1:0] distance_t;
  typedef logic [LLR_SCALE_MANT_W-1:0] mantissa_t;

  logic                                                                 enable;
  logic       [  LLR_DEPTH-1:0]                                         valid_r;
  llr_side_t                                                            side_r           [   SIDE_DELAY];
  logic       [ LANE_STAGE-1:0]                                         overflow_r;
  logic       [ LANE_STAGE-2:0]                                         best_valid_r;
  llr_scale_t                                                           scale_r          [  SCALE_DELAY];

  axis_bits_t [     K_BEST-1:0][      N_LEVEL-1:0]                      label_nxt;
  axis_bits_t [     K_BEST-1:0][      N_LEVEL-1:0]                      label_r;
  logic       [     K_BEST-1:0]                                         survivor_valid_r;
  logic       [     K_BEST-1:0][         PD_W-1:0]                      distance_r       [            2];

  rival_t     [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0]                      rival_nxt;
  rival_t     [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0]                      rival_r;
  axis_bits_t [    N_LEVEL-1:0]                                         found_nxt;
  axis_bits_t [    N_LEVEL-1:0]                                         found_r          [MAG_STAGE - 2];
  axis_bits_t [    N_LEVEL-1:0]                                         sign_r           [MAG_STAGE - 2];

  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][           PD_W-1:0] counter_nxt;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][           PD_W-1:0] counter_r;

  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][           PD_W-1:0] delta_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][PIECE_PRODUCT_W-1:0] low_product_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][PIECE_PRODUCT_W-1:0] middle_product_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][  TOP_PRODUCT_W-1:0] high_product_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][      LOW_SUM_W-1:0] low_sum_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][  TOP_PRODUCT_W-1:0] high_product_2_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][      SHIFTED_W-1:0] shifted_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][      SHIFTED_W-1:0] coarse_r;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][          LLR_W-1:0] fine_nxt;
  logic       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0][          LLR_W-1:0] fine_r;
  axis_bits_t [    N_LEVEL-1:0]                                         large_nxt;
  axis_bits_t [    N_LEVEL-1:0]                                         large_r;

  llr_t       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0]                      axis_llr_nxt;
  llr_t       [    N_LEVEL-1:0][BITS_AXIS_MAX-1:0]                      axis_llr_r;
  axis_bits_t [    N_LEVEL-1:0]                                         axis_clip_r;
  axis_bits_t [    N_LEVEL-1:0]                                         axis_limit_nxt;
  axis_bits_t [    N_LEVEL-1:0]                                         axis_limit_r;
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
  llr_beat_t                                                            beat_r           [      OUT_PAD];

  // One copy per level of the best distance and of the scale mantissa, each
  // read by one level's subtractors or multipliers. A single register would
  // drive every product of the stage and miss the clock on its fan-out.
  (* dont_touch = "true" *)distance_t  [    N_LEVEL-1:0]                                         best_copy_r;
  (* dont_touch = "true" *)mantissa_t  [    N_LEVEL-1:0]                                         mantissa_copy_r;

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
      side_r[0] <= i_side;
      overflow_r <= {overflow_r[LANE_STAGE-2:0], i_side.overflow | i_tree_overflow};
      best_valid_r <= {best_valid_r[LANE_STAGE-3:0], i_survivors[0].valid};
      for (int s = 1; s < SIDE_DELAY; s++) begin
        side_r[s] <= side_r[s-1];
      end
      scale_r[0] <= i_side.scale;
      for (int s = 1; s < SCALE_DELAY; s++) begin
        scale_r[s] <= scale_r[s-1];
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
      label_r <= label_nxt;
      for (int r = 0; r < K_BEST; r++) begin
        survivor_valid_r[r] <= i_survivors[r].valid;
        distance_r[0][r] <= i_survivors[r].pd;
      end
      distance_r[1] <= distance_r[0];
    end
  end

  // stage 2: first valid survivor that disagrees with survivor 0
  always_comb begin
    rival_t differs;
    logic   seen;
    for (int l = 0; l < N_LEVEL; l++) begin
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        for (int r = 1; r < K_BEST; r++) begin
          differs[r-1] = survivor_valid_r[r] && (label_r[r][l][BITS_AXIS_MAX-1-k] != label_r[0][l][BITS_AXIS_MAX-1-k]);
        end
        seen = 1'b0;
        for (int r = 0; r < N_RIVAL; r++) begin
          rival_nxt[l][k][r] = differs[r] && !seen;
          seen = seen || differs[r];
        end
        found_nxt[l][k] = |differs;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      rival_r <= rival_nxt;
      found_r[0] <= found_nxt;
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          sign_r[0][l][k] <= label_r[0][l][BITS_AXIS_MAX-1-k];
        end
      end
      for (int s = 1; s < MAG_STAGE - 2; s++) begin
        found_r[s] <= found_r[s-1];
        sign_r[s]  <= sign_r[s-1];
      end
    end
  end

  // stage 3: counter-hypothesis distance
  always_comb begin
    for (int l = 0; l < N_LEVEL; l++) begin
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        counter_nxt[l][k] = '0;
        for (int r = 1; r < K_BEST; r++) begin
          counter_nxt[l][k] = counter_nxt[l][k] | (rival_r[l][k][r-1] ? distance_r[1][r] : '0);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      counter_r   <= counter_nxt;
      best_copy_r <= {N_LEVEL{distance_r[1][0]}};
    end
  end

  // stage 4: distance difference, never negative for a sorted list
  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          delta_r[l][k] <= counter_r[l][k] - best_copy_r[l];
        end
      end
      mantissa_copy_r <= {N_LEVEL{scale_r[PRODUCT_STAGE-3].mantissa}};
    end
  end

  // stage 5: delta times the scale mantissa in three pieces
  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          low_product_r[l][k] <= delta_r[l][k][PIECE_W-1:0] * mantissa_copy_r[l];
          middle_product_r[l][k] <= delta_r[l][k][2*PIECE_W-1:PIECE_W] * mantissa_copy_r[l];
          high_product_r[l][k] <= delta_r[l][k][PD_W-1:2*PIECE_W] * mantissa_copy_r[l];
        end
      end
    end
  end

  // stage 6: low and middle pieces, the low piece's own low bits never reach the result
  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          low_sum_r[l][k] <= LOW_SUM_W'(middle_product_r[l][k]) + LOW_SUM_W'(low_product_r[l][k] >> PIECE_W);
          high_product_2_r[l][k] <= high_product_r[l][k];
        end
      end
    end
  end

  // stage 7: high piece, and the fixed part of the shift
  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          shifted_r[l][k] <= SHIFTED_W'({HIGH_SUM_W'(high_product_2_r[l][k]) + HIGH_SUM_W'(low_sum_r[l][k] >> PIECE_W),
                                         low_sum_r[l][k][PIECE_W-1:0]} >> (PRESHIFT - PIECE_W));
        end
      end
    end
  end

  // stage 8: coarse variable shift
  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int l = 0; l < N_LEVEL; l++) begin
        for (int k = 0; k < BITS_AXIS_MAX; k++) begin
          coarse_r[l][k] <= shifted_r[l][k] >> (scale_r[COARSE_STAGE-2].exponent & ~LLR_SCALE_EXP_W'(COARSE_STEP - 1));
        end
      end
    end
  end

  // stage 9: fine variable shift, keeping one bit below the rounding point
  always_comb begin
    logic [SHIFTED_W-1:0] fine;
    for (int l = 0; l < N_LEVEL; l++) begin
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        fine = coarse_r[l][k] >> scale_r[COARSE_STAGE-1].exponent[$clog2(COARSE_STEP)-1:0];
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

  // stage 10: round, limit to 1..127, clip, sign
  assign clip_value = (side_r[MAG_STAGE-2].clip == '0) ? MAG_W'(1) : side_r[MAG_STAGE-2].clip;

  always_comb begin
    logic [HALF_W-1:0] half;
    logic [ MAG_W-1:0] magnitude;
    for (int l = 0; l < N_LEVEL; l++) begin
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        half = (HALF_W'(fine_r[l][k]) + HALF_W'(1)) >> 1;
        axis_limit_nxt[l][k] = found_r[MAG_STAGE-3][l][k] && (large_r[l][k] || half > HALF_W'(LLR_MAX));
        if (large_r[l][k] || half > HALF_W'(LLR_MAX)) begin
          magnitude = MAG_W'(LLR_MAX);
        end else if (half == '0) begin
          magnitude = MAG_W'(1);
        end else begin
          magnitude = MAG_W'(half);
        end
        if (!found_r[MAG_STAGE-3][l][k]) begin
          magnitude = clip_value;
        end
        axis_llr_nxt[l][k] = sign_r[MAG_STAGE-3][l][k] ? -LLR_W'(magnitude) : LLR_W'(magnitude);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      axis_llr_r   <= axis_llr_nxt;
      axis_clip_r  <= ~found_r[MAG_STAGE-3];
      axis_limit_r <= axis_limit_nxt;
    end
  end

  // stage 11: lanes in original stream order
  always_comb begin
    level_cfg_t cfg;
    logic zero;
    logic placed;
    zero = side_r[LANE_STAGE-2].no_channel || !best_valid_r[LANE_STAGE-2];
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

  // stage 12: beat flags, raised only by tones that carry llrs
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
    assert (PRESHIFT >= PIECE_W && TOP_PIECE_W > 0 && TOP_PIECE_W <= PIECE_W)
    else $fatal(1, "distance width or scale bias does not suit the split product");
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

  for (genvar r = 1; r < K_BEST; r++) begin : g_survivor_check
    property p_invalid_last;
      @(posedge i_clk) disable iff (!i_rst_n) i_valid && i_survivors[r].valid |-> i_survivors[r-1].valid;
    endproperty
    a_invalid_last :
    assert property (p_invalid_last);

    property p_sorted;
      @(posedge i_clk) disable iff (!i_rst_n) i_valid && i_survivors[r].valid |-> i_survivors[r].pd >= i_survivors[r-1].pd;
    endproperty
    a_sorted :
    assert property (p_sorted);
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
  // llr signs follow the labels of survivor 0, carried beside the pipeline
  logic [LLR_TKEEP_W-1:0] best_bits_nxt;
  logic [LLR_TKEEP_W-1:0] best_bits_r   [LLR_DEPTH];
  logic                   signs_agree;

  always_comb begin
    best_bits_nxt = '0;
    for (int l = 0; l < N_LEVEL; l++) begin
      int bits;
      int index;
      logic [BITS_AXIS_MAX-1:0] label;
      bits  = int'(i_side.cfg[l].bits);
      index = (int'($signed(i_survivors[0].path[l])) + (1 << bits) - 1) / 2;
      label = axis_bits_t'(GRAY_TABLE[index%PAM_MAX]);
      for (int k = 0; k < bits && k < BITS_AXIS_MAX; k++) begin
        best_bits_nxt[int'(STREAM_W'(i_side.cfg[l].stream))*LANE_LLR+((l%2==1)?bits+k : k)] = label[bits-1-k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      best_bits_r[0] <= best_bits_nxt;
      for (int stage = 1; stage < LLR_DEPTH; stage++) best_bits_r[stage] <= best_bits_r[stage-1];
    end
  end

  always_comb begin
    signs_agree = 1'b1;
    for (int b = 0; b < LLR_TKEEP_W; b++) begin
      if (o_beat.keep[b] && o_beat.llr[LLR_W*b+:LLR_W] != '0 && o_beat.llr[LLR_W*b+LLR_W-1] != best_bits_r[LLR_DEPTH-1][b])
        signs_agree = 1'b0;
    end
  end

`ifndef FORMAL
  a_llr_sign_best :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> signs_agree);
`endif

  // one-expression form
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || signs_agree);
`endif

endmodule
