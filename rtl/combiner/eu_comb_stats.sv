// Per-block statistics record of the combiner.
module eu_comb_stats
  import eu_pkg::*;
  import eu_comb_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            flush_i,
    input  logic                            sums_valid_i,
    input  den_t                            den_i,
    input  logic                            fold_i,
    input  logic                            norm_i,
    input  logic                            load_i,
    input  logic                            enable_i,
    input  logic          [     15:0]       blk_i,
    input  ch_mask_t                        chan_mask_i,
    input  logic          [      7:0]       cfo_index_i,    // of the lowest active channel
    input  logic signed   [     15:0]       cfo_offset_i,   // refined, of the same channel
    input  ch_mask_t                        mismatch_i,
    input  logic          [NumCh-1:0][ 5:0] paths_i,
    input  logic          [NumCh-1:0][15:0] noise_log_i,
    input  bexp_t                           den_exp_i,
    output logic                            stats_valid_o,
    output eu_blk_stats_t                   stats_o,
    input  logic                            stats_ready_i
);

  // POWER SUM
  // The sum is split at bit 24 with a registered carry to keep each adder short.
  localparam int unsigned SumLow = 24;
  localparam int unsigned SumWidth = FloatInWidth;

  logic [           SumLow:0] sum_low_q;
  logic [SumWidth-SumLow-1:0] sum_high_q;
  logic [       SumWidth-1:0] sum_total_q;
  lz_t                        sum_lz_q;

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      sum_low_q  <= '0;
      sum_high_q <= '0;
    end else if (sums_valid_i) begin
      sum_low_q <= (SumLow + 1)'(sum_low_q[SumLow-1:0]) + (SumLow + 1)'(den_i[SumLow-1:0]);
      sum_high_q <= sum_high_q + (SumWidth - SumLow)'(den_i[AccWidth-1:SumLow])
                    + (SumWidth - SumLow)'(sum_low_q[SumLow]);
    end
    if (fold_i) begin
      sum_total_q <= {sum_high_q + (SumWidth - SumLow)'(sum_low_q[SumLow]), sum_low_q[SumLow-1:0]};
    end
    if (norm_i) begin
      sum_lz_q <= leading_zeros(sum_total_q);
    end
  end

  // RECORD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_valid_o <= 1'b0;
    end else if (flush_i) begin
      stats_valid_o <= 1'b0;
    end else if (load_i && enable_i) begin
      stats_valid_o <= 1'b1;
    end else if (stats_ready_i) begin
      stats_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      stats_o.blk          <= blk_i;
      stats_o.cfo_index    <= cfo_index_i;
      stats_o.cfo_offset   <= cfo_offset_i;
      stats_o.map_mismatch <= |(mismatch_i & chan_mask_i);
      stats_o.post_snr     <= normalize(sum_total_q, sum_lz_q, 1'b0, (ExpWidth + 1)'(den_exp_i));
      for (int c = 0; c < NumCh; c++) begin
        stats_o.paths[c] <= chan_mask_i[c] ? paths_i[c] : '0;
        stats_o.noise[c] <= noise_log_i[c];
      end
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(load_i && stats_valid_o && !stats_ready_i))
  else $error("%m: statistics record overwritten before it was taken");

endmodule
