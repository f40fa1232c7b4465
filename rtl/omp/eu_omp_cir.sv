// CIR entries of both channels in flight, sent in channel order with the last entry of a block flagged.
module eu_omp_cir #(
    parameter  eu_pkg::eu_cfg_t Cfg       = eu_pkg::EuCfgDefault,
    localparam int unsigned     PathWidth = $clog2(Cfg.MaxPaths),
    localparam int unsigned     Contexts  = eu_omp_pkg::Contexts
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,  // mode.cir_enable
    input logic abort_i,
    input logic finish_i,  // block ending
    input eu_omp_pkg::ctx_state_e [Contexts-1:0] state_i,
    input logic [Contexts-1:0][2:0] ch_i,
    input logic [Contexts-1:0] cir_done_i,
    input logic [Contexts-1:0][PathWidth:0] index_i,
    input logic [Contexts-1:0][PathWidth:0] chosen_i,
    input logic [Contexts-1:0][eu_omp_pkg::AtomWidth-1:0] atom_i,  // atom at index_i
    input eu_omp_pkg::cplx_float_t [Contexts-1:0] gain_i,  // gain at index_i
    input logic signed [Contexts-1:0][7:0] y_exp_i,
    output logic [Contexts-1:0] step_o,  // entry taken
    output logic pending_o,  // entry in hold
    output eu_pkg::eu_cir_entry_t cir_o,
    input logic cir_ready_i
);

  import eu_pkg::*;
  import eu_omp_pkg::*;

  function automatic eu_float_t scale_float(input eu_float_t value, input logic signed [7:0] shift);
    logic signed [9:0] exponent;
    eu_float_t         result;
    result = value;
    if (value.exp == '0) return value;
    exponent = 10'(value.exp) + 10'(shift);
    if (exponent <= 0) return FloatZero;
    if (exponent > 254) begin
      result.exp  = 8'd254;
      result.frac = '1;
    end else begin
      result.exp = 8'(exponent);
    end
    return result;
  endfunction

  // ORDER
  // A context waits while the other one still owes the entries of a lower
  // channel. The entry in hold goes out once the next one is known, so the
  // last entry of the block can carry its flag.
  eu_cir_entry_t                hold_q;
  logic                         send;
  logic                         fire;
  logic                         more;
  logic                         ctx;
  logic          [Contexts-1:0] turn;

  always_comb begin
    more = 1'b0;
    ctx  = 1'b0;
    for (int c = 0; c < Contexts; c++) begin
      turn[c] = !((state_i[1-c] != CtxIdle) && !cir_done_i[1-c] && (ch_i[1-c] < ch_i[c]));
      if (state_i[c] == CtxCir && turn[c] && index_i[c] < chosen_i[c] && enable_i && !abort_i) begin
        more = 1'b1;
        ctx  = 1'(c);
      end
    end
  end

  // The entry leaves through an output register, so cir_o comes from flops.
  eu_cir_entry_t out_q;
  logic          out_free;

  assign out_free  = !out_q.valid || cir_ready_i;
  assign send      = hold_q.valid && (more || finish_i);
  assign fire      = send && out_free;
  assign pending_o = hold_q.valid || out_q.valid;
  assign cir_o     = out_q;

  always_comb begin
    step_o      = '0;
    step_o[ctx] = more && (!hold_q.valid || fire);
  end

  // HOLD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      if (more && (!hold_q.valid || fire)) begin
        hold_q <= '{
            valid: 1'b1,
            ch: ch_i[ctx],
            delay: atom_i[ctx],
            gain_re: scale_float(gain_i[ctx].re, y_exp_i[ctx]),
            gain_im: scale_float(gain_i[ctx].im, y_exp_i[ctx]),
            last: 1'b0
        };
      end
      if (finish_i && (fire || abort_i)) hold_q.valid <= 1'b0;
    end
  end

  // OUTPUT
  // An abort withdraws an entry that is not yet taken, as the hold does.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      if (out_free) begin
        out_q       <= hold_q;
        out_q.valid <= fire;
        out_q.last  <= finish_i;
      end
      if (abort_i && !(out_q.valid && cir_ready_i)) out_q.valid <= 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(state_i[0] == CtxCir && state_i[1] == CtxCir && turn[0] && turn[1] && enable_i &&
      !abort_i && chosen_i[0] != '0 && chosen_i[1] != '0))
  else $error("two channels send CIR entries at once");

  a_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      cir_o.valid && !cir_ready_i && !abort_i
  ) || (cir_o.valid && $stable(
      cir_o
  )))
  else $error("CIR entry changed before it was taken");

  a_no_send_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(more && finish_i))
  else $error("CIR entry found while the block is finishing");

  a_one_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(step_o))
  else $error("two CIR steps in one cycle");
`endif

endmodule
