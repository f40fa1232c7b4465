// Types shared by the modules of the Doppler refinement pass.
package eu_dr_pkg;

  import eu_pkg::*;

  localparam int unsigned PowExpWidth = 7;
  localparam int unsigned PowManWidth = 24;
  localparam logic [PowExpWidth-1:0] PowZeroExp = '1;  // no power reaches this exponent

  // One span's correlation by transforms
  typedef struct packed {
    logic        post;         // postamble span and reference table
    logic        bank;         // reference bank
    logic [12:0] len;          // reference length L, 64 to 4,096
    logic [11:0] win;          // window W, lags -W to W
    logic [3:0]  nf_log2;      // transform size, eu_refine_nf_log2(L, W)
    ch_mask_t    chan_mask;
    addr_t       span_base;    // channel 0 of the span array in scratch
    logic [31:0] span_stride;
    addr_t       spec_base;    // reference spectrum array in scratch
  } eu_dr_xcorr_cmd_t;

  // Power |c_h(l)|^2 of one channel at one lag. The value is mant * 2^(exp - 23) in units of
  // the exact integer correlation, with the leading one of mant at bit 23; exp = PowZeroExp
  // stands for zero.
  typedef struct packed {
    logic [11:0]            lag;    // span index l + W, 0 to 2W
    logic                   first;  // first channel of the span, written instead of added
    logic                   last;   // last lag of the span's last channel
    logic [PowExpWidth-1:0] exp;
    logic [PowManWidth-1:0] mant;
  } eu_dr_power_t;

endpackage
