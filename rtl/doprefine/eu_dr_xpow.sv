// Power of one inverse transform point, as exponent and 24-bit mantissa in correlation units.
module eu_dr_xpow
  import eu_pkg::*;
  import eu_dr_pkg::*;
#(
    parameter  type         power_t = eu_dr_power_t,
    localparam int unsigned Depth   = 8
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  cplx18_t            in_i,
    input  logic signed [ 8:0] scale_i,        // log2 of the correlation unit of in_i
    input  logic        [11:0] lag_i,
    input  logic               first_i,
    input  logic               last_i,
    output logic               power_valid_o,
    input  logic               power_ready_i,
    output power_t             power_o,
    output logic               empty_o
);

  localparam int unsigned SquareWidth = 2 * FftDataWidth;
  localparam int unsigned PosWidth = $clog2(SquareWidth);
  localparam int unsigned MantTop = PowManWidth - 1;

  typedef struct packed {
    logic [11:0]       lag;
    logic              first;
    logic              last;
    logic signed [9:0] exp_base;  // twice the scale
  } meta_t;

  logic [2:0] stage_valid;
  logic       room;
  logic       take;

  assign in_ready_o = room;
  assign take = in_valid_i && room;

  // SQUARES
  logic        [SquareWidth-1:0] re_square_q;
  logic        [SquareWidth-1:0] im_square_q;
  logic        [SquareWidth-1:0] sum_q;
  logic        [SquareWidth-1:0] sum_norm_q;
  logic        [   PosWidth-1:0] lead_q;
  logic                          zero_q;
  meta_t                         meta_q      [3];
  power_t                        power_q;
  logic        [   PosWidth-1:0] lead;
  logic signed [           10:0] exponent;

  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < SquareWidth; bit_index++) begin
      if (sum_q[bit_index]) begin
        lead = PosWidth'(bit_index);
      end
    end
  end

  assign exponent = 11'(meta_q[2].exp_base) + 11'(lead_q);

  always_ff @(posedge clk_i) begin
    if (take) begin
      re_square_q        <= in_i.re * in_i.re;
      im_square_q        <= in_i.im * in_i.im;
      meta_q[0].lag      <= lag_i;
      meta_q[0].first    <= first_i;
      meta_q[0].last     <= last_i;
      meta_q[0].exp_base <= 10'(scale_i) <<< 1;
    end

    // sum
    if (stage_valid[0]) begin
      sum_q     <= re_square_q + im_square_q;
      meta_q[1] <= meta_q[0];
    end

    // leading one
    if (stage_valid[1]) begin
      lead_q     <= lead;
      zero_q     <= (sum_q == '0);
      sum_norm_q <= sum_q;
      meta_q[2]  <= meta_q[1];
    end

    // values below 1 as zero
    if (stage_valid[2]) begin
      power_q.lag   <= meta_q[2].lag;
      power_q.first <= meta_q[2].first;
      power_q.last  <= meta_q[2].last;
      if (zero_q || exponent < 0) begin
        power_q.exp  <= PowZeroExp;
        power_q.mant <= '0;
      end else begin
        power_q.exp <= PowExpWidth'(exponent);
        if (lead_q >= PosWidth'(MantTop)) begin
          power_q.mant <= PowManWidth'(sum_norm_q >> (lead_q - PosWidth'(MantTop)));
        end else begin
          power_q.mant <= PowManWidth'(sum_norm_q << (PosWidth'(MantTop) - lead_q));
        end
      end
    end
  end

  // QUEUE
  eu_dr_xqueue #(
      .data_t(power_t),
      .Stages(4),
      .Depth (Depth)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .take_i       (take),
      .room_o       (room),
      .stage_valid_o(stage_valid),
      .data_i       (power_q),
      .valid_o      (power_valid_o),
      .ready_i      (power_ready_i),
      .data_o       (power_o),
      .empty_o      (empty_o)
  );

  // ASSERTIONS
  exponent_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid[2] && !zero_q |-> exponent < $signed(
      11'(PowZeroExp)
  ))
  else $error("eu_dr_xpow power exponent out of range");

endmodule
