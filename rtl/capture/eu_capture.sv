// Capture chain from the TDM pins to baseband frames, with channel health and gap reporting.
module eu_capture
  import eu_pkg::*;
#(
    parameter eu_cfg_t     Cfg       = EuCfgDefault,
    parameter int unsigned FifoDepth = 8
) (
    input  logic                               tdm_bclk_i,
    input  logic                               tdm_rst_ni,
    input  logic                               tdm_fsync_i,
    input  logic         [Cfg.NumTdmLines-1:0] tdm_data_i,
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               enable_i,
    input  eu_mode_t                           mode_i,
    input  eu_tbl_wr_t                         tbl_wr_i,
    output logic                               bb_valid_o,
    output eu_bb_frame_t                       bb_frame_o,
    output logic                               bb_skip_o,        // capture stop
    output frame_idx_t                         bb_next_index_o,  // first index no taken frame owes
    output eu_health_t                         health_o,
    output logic         [               31:0] gap_count_o
);

  // RESETS
  // The deserializer and the event crossings leave reset only when both
  // domains are out of reset, like the FIFO, so a core reset alone makes the
  // deserializer wait for the next frame sync. The core side sees a TDM reset
  // only through the FIFO's read reset, on its own clock edges.
  logic rst_n;
  logic both_rst_n;
  logic tdm_side_rst_n;
  logic core_side_rst_n;

  eu_rst_sync #(
      .Stages(1)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign both_rst_n = tdm_rst_ni && rst_n;

  eu_rst_sync u_rst_sync_tdm (
      .clk_i (tdm_bclk_i),
      .rst_ni(both_rst_n),
      .rst_no(tdm_side_rst_n)
  );

  // DESERIALIZER
  eu_adc_frame_t tdm_frame;
  logic          tdm_frame_valid;
  logic          fifo_full;
  logic          tdm_frame_err;
  logic          tdm_overflow;
  logic          frame_err_toggle_q;
  logic          overflow_toggle_q;

  eu_tdm_rx #(
      .Cfg(Cfg)
  ) u_tdm_rx (
      .clk_i        (tdm_bclk_i),
      .rst_ni       (tdm_side_rst_n),
      .fsync_i      (tdm_fsync_i),
      .data_i       (tdm_data_i),
      .frame_valid_o(tdm_frame_valid),
      .frame_o      (tdm_frame),
      .full_i       (fifo_full),
      .frame_err_o  (tdm_frame_err),
      .overflow_o   (tdm_overflow)
  );

  always_ff @(posedge tdm_bclk_i or negedge tdm_side_rst_n) begin
    if (!tdm_side_rst_n) begin
      frame_err_toggle_q <= 1'b0;
      overflow_toggle_q  <= 1'b0;
    end else begin
      frame_err_toggle_q <= frame_err_toggle_q ^ tdm_frame_err;
      overflow_toggle_q  <= overflow_toggle_q ^ tdm_overflow;
    end
  end

  // CLOCK CROSSING
  eu_adc_frame_t fifo_frame;
  logic          fifo_empty;
  logic          frame_pop;
  logic          frame_take;

  eu_async_fifo #(
      .Width($bits(eu_adc_frame_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .wclk_i (tdm_bclk_i),
      .wrst_ni(tdm_rst_ni),
      .push_i (tdm_frame_valid),
      .data_i (tdm_frame),
      .full_o (fifo_full),
      .rclk_i (clk_i),
      .rrst_ni(rst_n),
      .pop_i  (frame_pop),
      .data_o (fifo_frame),
      .empty_o(fifo_empty),
      .rrst_no(core_side_rst_n)
  );

  // EVENTS INTO THE CORE CLOCK
  // Toggles cross in three flops and stay apart for a whole bit clock, which
  // the core clock samples at least twice. A TDM reset clears the toggles at
  // once, and the extra flop lets the read reset, two flops behind the TDM
  // reset, clear the crossing before that clearing could look like an event.
  localparam int unsigned EventStages = 3;

  logic frame_err_sync;
  logic overflow_sync;
  logic frame_err_seen_q;
  logic overflow_seen_q;
  logic core_side_q;
  logic frame_err_event;
  logic overflow_event;
  logic tdm_reset_event;
  logic gap_event;

  eu_sync #(
      .Stages(EventStages)
  ) u_sync_frame_err (
      .clk_i (clk_i),
      .rst_ni(core_side_rst_n),
      .d_i   (frame_err_toggle_q),
      .q_o   (frame_err_sync)
  );

  eu_sync #(
      .Stages(EventStages)
  ) u_sync_overflow (
      .clk_i (clk_i),
      .rst_ni(core_side_rst_n),
      .d_i   (overflow_toggle_q),
      .q_o   (overflow_sync)
  );

  always_ff @(posedge clk_i or negedge core_side_rst_n) begin
    if (!core_side_rst_n) begin
      frame_err_seen_q <= 1'b0;
      overflow_seen_q  <= 1'b0;
    end else begin
      frame_err_seen_q <= frame_err_sync;
      overflow_seen_q  <= overflow_sync;
    end
  end

  // A fall of the read reset while the core runs is one TDM reset.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      core_side_q <= 1'b0;
    end else begin
      core_side_q <= core_side_rst_n;
    end
  end

  assign frame_err_event = frame_err_sync ^ frame_err_seen_q;
  assign overflow_event  = overflow_sync ^ overflow_seen_q;
  assign tdm_reset_event = core_side_q && !core_side_rst_n;
  assign gap_event       = frame_err_event || overflow_event || tdm_reset_event;

  // GAP REPORTING
  // gap_q comes one cycle after the event, like the DDC's registered next index, so in the cycle
  // of health_o.gap bb_next_index_o holds the value of the cycle the event was seen in.
  logic     gap_q;
  logic     frame_err_q;
  ch_mask_t dead;
  ch_mask_t clip;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      gap_q       <= 1'b0;
      frame_err_q <= 1'b0;
      gap_count_o <= '0;
    end else begin
      gap_q       <= gap_event;
      frame_err_q <= frame_err_event;
      if (gap_event) begin
        gap_count_o <= gap_count_o + 32'd1;
      end
    end
  end

  // TABLE WRITE REGISTER
  eu_tbl_wr_t tbl_wr;

  eu_tbl_wr_reg u_tbl_wr_reg (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .tbl_wr_i(tbl_wr_i),
      .tbl_wr_o(tbl_wr)
  );

  // DOWNCONVERSION
  eu_ddc #(
      .Cfg(Cfg)
  ) u_ddc (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .enable_i     (enable_i),
      .mode_i       (mode_i),
      .tbl_wr_i     (tbl_wr),
      .frame_valid_i(!fifo_empty),
      .frame_i      (fifo_frame),
      .frame_pop_o  (frame_pop),
      .frame_take_o (frame_take),
      .bb_valid_o   (bb_valid_o),
      .bb_frame_o   (bb_frame_o),
      .skip_o       (bb_skip_o),
      .next_index_o (bb_next_index_o)
  );

  // CHANNEL HEALTH
  eu_chan_health #(
      .Cfg(Cfg)
  ) u_health (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .mode_i       (mode_i),
      .frame_valid_i(frame_take),
      .frame_i      (fifo_frame),
      .dead_o       (dead),
      .clip_o       (clip)
  );

  assign health_o.dead      = dead;
  assign health_o.clip      = clip;
  assign health_o.gap       = gap_q;
  assign health_o.frame_err = frame_err_q;

  // ASSERTIONS
  // Yosys reads no implications, so synthesis skips them.
`ifndef SYNTHESIS
  no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_n) frame_pop |-> !fifo_empty)
  else $error("eu_capture pop from an empty FIFO");
  frame_err_is_gap :
  assert property (@(posedge clk_i) disable iff (!rst_n) frame_err_q |-> gap_q)
  else $error("eu_capture framing error without a gap");
`endif

endmodule
