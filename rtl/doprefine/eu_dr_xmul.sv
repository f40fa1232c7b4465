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

  logic [1:0] stage_valid;
  logic       room;
  logic       take;

  // The queue reserves an entry for every product in the pipeline, so the forward result is
  // taken without regard to the transform input.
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

  always_ff @(posedge clk_i) begin
    if (take) begin
      ac_q <= y_i.re * $signed(r_i[15:0]);
      bd_q <= y_i.im * $signed(r_i[31:16]);
      bc_q <= y_i.im * $signed(r_i[15:0]);
      ad_q <= y_i.re * $signed(r_i[31:16]);
    end

    // sum
    if (stage_valid[0]) begin
      re_q <= sum_t'(ac_q) + sum_t'(bd_q);
      im_q <= sum_t'(bc_q) - sum_t'(ad_q);
    end

    // round
    if (stage_valid[1]) begin
      rounded_q.re <= round_part(re_q);
      rounded_q.im <= round_part(im_q);
    end
  end

  // QUEUE
  eu_dr_xqueue #(
      .data_t(cplx18_t),
      .Stages(3),
      .Depth (Depth)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .take_i       (take),
      .room_o       (room),
      .stage_valid_o(stage_valid),
      .data_i       (rounded_q),
      .valid_o      (p_valid_o),
      .ready_i      (p_ready_i),
      .data_o       (p_o),
      .empty_o      (empty_o)
  );

endmodule
