// Channel sum, input buffer and window energies of the detector.
module eu_det_front
  import eu_pkg::*;
  import eu_det_pkg::*;
#(
    parameter eu_cfg_t     Cfg        = EuCfgDefault,
    parameter int unsigned InputDepth = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        enable_i,
    input  eu_mode_t                    mode_i,
    input  logic                        bb_valid_i,
    input  eu_bb_frame_t                bb_frame_i,
    // prepared sample
    output logic                        ready_valid_o,
    input  logic                        ready_take_i,
    output frame_idx_t                  ready_index_o,
    output cplx16_t                     ready_sample_o,
    output logic         [HistLog2-1:0] ready_addr_o,     // history address of the sample
    output logic         [  HistLog2:0] ready_fill_o,     // samples taken since enable, saturating
    output energy_t                     ready_ex_pre_o,
    output energy_t                     ready_ex_post_o,
    output frame_idx_t                  ready_pos_pre_o,  // reference start positions
    output frame_idx_t                  ready_pos_post_o
);

  localparam int unsigned FillWidth = HistLog2 + 1;
  localparam int unsigned SplitLow = 22;

  typedef struct packed {
    frame_idx_t index;
    cplx16_t    sample;
  } input_word_t;

  // CHANNEL SUM
  // The sum is shifted right by ceil(log2(channels)) so it always fits 16 bits.
  localparam int unsigned PairWidth = SampleWidth + 1;
  localparam int unsigned TotalWidth = SampleWidth + 3;

  logic                         frame_valid_q;
  eu_bb_frame_t                 frame_q;
  logic                         pair_valid_q;
  frame_idx_t                   pair_index_q;
  logic signed  [PairWidth-1:0] pair_re_q     [4];
  logic signed  [PairWidth-1:0] pair_im_q     [4];
  logic                         sum_valid_q;
  input_word_t                  sum_q;
  logic         [          1:0] sum_shift;

  always_comb begin
    int count;
    count = 0;
    for (int ch = 0; ch < NumCh; ch++) begin
      count += int'(mode_i.det_mask[ch]);
    end
    sum_shift = (count > 4) ? 2'd3 : (count > 2) ? 2'd2 : (count > 1) ? 2'd1 : 2'd0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_valid_q <= 1'b0;
      pair_valid_q  <= 1'b0;
      sum_valid_q   <= 1'b0;
    end else begin
      frame_valid_q <= bb_valid_i && enable_i;
      pair_valid_q  <= frame_valid_q && enable_i;
      sum_valid_q   <= pair_valid_q && enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    logic signed [TotalWidth-1:0] total_re;
    logic signed [TotalWidth-1:0] total_im;
    if (bb_valid_i) begin
      frame_q <= bb_frame_i;
    end

    pair_index_q <= frame_q.index;
    for (int pair = 0; pair < 4; pair++) begin
      pair_re_q[pair] <= (mode_i.det_mask[2 * pair] ? PairWidth'(frame_q.sample[2 * pair].re) : '0)
          + (mode_i.det_mask[2 * pair + 1] ? PairWidth'(frame_q.sample[2 * pair + 1].re) : '0);
      pair_im_q[pair] <= (mode_i.det_mask[2 * pair] ? PairWidth'(frame_q.sample[2 * pair].im) : '0)
          + (mode_i.det_mask[2 * pair + 1] ? PairWidth'(frame_q.sample[2 * pair + 1].im) : '0);
    end

    total_re = TotalWidth'(pair_re_q[0]) + TotalWidth'(pair_re_q[1])
               + TotalWidth'(pair_re_q[2]) + TotalWidth'(pair_re_q[3]);
    total_im = TotalWidth'(pair_im_q[0]) + TotalWidth'(pair_im_q[1])
               + TotalWidth'(pair_im_q[2]) + TotalWidth'(pair_im_q[3]);
    sum_q.index     <= pair_index_q;
    sum_q.sample.re <= SampleWidth'(total_re >>> sum_shift);
    sum_q.sample.im <= SampleWidth'(total_im >>> sum_shift);
  end

  // INPUT FIFO
  logic        in_full;
  logic        in_empty;
  logic        in_pop;
  input_word_t in_word;

  eu_fifo #(
      .Width($bits(input_word_t)),
      .Depth(InputDepth)
  ) u_input_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(!enable_i),
      .push_i (sum_valid_q && !in_full),
      .data_i (sum_q),
      .full_o (in_full),
      .pop_i  (in_pop),
      .data_o (in_word),
      .empty_o(in_empty),
      .count_o()
  );

  // SAMPLE PREPARATION
  // Cumulative energy C(n) wraps at 2^44, and the window energy is
  // C(n) - C(n - L) in the same modulus. The 44-bit sums are split in two.
  logic                        prep_busy_q;
  logic        [          2:0] prep_step_q;
  input_word_t                 prep_word_q;
  logic        [ HistLog2-1:0] write_addr_q;
  logic        [FillWidth-1:0] fill_q;
  energy_t                     cumulative_q;
  logic        [         31:0] square_re_q;
  logic        [         31:0] square_im_q;
  logic        [         32:0] energy_q;
  energy_t                     past_pre_q;
  energy_t                     past_post_q;
  logic                        carry_q;
  logic                        borrow_pre_q;
  logic                        borrow_post_q;
  energy_t                     window_pre_q;
  energy_t                     window_post_q;
  logic                        ready_valid_q;
  input_word_t                 ready_word_q;
  logic        [ HistLog2-1:0] ready_addr_q;
  logic        [FillWidth-1:0] ready_fill_q;
  energy_t                     ready_ex_pre_q;
  energy_t                     ready_ex_post_q;
  frame_idx_t                  ready_pos_pre;  // reference start positions of the ready sample
  frame_idx_t                  ready_pos_post;
  logic                        cum_ce;
  logic                        cum_we;
  logic        [ HistLog2-1:0] cum_addr;
  energy_t     [          1:0] cum_pair;
  energy_t                     cum_rdata;
  energy_t                     even_q;  // newest even entry, written with its odd partner
  logic                        read_odd_q;
  logic                        read_even_q;  // read of the entry held in even_q

  assign in_pop = enable_i && !prep_busy_q && !ready_valid_q && !in_empty;

  always_comb begin
    cum_ce   = 1'b0;
    cum_we   = 1'b0;
    cum_addr = write_addr_q;
    if (prep_busy_q) begin
      unique case (prep_step_q)
        3'd0: begin
          cum_ce   = 1'b1;
          cum_addr = write_addr_q - HistLog2'(mode_i.pre_len);
        end
        3'd1: begin
          cum_ce   = 1'b1;
          cum_addr = write_addr_q - HistLog2'(mode_i.post_len);
        end
        3'd4: begin
          cum_ce = write_addr_q[0];
          cum_we = write_addr_q[0];
        end
        default: ;
      endcase
    end
  end

  // Two entries share a word, so an even entry waits in even_q for the next sample and
  // both are written then. A read of the waiting entry is taken from even_q.
  eu_ram_sp #(
      .Depth(1 << (HistLog2 - 1)),
      .Width(2 * EnergyWidth)
  ) u_cumulative (
      .clk_i  (clk_i),
      .ce_i   (cum_ce),
      .we_i   (cum_we),
      .addr_i (cum_addr[HistLog2-1:1]),
      .wdata_i({cumulative_q, even_q}),
      .rdata_o(cum_pair)
  );

  always_ff @(posedge clk_i) begin
    if (cum_ce && !cum_we) begin
      read_odd_q  <= cum_addr[0];
      read_even_q <= write_addr_q[0] && (cum_addr == write_addr_q - 1'b1);
    end
    if (prep_busy_q && prep_step_q == 3'd4 && !write_addr_q[0]) begin
      even_q <= cumulative_q;
    end
  end

  assign cum_rdata = read_even_q ? even_q : cum_pair[read_odd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_busy_q   <= 1'b0;
      prep_step_q   <= '0;
      write_addr_q  <= '0;
      fill_q        <= '0;
      cumulative_q  <= '0;
      ready_valid_q <= 1'b0;
    end else if (!enable_i) begin
      prep_busy_q   <= 1'b0;
      prep_step_q   <= '0;
      fill_q        <= '0;
      cumulative_q  <= '0;
      ready_valid_q <= 1'b0;
    end else begin
      if (ready_take_i) begin
        ready_valid_q <= 1'b0;
      end
      if (in_pop) begin
        prep_busy_q <= 1'b1;
        prep_step_q <= '0;
      end else if (prep_busy_q) begin
        prep_step_q <= prep_step_q + 1'b1;
        if (prep_step_q == 3'd2) begin
          cumulative_q[SplitLow-1:0] <= cumulative_q[SplitLow-1:0] + energy_q[SplitLow-1:0];
        end
        if (prep_step_q == 3'd3) begin
          cumulative_q[EnergyWidth-1:SplitLow] <= cumulative_q[EnergyWidth-1:SplitLow]
              + (EnergyWidth - SplitLow)'(energy_q[32:SplitLow])
              + (EnergyWidth - SplitLow)'(carry_q);
        end
        if (prep_step_q == 3'd6) begin
          prep_busy_q   <= 1'b0;
          ready_valid_q <= 1'b1;
          write_addr_q  <= write_addr_q + 1'b1;
          if (fill_q <= FillWidth'(1 << HistLog2)) begin
            fill_q <= fill_q + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_pop) begin
      prep_word_q <= in_word;
    end
    square_re_q <= 32'(prep_word_q.sample.re) * 32'(prep_word_q.sample.re);
    square_im_q <= 32'(prep_word_q.sample.im) * 32'(prep_word_q.sample.im);
    energy_q    <= 33'(square_re_q) + 33'(square_im_q);
    if (prep_busy_q) begin
      unique case (prep_step_q)
        3'd1:    past_pre_q <= cum_rdata;
        3'd2: begin
          past_post_q <= cum_rdata;
          carry_q     <= (23'(cumulative_q[SplitLow-1:0]) + 23'(energy_q[SplitLow-1:0]))
                         >> SplitLow != 0;
        end
        3'd4: begin
          {borrow_pre_q, window_pre_q[SplitLow-1:0]} <=
              {1'b0, cumulative_q[SplitLow-1:0]} - {1'b0, past_pre_q[SplitLow-1:0]};
          {borrow_post_q, window_post_q[SplitLow-1:0]} <=
              {1'b0, cumulative_q[SplitLow-1:0]} - {1'b0, past_post_q[SplitLow-1:0]};
        end
        3'd5: begin
          window_pre_q[EnergyWidth-1:SplitLow] <= cumulative_q[EnergyWidth-1:SplitLow]
              - past_pre_q[EnergyWidth-1:SplitLow] - (EnergyWidth - SplitLow)'(borrow_pre_q);
          window_post_q[EnergyWidth-1:SplitLow] <= cumulative_q[EnergyWidth-1:SplitLow]
              - past_post_q[EnergyWidth-1:SplitLow] - (EnergyWidth - SplitLow)'(borrow_post_q);
        end
        3'd6: begin
          ready_word_q    <= prep_word_q;
          ready_addr_q    <= write_addr_q;
          ready_fill_q    <= (fill_q <= FillWidth'(1 << HistLog2)) ? fill_q + 1'b1 : fill_q;
          ready_ex_pre_q  <= window_pre_q;
          ready_ex_post_q <= window_post_q;
          ready_pos_pre   <= prep_word_q.index - FrameIdxWidth'(mode_i.pre_len) + 1'b1;
          ready_pos_post  <= prep_word_q.index - FrameIdxWidth'(mode_i.post_len) + 1'b1;
        end
        default: ;
      endcase
    end
  end

  assign ready_valid_o    = ready_valid_q;
  assign ready_index_o    = ready_word_q.index;
  assign ready_sample_o   = ready_word_q.sample;
  assign ready_addr_o     = ready_addr_q;
  assign ready_fill_o     = ready_fill_q;
  assign ready_ex_pre_o   = ready_ex_pre_q;
  assign ready_ex_post_o  = ready_ex_post_q;
  assign ready_pos_pre_o  = ready_pos_pre;
  assign ready_pos_post_o = ready_pos_post;

  // ASSERTIONS
`ifndef SYNTHESIS
  no_input_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid_q |-> !in_full)
  else $error("detector input FIFO overflow, frames arrive faster than the correlator runs");
`endif

endmodule
