package hsd_sqr_pkg;

  import hsd_pkg::*;

  // working formats, elements and column norms one bit wider at eight chains
  localparam int ELEM_W = N_RX > 4 ? 19 : 18;
  localparam int ELEM_FRAC = 4;
  localparam int COEF_W = 18;
  localparam int COEF_FRAC = 16;
  localparam int COEF_ONE = 1 << COEF_FRAC;
  localparam int PROD_W = ELEM_W + COEF_W;
  localparam int NORM_W = N_RX > 4 ? 35 : 34;
  localparam int PAIR_W = 38;

  // reciprocal square root
  localparam int RS_U_W = 18;
  localparam int RS_Y_W = 18;
  localparam int RS_S_W = 18;
  localparam int RS_T_W = 5;
  localparam int RS_INDEX_W = 8;
  localparam int RS_D_W = 13;
  localparam int NV_RSQRT_W = 18;

  // sigma^2 = nv_eff << 12 in lsb^2/256
  localparam int NV_SQUARE_SHIFT = 12;

  // stage counts
  localparam int NEWTON_DEPTH = 5;
  localparam int RSQRT_DEPTH = NEWTON_DEPTH + 4;
  localparam int SCALE_DEPTH = 3;
  localparam int ROT_COMPLEX_DEPTH = 4;
  localparam int ROT_REAL_DEPTH = 3;
  localparam int ROT_NOISE_DEPTH = 2;
  localparam int NOISE_DEPTH = RSQRT_DEPTH + 2;
  localparam int SORT_DEPTH = 2;
  localparam int DOWNDATE_DEPTH = 3;

  // register copies of the rotation coefficients, each loading at most COPY_LOADS multipliers
  localparam int COPY_LOADS = 16;
  localparam int COMPLEX_LOADS = 4;
  localparam int REAL_LOADS = 4;
  localparam int NOISE_LOADS = 2;

  function automatic int coef_copies(input int rotations, input int loads);
    return (rotations * loads + COPY_LOADS - 1) / COPY_LOADS;
  endfunction

  function automatic int copy_of(input int rotation, input int rotations, input int copies);
    return rotation * copies / rotations;
  endfunction

  // squares, pair norms, rsqrt, coefficients, the rotation steps and the noise row
  function automatic int column_depth(input int n_rx);
    return 3 + RSQRT_DEPTH + SCALE_DEPTH + ROT_COMPLEX_DEPTH + ($clog2(n_rx) - 1) * ROT_REAL_DEPTH + ROT_NOISE_DEPTH;
  endfunction

  typedef struct packed {
    logic signed [ELEM_W-1:0] im;
    logic signed [ELEM_W-1:0] re;
  } elem_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] im;
    logic signed [COEF_W-1:0] re;
  } coef_t;

  typedef struct packed {
    logic [NV_W-1:0]   nv_eff;
    logic [RS_S_W-1:0] sqrt_mant;
    logic [RS_T_W-1:0] sqrt_shift;
  } noise_t;

  // record under construction and its overflow flag
  typedef struct packed {
    logic    overflow;
    record_t record;
  } carry_t;

  function automatic int norm_depth(input int n_rx);
    return 2 + $clog2(2 * n_rx);
  endfunction

  function automatic int sort_depth(input int n_stream, input int column);
    return (column < n_stream - 1) ? SORT_DEPTH : 0;
  endfunction

  // merge, and the downdate beside it while a later sort needs the norms
  function automatic int post_depth(input int n_stream, input int column);
    return (column < n_stream - 2) ? DOWNDATE_DEPTH : 1;
  endfunction

  function automatic int sqr_depth(input int n_rx, input int n_stream);
    int depth;
    depth = 1 + NOISE_DEPTH;
    for (int column = 0; column < n_stream; column++) begin
      depth += sort_depth(n_stream, column) + column_depth(n_rx) + post_depth(n_stream, column);
    end
    return depth;
  endfunction

`ifndef SYNTHESIS
  // shared by the rotation checks
  function automatic real elem_energy(input elem_t value);
    return real'(int'(value.re)) * real'(int'(value.re)) + real'(int'(value.im)) * real'(int'(value.im));
  endfunction

  // the pair energy scales by the coefficient energy over 2^32, and rounding moves the pair by at most 1
  function automatic logic pair_energy_kept(input real gain, input real energy_in, input elem_t upper,
                                            input elem_t lower);
    real expected;
    real actual;
    expected = $sqrt(gain * energy_in / 4294967296.0);
    actual   = $sqrt(elem_energy(upper) + elem_energy(lower));
    return actual <= expected + 1.001 && actual >= expected - 1.001;
  endfunction
`endif

endpackage
