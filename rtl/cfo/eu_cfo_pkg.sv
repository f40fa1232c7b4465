// Types shared by the residual CFO stage and its sub-modules.
package eu_cfo_pkg;

  localparam int unsigned OffsetWidth = 18;  // candidate offset, 1/256 subcarrier
  localparam int unsigned IndexWidth = 14;  // window sample index
  localparam int unsigned MaxWidth = 17;  // largest |component| of a transform
  localparam int unsigned PowerWidth = 49;  // null-bin power sum of one transform
  localparam int unsigned CountWidth = 14;  // null bins of one transform

  typedef logic signed [OffsetWidth-1:0] offset_t;

  // One evaluation is one channel transformed at one candidate offset.
  typedef struct packed {
    offset_t    offset;
    logic [5:0] cand;      // grid index, 6'h3f for a refinement point
    logic [2:0] ch;
    logic       first_ch;  // first active channel of the point
    logic       last_ch;   // last active channel of the point
    logic       demod;
  } eval_t;

  // Statistics of one transform that the demodulation pass needs again.
  typedef struct packed {
    logic [MaxWidth-1:0] max_mag;
    logic signed [6:0]   exp;
  } chan_stat_t;

  localparam logic [5:0] CandRefine = 6'h3f;

  // Payloads of the port register slices on AR, AW and W
  typedef struct packed {
    eu_pkg::addr_t addr;
    logic [3:0]    len;   // beats minus one
  } ax_t;

  typedef struct packed {
    eu_pkg::data_t data;
    eu_pkg::strb_t strb;
    logic          last;
  } w_beat_t;

endpackage
