// Residual CFO search and demodulation pass of one block.
module eu_cfo #(
    parameter eu_pkg::eu_cfg_t Cfg = eu_pkg::EuCfgDefault,
    parameter type mem_req_t = eu_pkg::eu_mem_req_t,
    parameter type mem_rsp_t = eu_pkg::eu_mem_rsp_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  eu_pkg::eu_job_t      job_i,
    input  logic                 abort_i,
    input  logic                 cmd_valid_i,
    output logic                 cmd_ready_o,
    input  eu_pkg::eu_blk_cmd_t  cmd_i,
    output logic                 done_valid_o,
    output eu_pkg::eu_blk_done_t done_o,
    output eu_pkg::eu_map_req_t  map_req_o,
    input  eu_pkg::eu_map_rsp_t  map_rsp_i,
    output eu_pkg::eu_fft_req_t  fft_req_o,
    input  eu_pkg::eu_fft_rsp_t  fft_rsp_i,
    output mem_req_t             rd_req_o,
    input  mem_rsp_t             rd_rsp_i,
    output mem_req_t             wr_req_o,
    input  mem_rsp_t             wr_rsp_i
);

  import eu_pkg::*;
  import eu_cfo_pkg::*;

  // RESET RELEASE
  logic rst_n;

  eu_rst_sync #(
      .Stages(1)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // JOB RECORD
  // The job record is constant while the unit runs and its first use follows the setup wait,
  // so it is registered to keep the ports off the address and search arithmetic.
  eu_mode_t mode_q;
  addr_t    scratch_base_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      mode_q         <= '0;
      scratch_base_q <= '0;
    end else begin
      mode_q         <= job_i.mode;
      scratch_base_q <= job_i.scratch_base;
    end
  end

  // SEARCH
  eu_blk_cmd_t             cmd_q;
  logic                    idle;
  logic                    drain;
  logic                    flush;
  logic                    finishing;
  logic                    draining;
  logic                    finish_ok;
  logic                    drain_ok;
  logic                    addr_ready;
  logic                    eval_valid;
  eval_t                   eval;
  logic                    feed_ready;
  logic                    spectrum_ready;
  logic                    chan_done;
  logic        [      2:0] chan_done_ch;
  chan_stat_t              chan_stat;
  logic                    point_done;
  eval_t                   point_eval;
  eu_float_t               point_energy;
  chan_stat_t  [NumCh-1:0] best_stat;
  logic        [      5:0] grid_best;
  addr_t       [NumCh-1:0] rs_base;
  addr_t       [NumCh-1:0] y_base;
  addr_t       [NumCh-1:0] pilot_base;

  eu_cfo_search u_search (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .mode_i          (mode_q),
      .abort_i         (abort_i),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_ready_o     (idle),
      .cmd_i           (cmd_i),
      .cmd_o           (cmd_q),
      .addr_ready_i    (addr_ready),
      .eval_valid_o    (eval_valid),
      .feed_ready_i    (feed_ready),
      .spectrum_ready_i(spectrum_ready),
      .eval_o          (eval),
      .chan_done_i     (chan_done),
      .chan_done_ch_i  (chan_done_ch),
      .chan_stat_i     (chan_stat),
      .point_done_i    (point_done),
      .point_eval_i    (point_eval),
      .point_energy_i  (point_energy),
      .best_stat_o     (best_stat),
      .grid_best_o     (grid_best),
      .drain_o         (drain),
      .flush_o         (flush),
      .finishing_o     (finishing),
      .draining_o      (draining),
      .finish_ok_i     (finish_ok),
      .drain_ok_i      (drain_ok)
  );

  // SUB-UNITS

  eu_cfo_addr u_addr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .start_i       (idle && cmd_valid_i),
      .mode_i        (mode_q),
      .scratch_base_i(scratch_base_q),
      .slot_i        (cmd_q.slot),
      .ready_o       (addr_ready),
      .rs_base_o     (rs_base),
      .y_base_o      (y_base),
      .pilot_base_o  (pilot_base)
  );

  logic                          fft_cmd_valid;
  logic         [           3:0] fft_cmd_log2n;
  logic                          fft_in_valid;
  cplx18_t                       fft_in_data;
  logic                          fft_granted;
  logic                          feed_quiet;
  logic                          spectrum_quiet;
  logic                          writer_quiet;
  logic                          writer_idle;
  logic                          rd_error;
  logic                          wr_error;
  logic                          fft_out_ready;
  logic                          room;
  logic                          y_valid;
  cplx16_t                       y_data;
  logic         [           2:0] y_ch;
  logic                          pilot_valid;
  cplx16_t                       pilot_data;
  logic         [IndexWidth-1:0] pilot_index;
  logic                          pilot_last;
  logic         [           2:0] pilot_ch;
  logic                          info_valid;
  logic                          info_ready;
  logic         [           2:0] info_ch;
  eu_info_cfo_t                  info;
  logic         [           2:0] xforms_q;
  logic                          xform_end;
  logic                          demod_done_q;
  logic                          axi_error_q;
  mem_req_t                      feed_rd_req;
  mem_rsp_t                      feed_rd_rsp;
  mem_req_t                      writer_wr_req;
  mem_rsp_t                      writer_wr_rsp;

  eu_cfo_feed #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_feed (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .mode_i      (mode_q),
      .rs_base_i   (rs_base),
      .drain_i     (drain),
      .flush_i     (flush),
      .eval_valid_i(eval_valid && spectrum_ready),
      .eval_ready_o(feed_ready),
      .eval_i      (eval),
      .rd_req_o    (feed_rd_req),
      .rd_rsp_i    (feed_rd_rsp),
      .cmd_valid_o (fft_cmd_valid),
      .cmd_log2n_o (fft_cmd_log2n),
      .cmd_ready_i (fft_rsp_i.cmd_ready),
      .in_valid_o  (fft_in_valid),
      .in_data_o   (fft_in_data),
      .in_ready_i  (fft_rsp_i.in_ready),
      .granted_o   (fft_granted),
      .rd_error_o  (rd_error),
      .quiet_o     (feed_quiet)
  );

  eu_cfo_spectrum #(
      .Cfg(Cfg)
  ) u_spectrum (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .mode_i        (mode_q),
      .drain_i       (drain),
      .flush_i       (flush),
      .eval_valid_i  (eval_valid && feed_ready),
      .eval_ready_o  (spectrum_ready),
      .eval_i        (eval),
      .best_stat_i   (best_stat),
      .cfo_index_i   (8'(grid_best)),
      .out_valid_i   (fft_rsp_i.out_valid),
      .out_data_i    (fft_rsp_i.out_data),
      .out_last_i    (fft_rsp_i.out_last),
      .out_exp_i     (fft_rsp_i.out_exp),
      .out_ready_o   (fft_out_ready),
      .map_req_o     (map_req_o),
      .map_rsp_i     (map_rsp_i),
      .room_i        (room),
      .y_valid_o     (y_valid),
      .y_o           (y_data),
      .y_ch_o        (y_ch),
      .pilot_valid_o (pilot_valid),
      .pilot_o       (pilot_data),
      .pilot_index_o (pilot_index),
      .pilot_last_o  (pilot_last),
      .pilot_ch_o    (pilot_ch),
      .info_valid_o  (info_valid),
      .info_ready_i  (info_ready),
      .info_ch_o     (info_ch),
      .info_o        (info),
      .chan_done_o   (chan_done),
      .chan_done_ch_o(chan_done_ch),
      .chan_stat_o   (chan_stat),
      .point_done_o  (point_done),
      .point_eval_o  (point_eval),
      .point_energy_o(point_energy),
      .quiet_o       (spectrum_quiet)
  );

  eu_cfo_writer #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_writer (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .mode_i        (mode_q),
      .scratch_base_i(scratch_base_q),
      .slot_i        (cmd_q.slot),
      .y_base_i      (y_base),
      .pilot_base_i  (pilot_base),
      .drain_i       (drain),
      .flush_i       (flush),
      .y_valid_i     (y_valid),
      .y_i           (y_data),
      .y_ch_i        (y_ch),
      .pilot_valid_i (pilot_valid),
      .pilot_i       (pilot_data),
      .pilot_index_i (pilot_index),
      .pilot_last_i  (pilot_last),
      .pilot_ch_i    (pilot_ch),
      .info_valid_i  (info_valid),
      .info_ready_o  (info_ready),
      .info_ch_i     (info_ch),
      .info_i        (info),
      .room_o        (room),
      .wr_req_o      (writer_wr_req),
      .wr_rsp_i      (writer_wr_rsp),
      .wr_error_o    (wr_error),
      .quiet_o       (writer_quiet),
      .idle_o        (writer_idle)
  );

  // MEMORY PORT REGISTERS
  // AR, AW and W each leave through a skid slice, so the manager sees valid and payload from
  // flops. The sub-units count a burst as outstanding from its handshake with the slice.
  logic    ar_ready;
  logic    ar_out_valid;
  ax_t     ar_in;
  ax_t     ar_out;
  logic    aw_ready;
  logic    aw_out_valid;
  ax_t     aw_in;
  ax_t     aw_out;
  logic    w_ready;
  logic    w_out_valid;
  w_beat_t w_in;
  w_beat_t w_out;

  assign ar_in = '{addr: feed_rd_req.ar_addr, len: feed_rd_req.ar_len};
  assign aw_in = '{addr: writer_wr_req.aw_addr, len: writer_wr_req.aw_len};
  assign w_in = '{
          data: writer_wr_req.w_data,
          strb: writer_wr_req.w_strb,
          last: writer_wr_req.w_last
      };

  eu_skid #(
      .data_t(ax_t)
  ) u_ar_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(feed_rd_req.ar_valid),
      .ready_o(ar_ready),
      .data_i (ar_in),
      .valid_o(ar_out_valid),
      .ready_i(rd_rsp_i.ar_ready),
      .data_o (ar_out)
  );

  eu_skid #(
      .data_t(ax_t)
  ) u_aw_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(writer_wr_req.aw_valid),
      .ready_o(aw_ready),
      .data_i (aw_in),
      .valid_o(aw_out_valid),
      .ready_i(wr_rsp_i.aw_ready),
      .data_o (aw_out)
  );

  eu_skid #(
      .data_t(w_beat_t)
  ) u_w_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(writer_wr_req.w_valid),
      .ready_o(w_ready),
      .data_i (w_in),
      .valid_o(w_out_valid),
      .ready_i(wr_rsp_i.w_ready),
      .data_o (w_out)
  );

  always_comb begin
    rd_req_o               = feed_rd_req;
    rd_req_o.ar_valid      = ar_out_valid;
    rd_req_o.ar_addr       = ar_out.addr;
    rd_req_o.ar_len        = ar_out.len;

    feed_rd_rsp            = rd_rsp_i;
    feed_rd_rsp.ar_ready   = ar_ready;

    wr_req_o               = writer_wr_req;
    wr_req_o.aw_valid      = aw_out_valid;
    wr_req_o.aw_addr       = aw_out.addr;
    wr_req_o.aw_len        = aw_out.len;
    wr_req_o.w_valid       = w_out_valid;
    wr_req_o.w_data        = w_out.data;
    wr_req_o.w_strb        = w_out.strb;
    wr_req_o.w_last        = w_out.last;

    writer_wr_rsp          = wr_rsp_i;
    writer_wr_rsp.aw_ready = aw_ready;
    writer_wr_rsp.w_ready  = w_ready;
  end

  // FFT CLIENT
  assign fft_req_o.cmd_valid   = fft_cmd_valid;
  assign fft_req_o.cmd_log2n   = fft_cmd_log2n;
  assign fft_req_o.cmd_inverse = 1'b0;
  assign fft_req_o.in_valid    = fft_in_valid;
  assign fft_req_o.in_data     = fft_in_data;
  assign fft_req_o.out_ready   = fft_out_ready;

  assign xform_end             = fft_rsp_i.out_valid && fft_out_ready && fft_rsp_i.out_last;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      xforms_q     <= '0;
      demod_done_q <= 1'b0;
      axi_error_q  <= 1'b0;
    end else begin
      xforms_q <= xforms_q + 3'(fft_granted) - 3'(xform_end);
      if (idle) begin
        demod_done_q <= 1'b0;
        axi_error_q  <= 1'b0;
      end else begin
        if (point_done && point_eval.demod) begin
          demod_done_q <= 1'b1;
        end
        if (rd_error || wr_error) begin
          axi_error_q <= 1'b1;
        end
      end
    end
  end

  // COMPLETION
  logic all_quiet;

  assign all_quiet = feed_quiet && spectrum_quiet && writer_quiet && (xforms_q == '0);
  assign finish_ok = finishing && !abort_i && all_quiet && writer_idle
                     && (demod_done_q || cmd_q.chan_mask == '0);
  assign drain_ok = draining && all_quiet;

  assign cmd_ready_o = idle;

  // Done leaves one cycle after the finish or drain condition. The search is idle by then and
  // may take the next command, so the report is held in its own register.
  logic         done_valid_q;
  eu_blk_done_t done_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= finish_ok || drain_ok;
      if (finish_ok || drain_ok) begin
        done_q.tag       <= cmd_q.tag;
        done_q.blk       <= cmd_q.blk;
        done_q.slot      <= cmd_q.slot;
        done_q.axi_error <= axi_error_q;
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o       = done_q;

  // ASSERTIONS
  a_transforms_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(xforms_q == 3'd7 && fft_granted))
  else $error("eu_cfo: too many transforms in flight");

  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(done_valid_o && $past(done_valid_o)))
  else $error("eu_cfo: done reported twice");

endmodule
