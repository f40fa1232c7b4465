// Lag correlation of eight channels against one reference over a snapshot chunk of lags.
module eu_dr_mac
  import eu_pkg::*;
#(
    parameter  eu_cfg_t     Cfg       = EuCfgDefault,
    parameter  int unsigned ChunkLog2 = 4,
    localparam int unsigned CorrWidth = 37,
    localparam int unsigned LagWidth  = ChunkLog2 + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic stop_i,
    input logic [12:0] len_i,  // reference length L
    input logic [LagWidth-1:0] lags_i,  // lags in this chunk
    input ch_mask_t chan_mask_i,
    // span points, one per lag offset plus reference index
    input logic point_valid_i,
    output logic point_ready_o,
    input cplx16_t [NumCh-1:0] point_i,
    // reference samples in order
    input logic ref_valid_i,
    output logic ref_ready_o,
    input logic signed [7:0] ref_re_i,
    input logic signed [7:0] ref_im_i,
    // finished lags, in the cycle of their last write
    output logic lag_valid_o,
    output logic [LagWidth-1:0] lag_o,
    output logic [NumCh-1:0][2*CorrWidth-1:0] corr_o,  // real part in the high half
    // accumulator reads while the chunk is not running, data one cycle later
    input logic read_i,
    input logic [ChunkLog2-1:0] read_lag_i,
    output logic [NumCh-1:0][2*CorrWidth-1:0] read_data_o,
    output logic busy_o
);

  localparam int unsigned Chunk = 1 << ChunkLog2;
  localparam int unsigned HalfCh = NumCh / 2;  // hydrophones on the lanes in one cycle
  localparam int unsigned MinCycles = 6;  // per point, the accumulator write-back distance
  localparam int unsigned ProdWidth = SampleWidth + 8;
  localparam int unsigned SumWidth = ProdWidth + 1;
  localparam int unsigned AccRamWidth = NumCh * 2 * CorrWidth;
  localparam int unsigned HalfWidth = AccRamWidth / 2;
  localparam int unsigned CycleWidth = ChunkLog2 + 2;

  typedef logic signed [CorrWidth-1:0] corr_t;
  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  if (Cfg.RefMaxLog2 > 12) begin : g_len_check
    $error("eu_dr_mac holds references of up to 4,096 samples");
  end

  // POINT SEQUENCE
  // Point n meets lag k with reference index j = n - k; only 0 <= j < L adds. A lag takes two
  // cycles, the lower four hydrophones and then the upper four.
  logic                     run_q;
  logic                     phase_q;  // read slot at 0, write-back slot at 1
  logic    [          13:0] point_q;  // n
  logic    [          13:0] points_left_q;
  logic                     issuing_q;
  logic    [CycleWidth-1:0] cycle_q;
  logic    [          13:0] first_j_q;  // j of lag 0 for the current point
  cplx16_t [     NumCh-1:0] x_q;
  logic                     need_ref;
  logic                     take;
  logic    [CycleWidth-1:0] last_cycle;
  logic                     pipe_busy;

  assign last_cycle = (CycleWidth'(lags_i) << 1 > CycleWidth'(MinCycles)) ?
      (CycleWidth'(lags_i) << 1) - 1'b1 : CycleWidth'(MinCycles - 1);
  assign need_ref = point_q < 14'(len_i);

  // A point starts in a read slot, so every write-back falls in a slot without a read.
  assign take = run_q && points_left_q != '0 && point_valid_i && !stop_i
                && (!need_ref || ref_valid_i)
                && (issuing_q ? cycle_q == last_cycle : phase_q);
  assign point_ready_o = take;
  assign ref_ready_o = take && need_ref;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= 1'b0;
      point_q       <= '0;
      points_left_q <= '0;
      issuing_q     <= 1'b0;
      cycle_q       <= '0;
      first_j_q     <= '0;
      x_q           <= '0;
    end else if (start_i) begin
      run_q         <= 1'b1;
      point_q       <= '0;
      points_left_q <= 14'(len_i) + 14'(lags_i) - 14'd1;
      issuing_q     <= 1'b0;
    end else if (stop_i) begin
      run_q         <= 1'b0;
      points_left_q <= '0;
      issuing_q     <= 1'b0;
    end else begin
      if (take) begin
        issuing_q     <= 1'b1;
        cycle_q       <= '0;
        first_j_q     <= point_q;
        point_q       <= point_q + 1'b1;
        points_left_q <= points_left_q - 1'b1;
        for (int ch = 0; ch < NumCh; ch++) begin
          x_q[ch] <= chan_mask_i[ch] ? point_i[ch] : '0;
        end
      end else if (issuing_q) begin
        cycle_q <= cycle_q + 1'b1;
        if (cycle_q == last_cycle) begin
          issuing_q <= 1'b0;
        end
      end
      if (points_left_q == '0 && !issuing_q && !pipe_busy) begin
        run_q <= 1'b0;
      end
    end
  end

  // ISSUE
  logic        [ChunkLog2-1:0] issue_lag;
  logic                        issue_high;  // upper four hydrophones
  logic signed [         14:0] issue_j;
  logic                        issue_on;
  logic                        acc_read;

  assign issue_lag = ChunkLog2'(cycle_q >> 1);
  assign issue_high = cycle_q[0];
  assign issue_j = $signed({1'b0, first_j_q}) - $signed(15'(cycle_q >> 1));
  assign issue_on = issuing_q && LagWidth'(cycle_q >> 1) < lags_i
                    && issue_j >= 0 && issue_j < $signed(
      {2'b00, len_i}
  );
  assign acc_read = issue_on && !issue_high;

  // REFERENCE RING
  // The last Chunk reference samples, written when their point arrives.
  logic [15:0] ref_rdata;

  eu_ram_1r1w #(
      .Depth(Chunk),
      .Width(16)
  ) u_ref_ring (
      .clk_i  (clk_i),
      .we_i   (ref_ready_o),
      .waddr_i(point_q[ChunkLog2-1:0]),
      .wdata_i({ref_im_i, ref_re_i}),
      .re_i   (acc_read),
      .raddr_i(issue_j[ChunkLog2-1:0]),
      .rdata_o(ref_rdata)
  );

  // ACCUMULATOR RAM
  // One word holds a lag of all eight hydrophones. It is read in the first cycle of the lag
  // and written back once, after the upper half, so reads and writes share one port.
  logic [AccRamWidth-1:0] acc_rdata;
  logic [AccRamWidth-1:0] acc_wdata;
  logic                   acc_we;
  logic [  ChunkLog2-1:0] acc_waddr;
  logic [  ChunkLog2-1:0] acc_addr;

  always_comb begin
    acc_addr = issue_lag;
    if (acc_we) begin
      acc_addr = acc_waddr;
    end else if (read_i) begin
      acc_addr = read_lag_i;
    end
  end

  eu_ram_sp #(
      .Depth(Chunk),
      .Width(AccRamWidth)
  ) u_acc (
      .clk_i  (clk_i),
      .ce_i   (acc_read || acc_we || read_i),
      .we_i   (acc_we),
      .addr_i (acc_addr),
      .wdata_i(acc_wdata),
      .rdata_o(acc_rdata)
  );

  assign read_data_o = acc_rdata;

  // PIPELINE FLAGS
  // Stage 1 has the RAM data, 2 the operands, 3 the products, 4 the sums and the write.
  typedef struct packed {
    logic                 valid;
    logic                 high;   // upper four hydrophones
    logic                 first;  // j = 0
    logic                 last;   // j = L - 1
    logic [ChunkLog2-1:0] lag;
  } stage_t;

  stage_t stage_q[1:4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 1; s <= 4; s++) begin
        stage_q[s] <= '0;
      end
    end else begin
      stage_q[1].valid <= issue_on && !stop_i;
      stage_q[1].high  <= issue_high;
      stage_q[1].first <= issue_j == 0;
      stage_q[1].last  <= issue_j == $signed({2'b00, len_i}) - 15'sd1;
      stage_q[1].lag   <= issue_lag;
      for (int s = 2; s <= 4; s++) begin
        stage_q[s] <= stage_q[s-1];
        if (stop_i) begin
          stage_q[s].valid <= 1'b0;
        end
      end
    end
  end

  assign pipe_busy = stage_q[1].valid || stage_q[2].valid || stage_q[3].valid || stage_q[4].valid;

  // OPERANDS AND PRODUCTS
  // The stored word and the reference sample are taken with the lower half and kept for the
  // upper one.
  logic signed [7:0] ref_re_q2;
  logic signed [7:0] ref_im_q2;
  cplx16_t [HalfCh-1:0] x_q1;
  cplx16_t [HalfCh-1:0] x_q2;
  logic [AccRamWidth-1:0] acc_q2;
  logic [AccRamWidth-1:0] acc_q4;
  logic [HalfWidth-1:0] low_q;  // lower half of the word being written
  prod_t [HalfCh-1:0] re_re_q3;
  prod_t [HalfCh-1:0] im_im_q3;
  prod_t [HalfCh-1:0] im_re_q3;
  prod_t [HalfCh-1:0] re_im_q3;
  sum_t [HalfCh-1:0] sum_re_q4;
  sum_t [HalfCh-1:0] sum_im_q4;
  logic [HalfWidth-1:0] half_sum;

  always_ff @(posedge clk_i) begin
    x_q1 <= issue_high ? x_q[NumCh-1:HalfCh] : x_q[HalfCh-1:0];
    x_q2 <= x_q1;
    if (stage_q[1].valid && !stage_q[1].high) begin
      ref_re_q2 <= ref_rdata[7:0];
      ref_im_q2 <= ref_rdata[15:8];
      acc_q2    <= acc_rdata;
    end
    if (stage_q[3].valid && !stage_q[3].high) begin
      acc_q4 <= acc_q2;
    end
    if (stage_q[4].valid && !stage_q[4].high) begin
      low_q <= half_sum;
    end
    for (int ch = 0; ch < HalfCh; ch++) begin
      re_re_q3[ch]  <= x_q2[ch].re * ref_re_q2;
      im_im_q3[ch]  <= x_q2[ch].im * ref_im_q2;
      im_re_q3[ch]  <= x_q2[ch].im * ref_re_q2;
      re_im_q3[ch]  <= x_q2[ch].re * ref_im_q2;
      sum_re_q4[ch] <= SumWidth'(re_re_q3[ch]) + SumWidth'(im_im_q3[ch]);
      sum_im_q4[ch] <= SumWidth'(im_re_q3[ch]) - SumWidth'(re_im_q3[ch]);
    end
  end

  // ACCUMULATE
  always_comb begin
    logic [HalfWidth-1:0] old_half;
    old_half = stage_q[4].high ? acc_q4[AccRamWidth-1:HalfWidth] : acc_q4[HalfWidth-1:0];
    for (int ch = 0; ch < HalfCh; ch++) begin
      corr_t old_re;
      corr_t old_im;
      old_re = stage_q[4].first ? '0 : old_half[2*CorrWidth*ch+CorrWidth+:CorrWidth];
      old_im = stage_q[4].first ? '0 : old_half[2*CorrWidth*ch+:CorrWidth];
      half_sum[2*CorrWidth*ch+CorrWidth+:CorrWidth] = old_re + CorrWidth'(sum_re_q4[ch]);
      half_sum[2*CorrWidth*ch+:CorrWidth] = old_im + CorrWidth'(sum_im_q4[ch]);
    end
  end

  assign acc_wdata   = {half_sum, low_q};
  assign acc_we      = stage_q[4].valid && stage_q[4].high;
  assign acc_waddr   = stage_q[4].lag;

  assign lag_valid_o = acc_we && stage_q[4].last && !stop_i;
  assign lag_o       = LagWidth'(stage_q[4].lag);
  assign corr_o      = acc_wdata;
  assign busy_o      = run_q;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> lags_i != '0 && lags_i <= LagWidth'(Chunk) && len_i != '0)
  else $error("%m: chunk of %0d lags", lags_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && busy_o))
  else $error("%m: chunk started while the previous one runs");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(acc_read && (acc_we || read_i)))
  else $error("%m: accumulator read and write in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> !busy_o)
  else $error("%m: accumulator read while the chunk runs");

  // The accumulator of a lag is written back before the next point reads it.
  for (genvar s = 1; s <= 4; s++) begin : g_hazard
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        acc_read && stage_q[s].valid |-> issue_lag != stage_q[s].lag)
    else $error("%m: accumulator read before its write-back");
  end

  // The two halves of a lag follow each other through the pipeline.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[4].valid && !stage_q[4].high
      |-> stage_q[3].valid && stage_q[3].high && stage_q[3].lag == stage_q[4].lag)
  else $error("%m: upper half of a lag without its lower half");

  assert property (@(posedge clk_i) disable iff (!rst_ni) lag_valid_o |-> lag_o < lags_i)
  else $error("%m: lag finished outside the chunk");

endmodule
