// Channel sum of the lag profiles: a read, three stages of float add and a write per power.
module eu_dr_psum
  import eu_pkg::*;
#(
    parameter  eu_cfg_t     Cfg        = EuCfgDefault,
    parameter  type         power_t    = eu_dr_pkg::eu_dr_power_t,
    localparam int unsigned IndexWidth = $clog2(2 * Cfg.RefineWinMax + 1),
    localparam int unsigned WordWidth  = eu_dr_pkg::PowExpWidth + eu_dr_pkg::PowManWidth
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // channel powers of the correlation
    input  logic                                   power_valid_i,
    output logic                                   power_ready_o,
    input  logic                                   power_post_i,   // postamble span
    input  power_t                                 power_i,
    // read of the stored word at the power's lag, data one cycle later
    output logic                                   read_o,
    input  logic   [           1:0][WordWidth-1:0] stored_i,
    // write of the sum
    output logic                                   word_valid_o,
    output logic                                   word_post_o,
    output logic   [IndexWidth-1:0]                word_index_o,
    output logic   [ WordWidth-1:0]                word_o,
    output logic                                   idle_o
);

  localparam int unsigned ExpWidth = eu_dr_pkg::PowExpWidth;
  localparam int unsigned ManWidth = eu_dr_pkg::PowManWidth;
  localparam logic [ExpWidth-1:0] ZeroExp = eu_dr_pkg::PowZeroExp;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [WordWidth-1:0] word_t;  // exponent above mantissa, so words compare as values
  typedef logic [ExpWidth-1:0] exp_t;
  typedef logic [ManWidth-1:0] man_t;

  function automatic word_t from_power(input exp_t exponent, input man_t mantissa);
    if (exponent == ZeroExp) begin
      return '0;
    end
    return {exponent, mantissa};
  endfunction

  // The RAM has one port, so no power is taken in a write cycle.
  logic   accept;
  logic   word_valid_q;
  logic   word_post_q;
  index_t word_index_q;
  word_t  word_q;

  assign power_ready_o = !word_valid_q;
  assign accept        = power_valid_i && power_ready_o;
  assign read_o        = accept;

  // OPERANDS
  logic   select_valid_q;
  logic   select_first_q;
  logic   select_post_q;
  index_t select_index_q;
  word_t  select_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
      select_first_q <= 1'b0;
      select_post_q  <= 1'b0;
      select_index_q <= '0;
      select_word_q  <= '0;
    end else begin
      select_valid_q <= accept;
      if (accept) begin
        select_first_q <= power_i.first;
        select_post_q  <= power_post_i;
        select_index_q <= index_t'(power_i.lag);
        select_word_q  <= from_power(power_i.exp, power_i.mant);
      end
    end
  end

  // Larger operand first
  word_t stored;
  word_t larger;
  word_t smaller;

  always_comb begin
    stored = select_first_q ? '0 : stored_i[select_post_q];
    if (stored[WordWidth-1:ManWidth] > select_word_q[WordWidth-1:ManWidth]) begin
      larger  = stored;
      smaller = select_word_q;
    end else begin
      larger  = select_word_q;
      smaller = stored;
    end
    if (larger == '0) begin
      larger  = smaller;
      smaller = '0;
    end
  end

  logic   align_valid_q;
  logic   align_post_q;
  index_t align_index_q;
  exp_t   align_exp_q;
  man_t   align_big_q;
  man_t   align_small_q;
  exp_t   align_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q <= 1'b0;
      align_post_q  <= 1'b0;
      align_index_q <= '0;
      align_exp_q   <= '0;
      align_big_q   <= '0;
      align_small_q <= '0;
      align_shift_q <= '0;
    end else begin
      align_valid_q <= select_valid_q;
      if (select_valid_q) begin
        align_post_q  <= select_post_q;
        align_index_q <= select_index_q;
        align_exp_q   <= larger[WordWidth-1:ManWidth];
        align_big_q   <= larger[ManWidth-1:0];
        align_small_q <= smaller[ManWidth-1:0];
        align_shift_q <= larger[WordWidth-1:ManWidth] - smaller[WordWidth-1:ManWidth];
      end
    end
  end

  // Shift and add
  logic sum_valid_q;
  logic sum_post_q;
  index_t sum_index_q;
  exp_t sum_exp_q;
  logic [ManWidth:0] sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_post_q  <= 1'b0;
      sum_index_q <= '0;
      sum_exp_q   <= '0;
      sum_q       <= '0;
    end else begin
      sum_valid_q <= align_valid_q;
      if (align_valid_q) begin
        sum_post_q <= align_post_q;
        sum_index_q <= align_index_q;
        sum_exp_q <= align_exp_q;
        sum_q       <= (ManWidth + 1)'(align_big_q) + ((align_shift_q >= exp_t'(ManWidth)) ?
            (ManWidth + 1)'(0) : (ManWidth + 1)'(align_small_q >> align_shift_q));
      end
    end
  end

  // Renormalize and truncate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_post_q  <= 1'b0;
      word_index_q <= '0;
      word_q       <= '0;
    end else begin
      word_valid_q <= sum_valid_q;
      if (sum_valid_q) begin
        word_post_q  <= sum_post_q;
        word_index_q <= sum_index_q;
        if (sum_q[ManWidth]) begin
          word_q <= {sum_exp_q + 1'b1, sum_q[ManWidth:1]};
        end else if (sum_q[ManWidth-1]) begin
          word_q <= {sum_exp_q, sum_q[ManWidth-1:0]};
        end else begin
          word_q <= '0;
        end
      end
    end
  end

  assign word_valid_o = word_valid_q;
  assign word_post_o  = word_post_q;
  assign word_index_o = word_index_q;
  assign word_o       = word_q;
  assign idle_o       = !select_valid_q && !align_valid_q && !sum_valid_q && !word_valid_q;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && power_i.exp != ZeroExp |-> power_i.mant[ManWidth-1])
  else $error("%m: channel power without its leading one");

  // The stream never repeats a lag within the add pipeline, so no read sees a stale word.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> !(select_valid_q && select_index_q == index_t'(power_i.lag))
      && !(align_valid_q && align_index_q == index_t'(power_i.lag))
      && !(sum_valid_q && sum_index_q == index_t'(power_i.lag)))
  else $error("%m: lag %0d added again before its sum was written", power_i.lag);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_q |-> word_q[ManWidth-1] || word_q == '0)
  else $error("%m: profile word without its leading one");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_q |-> word_q[WordWidth-1:ManWidth] != ZeroExp)
  else $error("%m: profile exponent collides with the zero code");

endmodule
