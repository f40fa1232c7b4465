// Number formats and helpers shared by the combiner stages.
package eu_comb_pkg;

  import eu_pkg::*;

  // WIDTHS
  localparam int unsigned ExpWidth = 12;  // block exponents
  localparam int unsigned WeightWidth = 20;  // per-channel weight mantissa
  localparam int unsigned WeightShift = 12;  // fraction bits dropped from every weighted term
  localparam int unsigned AccWidth = 43;  // weighted sums over the channels of a bin
  localparam int unsigned UWidth = 24;  // equalized symbol in constellation units
  localparam int unsigned UFrac = 14;
  localparam int unsigned LlrPerBin = 6;
  localparam int unsigned FloatInWidth = 56;  // widest integer turned into a float

  typedef logic signed [ExpWidth-1:0] bexp_t;
  // Channel weight mant * 2^-shift relative to the block exponent.
  typedef struct packed {
    logic [WeightWidth-1:0] mant;
    logic [5:0]             shift;
  } weight_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic [AccWidth-1:0] den_t;
  typedef logic signed [UWidth-1:0] ufix_t;
  typedef logic signed [7:0] llr_t;

  typedef struct packed {
    acc_t num_re;
    acc_t num_im;
    den_t den;
  } bin_sums_t;

  // One bin of LLRs for the packer, or the end-of-job marker.
  typedef struct packed {
    logic [LlrPerBin-1:0][7:0] llr;
    logic [2:0]                count;
    logic                      marker;
  } llr_group_t;

  // INTEGER TO FLOAT
  // Split in two steps, leading zeros then normalization, so a caller can register between them.
  localparam int unsigned LzWidth = $clog2(FloatInWidth + 1);
  localparam int unsigned LzGroup = 8;
  localparam int unsigned LzGroups = FloatInWidth / LzGroup;

  typedef logic [LzWidth-1:0] lz_t;

  function automatic lz_t leading_zeros(input logic [FloatInWidth-1:0] mag);
    logic        [LzGroups-1:0] group_set;
    int unsigned                group;
    logic        [ LzGroup-1:0] bits;
    int unsigned                inner;
    for (int g = 0; g < LzGroups; g++) group_set[g] = |mag[g*LzGroup+:LzGroup];
    group = 0;
    for (int g = 0; g < LzGroups; g++) begin
      if (group_set[g]) group = g;
    end
    bits  = mag[group*LzGroup+:LzGroup];
    inner = LzGroup - 1;
    for (int i = 0; i < LzGroup; i++) begin
      if (bits[i]) inner = LzGroup - 1 - i;
    end
    if (group_set == '0) return lz_t'(FloatInWidth);
    return lz_t'((LzGroups - 1 - group) * LzGroup + inner);
  endfunction

  // Gives sign * mag * 2^scale, truncated, zero for mag = 0 or underflow,
  // and the largest finite value on overflow.
  function automatic eu_float_t normalize(input logic [FloatInWidth-1:0] mag, input lz_t lz,
                                          input logic sign, input logic signed [ExpWidth:0] scale);
    eu_float_t                      result;
    logic        [FloatInWidth-1:0] norm;
    logic signed [    ExpWidth+1:0] exponent;
    norm = mag << lz;
    exponent = (ExpWidth + 2)'(127 + FloatInWidth - 1) - (ExpWidth + 2)'(lz)
        + (ExpWidth + 2)'(scale);
    result.sign = sign;
    result.frac = norm[FloatInWidth-2-:23];
    result.exp = exponent[7:0];
    if (mag == '0 || exponent < 1) begin
      result = '0;
    end else if (exponent > 254) begin
      result.exp  = 8'd254;
      result.frac = '1;
    end
    return result;
  endfunction

  // FLOAT TO FIXED
  // Rounds to UFrac fraction bits and saturates to the UWidth range.
  function automatic ufix_t float_to_fixed(input eu_float_t value);
    logic      [    23:0] mant;
    int signed            shift;
    logic      [UWidth:0] mag;
    ufix_t                result;

    mant  = {1'b1, value.frac};
    shift = 127 + 23 - UFrac - int'(value.exp);
    if (value.exp == '0 || shift > 24) begin
      mag = '0;
    end else if (shift < 1) begin
      mag = (UWidth + 1)'({1'b0, {(UWidth - 1) {1'b1}}});
    end else begin
      mag = (UWidth + 1)'((25'(mant) + (25'd1 << (shift - 1))) >> shift);
      if (mag > (UWidth + 1)'({1'b0, {(UWidth - 1) {1'b1}}})) begin
        mag = (UWidth + 1)'({1'b0, {(UWidth - 1) {1'b1}}});
      end
    end
    result = value.sign ? -ufix_t'(mag) : ufix_t'(mag);
    return result;
  endfunction

endpackage
