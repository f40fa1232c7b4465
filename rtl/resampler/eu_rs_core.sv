// Polyphase interpolation of eight channels on four complex MAC lanes.
module eu_rs_core
  import eu_pkg::*;
#(
    parameter  eu_cfg_t     Cfg          = EuCfgDefault,
    parameter  int unsigned RelWidth     = 20,
    parameter  int unsigned WinLog2      = 7,
    localparam int unsigned WinAddrWidth = WinLog2 + 1,
    localparam int unsigned Lanes        = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  eu_tbl_wr_t                    tbl_wr_i,
    input  logic                          start_i,
    input  logic                          stop_i,
    input  logic       [            31:0] frac_first_i,
    input  logic       [            35:0] step_i,
    input  logic       [            14:0] count_i,           // outputs in the block
    input  logic       [             6:0] taps_i,
    input  logic                          bank_i,
    input  logic       [      RelWidth:0] frames_written_i,
    output logic       [    RelWidth-1:0] low_needed_o,
    input  logic                          room_i,            // store can take one more output
    output logic                          take_o,
    output logic                          win_re_o,
    output logic       [WinAddrWidth-1:0] win_raddr_o,
    input  data_t                         win_rdata_i,
    output logic                          res_valid_o,
    output logic                          res_half_o,
    output logic                          res_final_o,       // last output of the block
    output cplx16_t    [       Lanes-1:0] res_data_o,
    output logic                          busy_o
);

  // SIZES AND FORMATS
  localparam int unsigned ProtoDepth = Cfg.RsPhases * Cfg.RsTaps;
  localparam int unsigned ProtoAddrWidth = $clog2(ProtoDepth);
  localparam int unsigned CoefWidth = 18;  // Q1.17
  localparam int unsigned CoefFrac = 17;
  localparam int unsigned WeightWidth = 18;
  localparam int unsigned ProdWidth = CoefWidth + SampleWidth;
  localparam int unsigned AccWidth = ProdWidth + 6;
  localparam int unsigned TagStages = 6;

  typedef logic signed [CoefWidth-1:0] coef_t;
  typedef logic signed [AccWidth-1:0] acc_t;

  typedef struct packed {
    logic                   valid;
    logic                   half;
    logic                   first;      // tap 0 of this half
    logic                   last;       // last tap of this half
    logic                   final_out;  // last output of the block
    logic [WeightWidth-1:0] weight;
  } tag_t;

  // PROTOTYPE BANKS
  // Host writes take the port, and the table rules keep them off the bank a job reads.
  logic                      read_en;
  logic [ProtoAddrWidth-1:0] read_addr;
  logic [     CoefWidth-1:0] proto_rdata;
  logic                      bank_q;

  eu_rs_proto #(
      .Cfg(Cfg)
  ) u_proto (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tbl_wr_i   (tbl_wr_i),
      .read_en_i  (read_en),
      .read_bank_i(bank_q),
      .read_addr_i(read_addr),
      .read_data_o(proto_rdata)
  );

  // OUTPUT POSITIONS
  // Position n is frac_first + n step relative to the block's first frame. The lowest
  // frame an output reads is its integer part, the highest that plus taps - 1.
  logic [           15:0] left_q;  // outputs not started
  logic [   RelWidth-1:0] pos_int_q;
  logic [           31:0] pos_frac_q;
  logic [           32:0] frac_sum_q;
  logic                   issuing_q;
  logic [            6:0] cycle_q;
  logic [            5:0] tap_q;
  logic [    WinLog2-1:0] frame_q;  // window slot of the current tap
  logic [   RelWidth-1:0] cur_int_q;
  logic [            5:0] cur_phase_q;
  logic [WeightWidth-1:0] cur_weight_q;
  logic                   cur_final_q;
  logic [            6:0] last_cycle;
  logic                   at_last;
  logic                   frames_ready;
  logic                   start_output;
  logic [     RelWidth:0] need;

  assign last_cycle = 7'((8'(taps_i) << 1) - 8'd1);
  assign at_last = issuing_q && cycle_q == last_cycle;
  assign need = (RelWidth + 1)'(pos_int_q) + (RelWidth + 1)'(taps_i);
  assign frames_ready = frames_written_i >= need;
  assign start_output = left_q != '0 && !stop_i && room_i && frames_ready
                        && (!issuing_q || (at_last && taps_i > 7'd1));
  assign take_o = start_output;
  assign low_needed_o = cur_int_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q       <= '0;
      pos_int_q    <= '0;
      pos_frac_q   <= '0;
      frac_sum_q   <= '0;
      issuing_q    <= 1'b0;
      cycle_q      <= '0;
      tap_q        <= '0;
      frame_q      <= '0;
      cur_int_q    <= '0;
      cur_phase_q  <= '0;
      cur_weight_q <= '0;
      cur_final_q  <= 1'b0;
      bank_q       <= 1'b0;
    end else if (start_i) begin
      left_q     <= 16'(count_i);
      pos_int_q  <= '0;
      pos_frac_q <= frac_first_i;
      issuing_q  <= 1'b0;
      cur_int_q  <= '0;
      bank_q     <= bank_i;
    end else begin
      if (stop_i) begin
        left_q <= '0;
      end
      if (start_output) begin
        left_q       <= left_q - 1'b1;
        issuing_q    <= 1'b1;
        cycle_q      <= '0;
        tap_q        <= '0;
        frame_q      <= WinLog2'(pos_int_q + RelWidth'(taps_i) - RelWidth'(1));
        cur_int_q    <= pos_int_q;
        cur_phase_q  <= pos_frac_q[31:26];
        cur_weight_q <= pos_frac_q[25:26-WeightWidth];
        cur_final_q  <= left_q == 16'd1;
        frac_sum_q   <= 33'(pos_frac_q) + 33'(step_i[31:0]);
      end else if (issuing_q) begin
        cycle_q <= cycle_q + 1'b1;
        if (cycle_q[0]) begin
          tap_q   <= tap_q + 1'b1;
          frame_q <= frame_q - 1'b1;
        end
        if (at_last || stop_i) begin
          issuing_q <= 1'b0;
        end
      end

      // The next position lands in the second cycle of an output, before the
      // earliest next start.
      if (issuing_q && cycle_q == 7'd0) begin
        pos_int_q  <= pos_int_q + RelWidth'(step_i[35:32]) + RelWidth'(frac_sum_q[32]);
        pos_frac_q <= frac_sum_q[31:0];
      end
    end
  end

  // READ ISSUE
  tag_t issue_tag;

  assign read_en     = issuing_q;
  assign read_addr   = ProtoAddrWidth'({7'(cur_phase_q) + 7'(cycle_q[0]), tap_q});
  assign win_re_o    = issuing_q;
  assign win_raddr_o = {frame_q, cycle_q[0]};

  always_comb begin
    issue_tag.valid     = issuing_q;
    issue_tag.half      = cycle_q[0];
    issue_tag.first     = tap_q == '0;
    issue_tag.last      = 7'(tap_q) == taps_i - 7'd1;
    issue_tag.final_out = cur_final_q;
    issue_tag.weight    = cur_weight_q;
  end

  tag_t tag_q[TagStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < TagStages; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[0] <= issue_tag;
      for (int stage = 1; stage < TagStages; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // COEFFICIENT INTERPOLATION
  // c = h0 + (h1 - h0) w, with h0 from the even cycle and h1 from the odd one.
  coef_t                                   coef_rdata;
  coef_t                                   h0_q;
  coef_t                                   base_q;
  coef_t                                   base_d_q;
  logic signed [              CoefWidth:0] diff_q;
  logic signed [CoefWidth+WeightWidth+1:0] slope_q;
  coef_t                                   coef_q;

  assign coef_rdata = proto_rdata;

  always_ff @(posedge clk_i) begin
    if (tag_q[0].valid && !tag_q[0].half) begin
      h0_q <= coef_rdata;
    end
    if (tag_q[0].valid && tag_q[0].half) begin
      diff_q <= (CoefWidth + 1)'(coef_rdata) - (CoefWidth + 1)'(h0_q);
      base_q <= h0_q;
    end
    if (tag_q[1].valid && tag_q[1].half) begin
      slope_q <= (CoefWidth + WeightWidth + 2)'(diff_q) * $signed(
          {1'b0, (CoefWidth + WeightWidth + 1)'(tag_q[1].weight)}
      );
      base_d_q <= base_q;
    end
    if (tag_q[2].valid && tag_q[2].half) begin
      coef_q <= CoefWidth'((CoefWidth + 2)'(base_d_q)
                + (CoefWidth + 2)'((slope_q + (1 <<< (WeightWidth - 1))) >>> WeightWidth));
    end
  end

  // WINDOW DATA ALIGNMENT
  localparam int unsigned DataStages = 4;
  data_t window_q[DataStages];

  always_ff @(posedge clk_i) begin
    window_q[0] <= win_rdata_i;
    for (int stage = 1; stage < DataStages; stage++) begin
      window_q[stage] <= window_q[stage-1];
    end
  end

  // MAC LANES
  // Lane l takes channel l on even cycles and channel l + 4 on odd ones.
  logic signed [ProdWidth-1:0] prod_re_q     [Lanes];
  logic signed [ProdWidth-1:0] prod_im_q     [Lanes];
  acc_t                        final_re_q    [Lanes];
  acc_t                        final_im_q    [Lanes];
  logic                        final_valid_q;
  logic                        final_half_q;
  logic                        final_out_q;
  tag_t                        mac_tag;

  assign mac_tag = tag_q[TagStages-1];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_mac
    logic signed [SampleWidth-1:0] sample_re;
    logic signed [SampleWidth-1:0] sample_im;
    acc_t                          acc_re_q  [2];
    acc_t                          acc_im_q  [2];
    acc_t                          sum_re;
    acc_t                          sum_im;

    assign sample_re = window_q[DataStages-1][32*lane+:16];
    assign sample_im = window_q[DataStages-1][32*lane+16+:16];
    assign sum_re = (mac_tag.first ? acc_t'(0) : acc_re_q[mac_tag.half]) + acc_t'(prod_re_q[lane]);
    assign sum_im = (mac_tag.first ? acc_t'(0) : acc_im_q[mac_tag.half]) + acc_t'(prod_im_q[lane]);

    always_ff @(posedge clk_i) begin
      prod_re_q[lane] <= ProdWidth'(coef_q) * ProdWidth'(sample_re);
      prod_im_q[lane] <= ProdWidth'(coef_q) * ProdWidth'(sample_im);
      if (mac_tag.valid) begin
        acc_re_q[mac_tag.half] <= sum_re;
        acc_im_q[mac_tag.half] <= sum_im;
      end
      if (mac_tag.valid && mac_tag.last) begin
        final_re_q[lane] <= sum_re;
        final_im_q[lane] <= sum_im;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_valid_q <= 1'b0;
      final_half_q  <= 1'b0;
      final_out_q   <= 1'b0;
    end else begin
      final_valid_q <= mac_tag.valid && mac_tag.last;
      final_half_q  <= mac_tag.half;
      final_out_q   <= mac_tag.final_out;
    end
  end

  // ROUND AND SATURATE
  // Coefficients carry 17 fractional bits, so a unit-gain phase returns the input scale.
  function automatic logic signed [SampleWidth-1:0] round_sat(acc_t value);
    acc_t rounded;
    rounded = (value + (acc_t'(1) <<< (CoefFrac - 1))) >>> CoefFrac;
    if (rounded > acc_t'(2 ** (SampleWidth - 1) - 1)) begin
      return {1'b0, {(SampleWidth - 1) {1'b1}}};
    end else if (rounded < -acc_t'(2 ** (SampleWidth - 1))) begin
      return {1'b1, {(SampleWidth - 1) {1'b0}}};
    end
    return rounded[SampleWidth-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_o <= 1'b0;
      res_half_o  <= 1'b0;
      res_final_o <= 1'b0;
    end else begin
      res_valid_o <= final_valid_q;
      res_half_o  <= final_half_q;
      res_final_o <= final_out_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      res_data_o[lane].re <= round_sat(final_re_q[lane]);
      res_data_o[lane].im <= round_sat(final_im_q[lane]);
    end
  end

  // BUSY
  logic pipe_busy;

  always_comb begin
    pipe_busy = final_valid_q || res_valid_o;
    for (int stage = 0; stage < TagStages; stage++) begin
      pipe_busy = pipe_busy || tag_q[stage].valid;
    end
  end

  assign busy_o = issuing_q || pipe_busy || (left_q != '0 && !stop_i);

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issuing_q || frames_written_i > (RelWidth + 1)'(cur_int_q) + (RelWidth + 1)'(tap_q))
  else $error("%m: tap read from a frame not yet in the window");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !issuing_q || 7'(tap_q) < taps_i)
  else $error("%m: tap index past the prototype length");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && busy_o))
  else $error("%m: block started while the previous one runs");

endmodule
