// Spectrum product Y conj(R) of the correlation by transforms, rounded to the transform input.
module eu_dr_xmul
  import eu_pkg::*;
#(
    parameter  int unsigned Shift = 15,  // product bits dropped
    localparam int unsigned Depth = 8
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           flush_i,
    // forward transform result and stored spectrum, taken together
    input  logic           y_valid_i,
    output logic           y_ready_o,
    input  cplx18_t        y_i,
    input  logic           r_valid_i,
    output logic           r_ready_o,
    input  logic    [31:0] r_i,        // 16-bit I in 15:0, Q in 31:16
    // rounded product
    output logic           p_valid_o,
    input  logic           p_ready_i,
    output cplx18_t        p_o,
    output logic           empty_o
);

  localparam int unsigned ProdWidth = FftDataWidth + SampleWidth;
  localparam int unsigned SumWidth = ProdWidth + 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic signed [SumWidth-1:0] Half = SumWidth'(1) <<< (Shift - 1);
  localparam logic signed [SumWidth-Shift-1:0] Top = (SumWidth - Shift)'((1 << 17) - 1);

  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  function automatic logic signed [FftDataWidth-1:0] round_part(sum_t value);
    logic signed [SumWidth-Shift-1:0] shifted;
    shifted = (SumWidth - Shift)'((value + Half) >>> Shift);
    if (shifted > Top) begin
      return FftDataWidth'(Top);
    end else if (shifted < -Top) begin
      return FftDataWidth'(-Top);
    end
    return FftDataWidth'(shifted);
  endfunction

  logic [CountWidth-1:0] fifo_count;
  logic                  fifo_full;
  logic                  fifo_empty;
  logic [           2:0] stage_valid_q;
  logic                  room;
  logic                  take;

  // Every product in the pipeline has a queue entry reserved, so the forward result is taken
  // without regard to the transform input.
  assign room = 32'(fifo_count) + 32'(stage_valid_q[0]) + 32'(stage_valid_q[1])
                + 32'(stage_valid_q[2]) < Depth;
  assign y_ready_o = r_valid_i && room;
  assign r_ready_o = y_valid_i && room;
  assign take = y_valid_i && r_valid_i && room;

  // MULTIPLY
  prod_t ac_q;
  prod_t bd_q;
  prod_t bc_q;
  prod_t ad_q;
  sum_t re_q;
  sum_t im_q;
  cplx18_t rounded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else if (flush_i) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[1:0], take};
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      ac_q <= y_i.re * $signed(r_i[15:0]);
      bd_q <= y_i.im * $signed(r_i[31:16]);
      bc_q <= y_i.im * $signed(r_i[15:0]);
      ad_q <= y_i.re * $signed(r_i[31:16]);
    end

    // sum
    if (stage_valid_q[0]) begin
      re_q <= sum_t'(ac_q) + sum_t'(bd_q);
      im_q <= sum_t'(bc_q) - sum_t'(ad_q);
    end

    // round
    if (stage_valid_q[1]) begin
      rounded_q.re <= round_part(re_q);
      rounded_q.im <= round_part(im_q);
    end
  end

  eu_fifo #(
      .Width(2 * FftDataWidth),
      .Depth(Depth)
  ) u_products (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (stage_valid_q[2]),
      .data_i (rounded_q),
      .full_o (fifo_full),
      .pop_i  (p_valid_o && p_ready_i),
      .data_o (p_o),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  assign p_valid_o = !fifo_empty;
  assign empty_o   = fifo_empty && (stage_valid_q == '0);

  // ASSERTIONS
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stage_valid_q[2] && fifo_full))
  else $error("eu_dr_xmul product queue overflow");

endmodule
