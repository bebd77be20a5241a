package hsd_pkg;

  // build sizes: the 4-chain build by default, the 8-chain build, and the reduced set only for layout
`ifdef HSD_REDUCED_BUILD
  localparam int N_RX = 2;
  localparam int N_STREAM = 2;
  localparam int K_BEST = 4;
  localparam int N_TONE = 256;
  localparam int PAM_MAX = 4;
`elsif HSD_RX8_BUILD
  localparam int N_RX = 8;
  localparam int N_STREAM = 4;
  localparam int K_BEST = 16;
  localparam int N_TONE = 4096;
  localparam int PAM_MAX = 64;
`else
  localparam int N_RX = 4;
  localparam int N_STREAM = 4;
  localparam int K_BEST = 16;
  localparam int N_TONE = 4096;
  localparam int PAM_MAX = 64;
`endif

  localparam int N_LEVEL = 2 * N_STREAM;
  localparam int STREAM_W = $clog2(N_STREAM);
  localparam int TONE_W = $clog2(N_TONE);
  localparam int SQR_TAG_W = TONE_W + 1;
  localparam int KIDX_W = $clog2(K_BEST);
  localparam int BITS_AXIS_MAX = $clog2(PAM_MAX);
  localparam int BITS_STREAM_MAX = 2 * BITS_AXIS_MAX;

  // port formats
  localparam int SAMPLE_W = 12;
  localparam int CPLX_W = 2 * SAMPLE_W;
  localparam int NV_W = 16;
  localparam int LLR_W = 8;
  localparam int LLR_MAX = 127;

  localparam int CH_TDATA_W = N_RX * N_STREAM * CPLX_W + NV_W;
  localparam int CH_TUSER_W = 1;
  localparam int DATA_TDATA_W = N_RX * CPLX_W;

  localparam int SYMCNT_W = 16;
  localparam int PPDU_NUM_W = 4;
  localparam int PHASE_W = 16;
  localparam int SLOPE_W = 16;
  localparam int DU_SKIP = 0;
  localparam int DU_START = 1;
  localparam int DU_MARK = 2;
  localparam int DU_PPDU = 3;
  localparam int DU_PHASE = 4;
  localparam int DU_SLOPE = DU_PHASE + PHASE_W;
  localparam int DU_SYMBOL = DU_SLOPE + SLOPE_W;
  localparam int DU_PPDU_NUM = DU_SYMBOL + SYMCNT_W;
  localparam int DATA_TUSER_W = DU_PPDU_NUM + PPDU_NUM_W;

  localparam int LANE_LLR = BITS_STREAM_MAX;
  localparam int LANE_W = LANE_LLR * LLR_W;
  localparam int LLR_TDATA_W = N_STREAM * LANE_W;
  localparam int LLR_TKEEP_W = LLR_TDATA_W / 8;

  localparam int USER_W = 8;
  localparam int RU_ENTRIES = 256;
  localparam int RU_IDX_W = $clog2(RU_ENTRIES);

  localparam int LU_TONE = 0;
  localparam int LU_SYMBOL = LU_TONE + TONE_W;
  localparam int LU_USER = LU_SYMBOL + SYMCNT_W;
  localparam int LU_LANE_VALID = LU_USER + N_STREAM * USER_W;
  localparam int LU_RU_IDX = LU_LANE_VALID + N_STREAM;
  localparam int LU_PPDU = LU_RU_IDX + RU_IDX_W;
  localparam int LU_NO_CHANNEL = LU_PPDU + 1;
  localparam int LLR_TUSER_W = LU_NO_CHANNEL + 1;

  // a priori port, the llr port's data layout with a tag in tuser
  localparam int AP_TDATA_W = LLR_TDATA_W;
  localparam int AP_TKEEP_W = LLR_TKEEP_W;
  localparam int AU_TONE = 0;
  localparam int AU_SYMBOL = AU_TONE + TONE_W;
  localparam int AU_PPDU = AU_SYMBOL + SYMCNT_W;
  localparam int AP_TUSER_W = AU_PPDU + PPDU_NUM_W;
  localparam int AP_SLOTS = 512;
  localparam int AP_SLOT_W = $clog2(AP_SLOTS);

  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // chain-count code read back by software, 0 on the 4-chain build as on parts that predate the field
  localparam int CHAINS_W = 2;
  localparam logic [CHAINS_W-1:0] CHAINS_CODE = N_RX == 8 ? 2'd1 : N_RX == 2 ? 2'd2 : 2'd0;

  // constellations
  typedef enum logic [2:0] {
    MOD_BPSK   = 3'd0,
    MOD_QPSK   = 3'd1,
    MOD_QAM16  = 3'd2,
    MOD_QAM64  = 3'd3,
    MOD_QAM256 = 3'd4,
    MOD_QAM1K  = 3'd5,
    MOD_QAM4K  = 3'd6,
    MOD_RSVD   = 3'd7
  } mod_e;

  // the reserved code decodes as 4096-QAM
  function automatic logic [2:0] bits_per_axis(input mod_e modulation, input logic imag_axis);
    case (modulation)
      MOD_BPSK: bits_per_axis = imag_axis ? 3'd0 : 3'd1;
      MOD_QPSK: bits_per_axis = 3'd1;
      MOD_QAM16: bits_per_axis = 3'd2;
      MOD_QAM64: bits_per_axis = 3'd3;
      MOD_QAM256: bits_per_axis = 3'd4;
      MOD_QAM1K: bits_per_axis = 3'd5;
      default: bits_per_axis = 3'd6;
    endcase
  endfunction

  // column scale 1/sqrt(Es) per constellation, unsigned Q1.17
  localparam int KMOD_W = 18;
  localparam int KMOD_FRAC = 17;
  localparam logic [KMOD_W-1:0] KMOD_TABLE[8] = '{
      18'd131072,
      18'd92682,
      18'd41449,
      18'd20225,
      18'd10053,
      18'd5019,
      18'd2509,
      18'd2509
  };

  // inverse column scale sqrt(Es), unsigned Q6.10
  localparam int IKMOD_W = 16;
  localparam int IKMOD_FRAC = 10;
  localparam logic [IKMOD_W-1:0] IKMOD_TABLE[8] = '{
      16'd1024,
      16'd1448,
      16'd3238,
      16'd6636,
      16'd13351,
      16'd26742,
      16'd53503,
      16'd53503
  };

  // per-axis gray label of PAM index i (0 = most negative symbol), b0 is the msb
  // of the low bits_per_axis bits, which holds for every constellation. The table
  // keeps all 64 labels at every build size, and a smaller build reads its prefix.
  localparam logic [5:0] GRAY_TABLE[64] = '{
      6'd0,
      6'd1,
      6'd3,
      6'd2,
      6'd6,
      6'd7,
      6'd5,
      6'd4,
      6'd12,
      6'd13,
      6'd15,
      6'd14,
      6'd10,
      6'd11,
      6'd9,
      6'd8,
      6'd24,
      6'd25,
      6'd27,
      6'd26,
      6'd30,
      6'd31,
      6'd29,
      6'd28,
      6'd20,
      6'd21,
      6'd23,
      6'd22,
      6'd18,
      6'd19,
      6'd17,
      6'd16,
      6'd48,
      6'd49,
      6'd51,
      6'd50,
      6'd54,
      6'd55,
      6'd53,
      6'd52,
      6'd60,
      6'd61,
      6'd63,
      6'd62,
      6'd58,
      6'd59,
      6'd57,
      6'd56,
      6'd40,
      6'd41,
      6'd43,
      6'd42,
      6'd46,
      6'd47,
      6'd45,
      6'd44,
      6'd36,
      6'd37,
      6'd39,
      6'd38,
      6'd34,
      6'd35,
      6'd33,
      6'd32
  };

  // channel record, r one bit wider at eight chains, where two equal full-scale columns reach 2^15 lsb/4
  localparam int R_W = N_RX > 4 ? 17 : 16;
  localparam int R_FRAC = 2;
  localparam int Q_W = 16;
  localparam int Q_FRAC = 14;
  localparam int RECIP_MANT_W = 12;
  localparam int RECIP_EXP_W = 4;
  localparam int PERM_W = 2;
  localparam int N_OFFDIAG = N_STREAM * (N_STREAM - 1) / 2;

  typedef struct packed {
    logic [RECIP_EXP_W-1:0]  exponent;
    logic [RECIP_MANT_W-1:0] mantissa;
  } recip_t;

  typedef struct packed {
    logic signed [R_W-1:0] im;
    logic signed [R_W-1:0] re;
  } r_cplx_t;

  typedef struct packed {
    logic signed [Q_W-1:0] im;
    logic signed [Q_W-1:0] re;
  } q_cplx_t;

  // r_offdiag is row-major over i < j: (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
  typedef struct packed {
    logic [NV_W-1:0]                  noise_var;
    recip_t                           inv_noise;
    logic [N_STREAM-1:0][PERM_W-1:0]  perm;
    q_cplx_t [N_STREAM-1:0][N_RX-1:0] qh;
    r_cplx_t [N_OFFDIAG-1:0]          r_offdiag;
    logic [N_STREAM-1:0][R_W-1:0]     r_diag;
  } record_t;

  localparam int REC_W = $bits(record_t);

  function automatic int offdiag_index(input int row, input int col);
    offdiag_index = row * N_STREAM - (row * (row + 1)) / 2 + (col - row - 1);
  endfunction

  // channel store tiling: two records per word on fakeram 2048x39
  localparam int MACRO_DEPTH = 2048;
  localparam int MACRO_WIDTH = 39;
  localparam int STORE_WORD_W = 2 * REC_W;
  localparam int STORE_DEPTH = N_TONE / 2;
  localparam int STORE_MACROS_PER_BANK =
      ((STORE_WORD_W + MACRO_WIDTH - 1) / MACRO_WIDTH) * ((STORE_DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH);
  // floorplan budget of one bank, the record must not outgrow it
  localparam int STORE_MACRO_BUDGET = N_RX > 4 ? 69 : 42;

  // detection fixed point, in units of the input sample lsb
  localparam int D_FRAC = 8;
  localparam int Z_W = 24;
  localparam int REFF_W = 24;
  localparam int B_W = 26;
  localparam int SYM_W = 7;
  localparam int PD_W = 40;
  localparam logic [PD_W-1:0] PD_SAT = '1;

  // path metric, euclidean distance plus a priori penalty
  localparam int PM_W = 50;
  localparam logic [PM_W-1:0] PM_SAT = '1;

  // a priori gain q3.12, product gain * nv_eff, bit weight q * product * 256
  localparam int GAIN_A_W = 15;
  localparam int AP_WAIT_W = 4;
  localparam int GAIN_A_FRAC = 12;
  localparam int AP_PRODUCT_W = GAIN_A_W + NV_W;
  localparam int AP_MAG_MAX = 127;
  localparam int WEIGHT_SHIFT = 8;
  localparam int WEIGHT_W = 7 + AP_PRODUCT_W + WEIGHT_SHIFT;
  localparam int APEN_W = WEIGHT_W + 3;

  typedef struct packed {
    logic signed [Z_W-1:0] im;
    logic signed [Z_W-1:0] re;
  } z_cplx_t;

  typedef struct packed {
    logic signed [REFF_W-1:0] im;
    logic signed [REFF_W-1:0] re;
  } reff_cplx_t;

  // one tree level, in tree order (level 0 is the real part of sorted column N_STREAM-1)
  typedef struct packed {
    logic [PERM_W-1:0] stream;
    logic [2:0]        bits;
  } level_cfg_t;

  typedef struct packed {
    logic                          valid;
    logic [PM_W-1:0]               pd;
    logic [N_LEVEL-1:0][SYM_W-1:0] path;
  } survivor_t;

  // inverse scaled diagonal, value = mantissa * 2^-(exponent + 12) per lsb/256
  localparam int INVR_EXP_W = 5;

  typedef struct packed {
    logic [INVR_EXP_W-1:0]   exponent;
    logic [RECIP_MANT_W-1:0] mantissa;
  } inv_reff_t;

  // one row of the scaled problem as a level sees it; r_off[j - i - 1] holds
  // column j > i, entries past the last column are zero
  // ap_llr[k] is the a priori byte of bit b_k of the level's axis, 0 past its bits
  typedef struct packed {
    level_cfg_t                          cfg;
    logic signed [Z_W-1:0]               z;
    logic [REFF_W-1:0]                   r_diag;
    reff_cplx_t [N_STREAM-2:0]           r_off;
    inv_reff_t                           inv_r;
    logic [BITS_AXIS_MAX-1:0][LLR_W-1:0] ap_llr;
    logic [AP_PRODUCT_W-1:0]             ap_product;
  } level_row_t;

  // a priori setup of one level, shared by every parent
  typedef struct packed {
    logic [2:0]                             bits;
    logic [BITS_AXIS_MAX-1:0]               hard;
    logic [BITS_AXIS_MAX-1:0][WEIGHT_W-1:0] weight;
  } level_apriori_t;

  // one child of a list
  typedef struct packed {
    logic                    valid;
    logic [PM_W-1:0]         metric;
    logic signed [SYM_W-1:0] symbol;
  } child_t;

  // one ray of a child list: front metric, euclidean increment to the child after it
  typedef struct packed {
    logic [PM_W-1:0]         metric;
    logic [PD_W-1:0]         delta;
    logic signed [SYM_W-1:0] symbol;
    logic [KIDX_W-1:0]       count;
  } ray_t;

  // compact child list after its first two emissions; nearest is the nearest symbol while pending
  typedef struct packed {
    logic   valid;
    logic   up;
    child_t head;
    child_t next;
    child_t nearest;
    ray_t   toward;
    ray_t   away;
  } child_list_t;

  // metric plus a signed term, saturation is sticky
  function automatic logic [PM_W-1:0] metric_add(input logic [PM_W-1:0] metric, input logic signed [PM_W+1:0] term);
    logic signed [PM_W+2:0] sum;
    if (metric == PM_SAT) return PM_SAT;
    sum = $signed({3'b000, metric}) + (PM_W + 3)'(term);
    if (sum < 0) return '0;
    if (sum > $signed({3'b000, PM_SAT})) return PM_SAT;
    return sum[PM_W-1:0];
  endfunction

  // pam index of a symbol, (s + M - 1) / 2
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BITS_AXIS_MAX-1:0] pam_index(input logic signed [SYM_W-1:0] symbol, input logic [2:0] bits);
    logic signed [SYM_W+1:0] index;
    index = ((SYM_W + 2)'(symbol) + (SYM_W + 2)'((1 << bits) - 1)) >>> 1;
    return index[BITS_AXIS_MAX-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic symbol_inside(input logic signed [SYM_W-1:0] symbol, input logic [2:0] bits);
    logic signed [SYM_W+1:0] top;
    top = (SYM_W + 2)'((1 << bits) - 1);
    return bits != 0 && symbol[0] && (SYM_W + 2)'(symbol) <= top && (SYM_W + 2)'(symbol) >= -top;
  endfunction

  // penalty A(s) of a symbol, 0 outside the constellation; bit b_k is label bit bits-1-k
  function automatic logic [APEN_W-1:0] apriori_penalty(input logic signed [SYM_W-1:0] symbol,
                                                        input level_apriori_t setup);
    logic [BITS_AXIS_MAX-1:0] label;
    logic [APEN_W-1:0] total;
    total = '0;
    if (symbol_inside(symbol, setup.bits)) begin
      label = BITS_AXIS_MAX'(GRAY_TABLE[6'(pam_index(symbol, setup.bits))]);
      for (int k = 0; k < BITS_AXIS_MAX; k++) begin
        if (k < int'(setup.bits) && (label[int'(setup.bits)-1-k] != setup.hard[k])) total += APEN_W'(setup.weight[k]);
      end
    end
    return total;
  endfunction

  // one ray step: the front moves by two toward increasing symbols or away from them
  function automatic ray_t ray_step(input ray_t ray, input logic increasing, input logic [PD_W-1:0] r2x8,
                                    input level_apriori_t setup);
    ray_t stepped;
    logic signed [SYM_W-1:0] symbol_after;
    logic signed [PM_W+1:0] term;
    logic [PD_W:0] delta_sum;
    symbol_after = increasing ? ray.symbol + SYM_W'(2) : ray.symbol - SYM_W'(2);
    term = (PM_W + 2)'(ray.delta) + (PM_W + 2)'(apriori_penalty(symbol_after, setup)) -
        (PM_W + 2)'(apriori_penalty(ray.symbol, setup));
    stepped.metric = (ray.delta == PD_SAT) ? PM_SAT : metric_add(ray.metric, term);
    delta_sum = {1'b0, ray.delta} + {1'b0, r2x8};
    stepped.delta = delta_sum[PD_W] ? PD_SAT : delta_sum[PD_W-1:0];
    stepped.symbol = symbol_after;
    stepped.count = ray.count - 1'b1;
    return stepped;
  endfunction

  // which front a list emits next: the nearest symbol while pending, then the rays with children left, least metric,
  // ties to the nearest, then toward, then away
  typedef enum logic [1:0] {
    PICK_NEAR   = 2'd0,
    PICK_TOWARD = 2'd1,
    PICK_AWAY   = 2'd2,
    PICK_NONE   = 2'd3
  } pick_e;

  // verilator lint_off UNUSEDSIGNAL
  function automatic pick_e front_pick(input child_t nearest, input ray_t toward, input ray_t away);
    logic toward_ok;
    logic away_ok;
    toward_ok = toward.count != '0;
    away_ok   = away.count != '0;
    if (nearest.valid && (!toward_ok || nearest.metric <= toward.metric) && (!away_ok || nearest.metric <= away.metric))
      return PICK_NEAR;
    if (toward_ok && (!away_ok || toward.metric <= away.metric)) return PICK_TOWARD;
    if (away_ok) return PICK_AWAY;
    return PICK_NONE;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // llr scale: value = mantissa * 2^-(exponent + LLR_SCALE_BIAS)
  localparam int LLR_SCALE_MANT_W = 16;
  localparam int LLR_SCALE_EXP_W = 6;
  localparam int LLR_SCALE_BIAS = 20;

  typedef struct packed {
    logic [LLR_SCALE_EXP_W-1:0]  exponent;
    logic [LLR_SCALE_MANT_W-1:0] mantissa;
  } llr_scale_t;

  // configuration captured per tone
  localparam int GAIN_W = 16;
  localparam int CLIP_W = 7;
  localparam int DEADLINE_W = 16;

  // ru table entry
  localparam int RU_ENTRY_W = 64;

  typedef struct packed {
    logic [3:0]                      reserved;
    mod_e [N_STREAM-1:0]             modulation;
    logic [N_STREAM-1:0][USER_W-1:0] user;
    logic [1:0]                      streams_minus_one;
    logic                            last;
    logic                            active;
    logic [TONE_W-1:0]               first_tone;
  } ru_entry_t;

  // register positions of the entry fields, the same at every build
  localparam int RU_WORD_W = RU_ENTRY_W / 2;
  localparam int RU_FIRST_TONE = 0;
  localparam int RU_ACTIVE = 12;
  localparam int RU_LAST = 13;
  localparam int RU_STREAMS = 14;
  localparam int RU_STREAMS_W = 2;
  localparam int RU_USER = 16;
  localparam int RU_MOD = 48;
  localparam int RU_MOD_W = 3;
  localparam int RU_RESERVED = 60;
  localparam int RU_RESERVED_W = 4;

  // the stored entry splits where the register words do, so each word has a macro of its own
  localparam int RU_LOW_USERS = (RU_WORD_W - RU_USER) / USER_W;
  localparam int RU_STORED_W = $bits(ru_entry_t);
  localparam int RU_STORED_LOW_W = TONE_W + RU_USER - RU_ACTIVE + USER_W * (N_STREAM < RU_LOW_USERS ? N_STREAM : RU_LOW_USERS);

  // code 7 also decodes as 4096-QAM, so a build that holds 4096-QAM keeps every code
  localparam mod_e MOD_LARGEST = BITS_AXIS_MAX >= 6 ? MOD_RSVD : mod_e'(3'(BITS_AXIS_MAX));

  // register entry to stored entry
  function automatic ru_entry_t ru_entry_from_register(input logic [RU_ENTRY_W-1:0] register);
    ru_entry_t                    entry;
    logic      [RU_STREAMS_W-1:0] streams_minus_one;
    mod_e                         modulation;

    entry = '0;
    entry.first_tone = register[RU_FIRST_TONE+:TONE_W];
    entry.active = register[RU_ACTIVE];
    entry.last = register[RU_LAST];
    entry.reserved = register[RU_RESERVED+:RU_RESERVED_W];

    streams_minus_one = register[RU_STREAMS+:RU_STREAMS_W];
    if (int'(streams_minus_one) >= N_STREAM) streams_minus_one = RU_STREAMS_W'(N_STREAM - 1);
    entry.streams_minus_one = streams_minus_one;

    for (int stream = 0; stream < N_STREAM; stream++) begin
      entry.user[stream] = register[RU_USER+USER_W*stream+:USER_W];
      modulation = mod_e'(register[RU_MOD+RU_MOD_W*stream+:RU_MOD_W]);
      entry.modulation[stream] = int'(modulation) > int'(MOD_LARGEST) ? MOD_LARGEST : modulation;
    end
    return entry;
  endfunction

  // stored entry to register entry, bits the build does not hold read 0
  function automatic logic [RU_ENTRY_W-1:0] ru_entry_to_register(input ru_entry_t entry);
    logic [RU_ENTRY_W-1:0] register;

    register = '0;
    register[RU_FIRST_TONE+:TONE_W] = entry.first_tone;
    register[RU_ACTIVE] = entry.active;
    register[RU_LAST] = entry.last;
    register[RU_STREAMS+:RU_STREAMS_W] = entry.streams_minus_one;
    register[RU_RESERVED+:RU_RESERVED_W] = entry.reserved;

    for (int stream = 0; stream < N_STREAM; stream++) begin
      register[RU_USER+USER_W*stream+:USER_W] = entry.user[stream];
      register[RU_MOD+RU_MOD_W*stream+:RU_MOD_W] = entry.modulation[stream];
    end
    return register;
  endfunction

  // per-tone tag carried beside the data path to egress
  typedef struct packed {
    logic                            no_channel;
    logic                            ppdu_start;
    logic [RU_IDX_W-1:0]             ru_index;
    logic [N_STREAM-1:0]             lane_valid;
    logic [N_STREAM-1:0][USER_W-1:0] user;
    logic [SYMCNT_W-1:0]             symbol;
    logic [TONE_W-1:0]               tone;
    logic                            last_tone;
    logic                            skip;
  } tone_tag_t;

  // tone handed from ingress to rotate at the freeze boundary
  typedef struct packed {
    logic [AP_SLOT_W-1:0]        ap_slot;
    logic [GAIN_A_W-1:0]         ap_gain;
    logic [AP_TDATA_W-1:0]       ap_llr;
    record_t                     record;
    logic                        no_channel;
    logic [CLIP_W-1:0]           clip;
    logic [GAIN_W-1:0]           gain;
    logic [N_STREAM-1:0]         lane_valid;
    logic [1:0]                  streams_minus_one;
    mod_e [N_STREAM-1:0]         modulation;
    logic signed [SLOPE_W-1:0]   slope;
    logic [PHASE_W-1:0]          phase;
    logic [TONE_W-1:0]           tone;
    logic [N_RX-1:0][CPLX_W-1:0] y;
  } tone_job_t;

  // what the llr stage needs, carried beside the tree
  typedef struct packed {
    logic [AP_SLOT_W-1:0]     ap_slot;
    logic [AP_PRODUCT_W-1:0]  ap_product;
    logic                     overflow;
    logic                     no_channel;
    logic [N_STREAM-1:0]      lane_valid;
    logic [CLIP_W-1:0]        clip;
    llr_scale_t               scale;
    level_cfg_t [N_LEVEL-1:0] cfg;
  } llr_side_t;

  typedef struct packed {
    logic                   overflow;
    logic                   clipped;
    logic [LLR_TKEEP_W-1:0] keep;
    logic [LLR_TDATA_W-1:0] llr;
  } llr_beat_t;

  // pipeline depths, from a unit's input register to its output
  localparam int FREEZE_DELAY = 4;
  localparam int INGRESS_DEPTH = 5;
  localparam int ROTATE_DEPTH = 16;
  localparam int ENUM_DEPTH = 19;
  localparam int KBEST_DEPTH = 21;
  localparam int LEVEL_DEPTH = ENUM_DEPTH + KBEST_DEPTH;
  localparam int LLR_DEPTH = 18;
  localparam int EGRESS_DEPTH = 2;
  localparam int EGRESS_FIFO_DEPTH = FREEZE_DELAY + 1;
  localparam int LATENCY = INGRESS_DEPTH + ROTATE_DEPTH + N_LEVEL * LEVEL_DEPTH + LLR_DEPTH + EGRESS_DEPTH;
  localparam int LATENCY_MAX = 400;
  localparam int SQR_DEPTH = N_RX > 4 ? 134 : 122;
  localparam int SQR_DEPTH_MAX = 300;

endpackage
