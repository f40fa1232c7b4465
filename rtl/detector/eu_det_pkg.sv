// Internal types and helpers of the preamble detector.
package eu_det_pkg;

  import eu_pkg::*;

  // WIDTHS
  localparam int unsigned Lanes = 8;
  localparam int unsigned HistLog2 = 12;  // 4,096 history entries
  localparam int unsigned RowLog2 = HistLog2 - 3;
  localparam int unsigned LenWidth = 13;  // reference length, 64 to 4,096
  localparam int unsigned CorrWidth = 37;  // 4,096 terms of 16x8 complex products
  localparam int unsigned EnergyWidth = 44;  // wrapping cumulative energy
  localparam int unsigned ErefWidth = 32;
  localparam int unsigned SnapLen = 9;  // correlation kept at peak -4 to +4
  localparam int unsigned ExpWidth = 10;
  localparam int unsigned ProfileLen = 64;  // |c|^2 kept from the first crossing on
  localparam int unsigned ProfileLog2 = 6;
  localparam int unsigned LagReach = 32;  // profile alignment lags -32 to +32
  localparam int unsigned CorrRamLog2 = 7;  // circular store of postamble correlations

  typedef logic signed [CorrWidth-1:0] corr_t;
  typedef logic [EnergyWidth-1:0] energy_t;

  typedef struct packed {
    corr_t re;
    corr_t im;
  } cplx_corr_t;

  // Mantissa and exponent, value = man * 2^exp with man[15] set unless zero.
  typedef struct packed {
    logic                       zero;
    logic signed [ExpWidth-1:0] exp;
    logic [15:0]                man;
  } det_float_t;

  // Tag carried by each correlation pass
  typedef struct packed {
    frame_idx_t index;   // frame index of the newest sample
    logic       post;    // 0 preamble, 1 postamble
    logic       energy;  // reference energy pass
    logic       token;   // no correlation, sample marker only
    logic       last;    // last pass of the sample
    energy_t    ex;      // window energy over the reference length
  } det_tag_t;

  // Peak held by a hold tracker
  typedef struct packed {
    frame_idx_t pos;    // reference start position of the peak
    det_float_t power;  // |c|^2
    det_float_t norm;   // E_x * E_ref
    logic       slot;   // packet slot of the first crossing
  } det_peak_t;

  // Correlation at peak -4 to +4, index 0 first, imaginary part in the low half
  typedef logic [SnapLen-1:0][2*CorrWidth-1:0] det_snap_t;

  typedef enum logic [1:0] {
    SrcNone  = 2'd0,
    SrcPre   = 2'd1,
    SrcPost  = 2'd2,
    SrcAlign = 2'd3   // postamble peak moved to the preamble's path
  } det_src_e;

  // Event waiting for fine timing
  typedef struct packed {
    det_kind_e  kind;
    logic       slot;
    det_src_e   src;
    frame_idx_t pos;   // integer time of a timeout
  } det_decision_t;

  // HELPERS
  function automatic det_float_t to_float(input logic [47:0] value);
    det_float_t result;
    int         msb;
    msb = -1;
    for (int i = 0; i < 48; i++) begin
      if (value[i]) begin
        msb = i;
      end
    end
    result.zero = (msb < 0);
    if (msb < 0) begin
      result.exp = '0;
      result.man = '0;
    end else if (msb >= 15) begin
      result.exp = ExpWidth'(msb - 15);
      result.man = 16'(value >> (msb - 15));
    end else begin
      result.exp = ExpWidth'(msb - 15);
      result.man = 16'(value << (15 - msb));
    end
    return result;
  endfunction

  // Normalizes a product of two mantissas, which lies in [2^30, 2^32).
  function automatic det_float_t product_float(
      input logic [31:0] product, input logic signed [ExpWidth-1:0] exp_sum, input logic zero);
    det_float_t result;
    result.zero = zero;
    if (product[31]) begin
      result.man = product[31:16];
      result.exp = exp_sum + ExpWidth'(16);
    end else begin
      result.man = product[30:15];
      result.exp = exp_sum + ExpWidth'(15);
    end
    return result;
  endfunction

  function automatic logic float_ge(input det_float_t a, input det_float_t b);
    if (b.zero) begin
      return 1'b1;
    end else if (a.zero) begin
      return 1'b0;
    end else if (a.exp != b.exp) begin
      return a.exp > b.exp;
    end else begin
      return a.man >= b.man;
    end
  endfunction

  function automatic logic float_gt(input det_float_t a, input det_float_t b);
    return float_ge(a, b) && !(a == b);
  endfunction

  // Signed distance a - b on the wrapping frame index
  function automatic logic signed [FrameIdxWidth-1:0] index_diff(input frame_idx_t a,
                                                                 input frame_idx_t b);
    return $signed(a - b);
  endfunction

endpackage
