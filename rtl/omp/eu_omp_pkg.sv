// Types and arithmetic helpers shared by the OMP channel estimator.
package eu_omp_pkg;

  import eu_pkg::eu_float_t;

  localparam int unsigned Lanes = 8;
  localparam int unsigned PhaseWidth = 15;  // O N at most 2^15
  localparam int unsigned CoefWidth = 18;
  localparam int unsigned AccWidth = 40;
  localparam int unsigned SumWidth = 44;
  localparam int unsigned AtomWidth = 14;
  localparam int unsigned Contexts = 2;  // channels in flight
  localparam int unsigned GainGuardBits = 2;  // fixed-point gain bits below the H exponent
  localparam int unsigned DependentLog2 = 8;  // new diagonal below 2^-8 P stops the pursuit

  typedef logic signed [CoefWidth-1:0] coef_t;

  typedef struct packed {
    coef_t re;
    coef_t im;
  } cplx_coef_t;

  typedef struct packed {
    eu_float_t re;
    eu_float_t im;
  } cplx_float_t;

  // MAC PASSES
  typedef enum logic [1:0] {
    PassGram  = 2'd0,  // sum over pilots of conj(a_i) a_new
    PassCorr  = 2'd1,  // sum over pilots of conj(a_new) r
    PassResid = 2'd2,  // r = y - A x at every pilot
    PassSynth = 2'd3   // H at every subcarrier
  } pass_e;

  // CONTEXT STEPS
  typedef enum logic [3:0] {
    CtxIdle,
    CtxLoad,
    CtxPrep,
    CtxFft,
    CtxColumn,
    CtxQr,
    CtxScale,
    CtxResid,
    CtxCir,
    CtxSynth,
    CtxInfo
  } ctx_state_e;

  // FLOATING POINT HELPERS
  localparam eu_float_t FloatZero = '0;

  // Signed integer times 2^scale, rounded to nearest even.
  function automatic eu_float_t int_to_float(input logic signed [SumWidth-1:0] value,
                                             input logic signed [9:0] scale);
    logic        [SumWidth-1:0] magnitude;
    logic        [SumWidth-1:0] normal;
    int                         lead;
    logic        [        23:0] mantissa;
    logic                       guard;
    logic                       sticky;
    logic signed [        11:0] exponent;
    eu_float_t                  result;

    magnitude = value[SumWidth-1] ? SumWidth'(-value) : SumWidth'(value);
    result = FloatZero;
    if (magnitude == '0) return result;
    lead = 0;
    for (int bit_index = 0; bit_index < SumWidth; bit_index++) begin
      if (magnitude[bit_index]) lead = bit_index;
    end
    normal   = magnitude << (SumWidth - 1 - lead);
    mantissa = normal[SumWidth-1-:24];
    guard    = normal[SumWidth-25];
    sticky   = |normal[SumWidth-26:0];
    exponent = 12'(lead) + 12'(scale) + 12'sd127;
    if (guard && (sticky || mantissa[0])) begin
      if (mantissa == '1) begin
        mantissa = 24'h800000;
        exponent = exponent + 1'b1;
      end else begin
        mantissa = mantissa + 1'b1;
      end
    end
    if (exponent <= 0) return result;
    if (exponent > 254) begin
      exponent = 12'sd254;
      mantissa = '1;
    end
    result.sign = value[SumWidth-1];
    result.exp  = 8'(exponent);
    result.frac = mantissa[22:0];
    return result;
  endfunction

  // Float times 2^-shift to a signed fixed-point value, rounded, saturated.
  function automatic coef_t float_to_fixed(input eu_float_t value, input logic signed [9:0] point);
    logic signed [         10:0] shift;
    logic        [         47:0] scaled;
    logic        [         23:0] rounded;
    logic signed [CoefWidth-1:0] limit;

    // value = 1.f 2^(exp - 127), result = value 2^-point
    limit = {1'b0, {(CoefWidth - 1) {1'b1}}};
    if (value.exp == '0) return '0;
    shift = 11'(23) - (11'(value.exp) - 11'sd127 - 11'(point));
    if (shift <= 0) return value.sign ? -limit : limit;
    if (shift > 25) return '0;
    scaled  = {1'b1, value.frac, 24'd0} >> shift;
    rounded = scaled[47:24] + 24'(scaled[23]);
    if (rounded > 24'(limit)) rounded = 24'(limit);
    return value.sign ? -coef_t'(rounded) : coef_t'(rounded);
  endfunction

  // Order of two non-negative floats.
  function automatic logic float_less(input eu_float_t a, input eu_float_t b);
    return {a.exp, a.frac} < {b.exp, b.frac};
  endfunction

  // Unbiased exponent of the larger part of a complex float, -128 for zero.
  function automatic logic signed [9:0] cplx_exponent(input cplx_float_t value);
    logic [7:0] larger;
    larger = (value.re.exp > value.im.exp) ? value.re.exp : value.im.exp;
    if (larger == '0) return -10'sd128;
    return 10'(larger) - 10'sd127;
  endfunction

endpackage
