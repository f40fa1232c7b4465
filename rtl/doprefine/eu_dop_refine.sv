// Second Doppler pass: lag profiles of both spans, same-path peaks and fine timing.
module eu_dop_refine
  import eu_pkg::*;
#(
    parameter eu_cfg_t     Cfg       = EuCfgDefault,
    parameter type         span_t    = eu_rs_span_t,
    parameter type         point_t   = eu_rs_point_t,
    parameter type         ref_req_t = eu_ref_rd_req_t,
    parameter type         ref_rsp_t = eu_ref_rd_rsp_t,
    parameter type         rsp_t     = eu_refine_rsp_t,
    parameter type         fft_req_t = eu_fft_req_t,
    parameter type         fft_rsp_t = eu_fft_rsp_t,
    parameter type         mem_req_t = eu_mem_req_t,
    parameter type         mem_rsp_t = eu_mem_rsp_t,
    parameter type         cmd_t     = eu_dr_pkg::eu_dr_xcorr_cmd_t,
    parameter type         power_t   = eu_dr_pkg::eu_dr_power_t,
    parameter int unsigned ChunkLog2 = 4
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // pass control from eu_job_seq
    input  eu_job_t  job_i,
    input  logic     start_valid_i,
    output logic     start_ready_o,
    input  logic     abort_i,
    output logic     rsp_valid_o,
    output rsp_t     rsp_o,
    output logic     busy_o,
    // span requests to eu_resampler
    output logic     span_valid_o,
    input  logic     span_ready_i,
    output span_t    span_o,
    input  logic     point_valid_i,
    output logic     point_ready_o,
    input  point_t   point_i,
    input  logic     span_done_i,
    input  logic     span_error_i,
    // reference read port of eu_detector
    output ref_req_t ref_req_o,
    input  ref_rsp_t ref_rsp_i,
    // transform engine and scratch for the profile correlation
    output fft_req_t fft_req_o,
    input  fft_rsp_t fft_rsp_i,
    output mem_req_t rd_req_o,
    input  mem_rsp_t rd_rsp_i,
    output mem_req_t wr_req_o,
    input  mem_rsp_t wr_rsp_i
);

  // RESET RELEASE
  logic rst_n;

  eu_rst_sync #(
      .Stages(1)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned CorrWidth = 37;
  localparam int unsigned IndexWidth = $clog2(2 * Cfg.RefineWinMax + 1);

  typedef logic [IndexWidth-1:0] index_t;

  // PASS SEQUENCE
  logic               post;
  logic        [12:0] len;
  logic               bank;
  ch_mask_t           chan_mask;
  logic        [11:0] win;
  logic               abort;
  logic               stop;
  logic               xcorr_cmd_valid;
  logic               xcorr_cmd_ready;
  cmd_t               xcorr_cmd;
  logic               span_written;
  logic               xcorr_open;
  logic               xcorr_done;
  logic               xcorr_error;
  logic               profile_idle;
  logic               search;
  logic               search_done;
  logic               found;
  index_t             peak_pre;
  index_t             peak_post;
  logic               snap;
  logic               mac_start;
  logic               snap_run;
  logic               drain;
  logic               mac_busy;
  logic               fine_start;
  logic               fine_done;
  logic signed [10:0] fine_offset;

  eu_dr_seq #(
      .Cfg   (Cfg),
      .span_t(span_t),
      .rsp_t (rsp_t),
      .cmd_t (cmd_t)
  ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .job_i         (job_i),
      .start_valid_i (start_valid_i),
      .start_ready_o (start_ready_o),
      .abort_i       (abort_i),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_o         (rsp_o),
      .busy_o        (busy_o),
      .span_valid_o  (span_valid_o),
      .span_ready_i  (span_ready_i),
      .span_o        (span_o),
      .span_done_i   (span_done_i),
      .span_error_i  (span_error_i),
      .post_o        (post),
      .len_o         (len),
      .bank_o        (bank),
      .chan_mask_o   (chan_mask),
      .win_o         (win),
      .abort_o       (abort),
      .stop_o        (stop),
      .xcorr_valid_o (xcorr_cmd_valid),
      .xcorr_ready_i (xcorr_cmd_ready),
      .xcorr_cmd_o   (xcorr_cmd),
      .span_written_o(span_written),
      .xcorr_open_o  (xcorr_open),
      .xcorr_done_i  (xcorr_done),
      .xcorr_error_i (xcorr_error),
      .profile_idle_i(profile_idle),
      .search_o      (search),
      .search_done_i (search_done),
      .found_i       (found),
      .peak_pre_i    (peak_pre),
      .peak_post_i   (peak_post),
      .snap_o        (snap),
      .snap_start_o  (mac_start),
      .snap_run_o    (snap_run),
      .drain_o       (drain),
      .snap_busy_i   (mac_busy),
      .fine_start_o  (fine_start),
      .fine_done_i   (fine_done),
      .fine_offset_i (fine_offset)
  );

  // CORRELATION BY TRANSFORMS
  logic     xcorr_abort;
  logic     power_valid;
  logic     power_ready;
  power_t   power;
  ref_req_t xcorr_ref_req;
  ref_rsp_t xcorr_ref_rsp;
  ref_req_t mac_ref_req;
  ref_rsp_t mac_ref_rsp;

  // A failed span never completes in scratch, so the correlation is stopped with it.
  assign xcorr_abort = abort_i || stop;

  eu_dr_xcorr #(
      .Cfg      (Cfg),
      .fft_req_t(fft_req_t),
      .fft_rsp_t(fft_rsp_t),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t),
      .ref_req_t(ref_req_t),
      .ref_rsp_t(ref_rsp_t),
      .cmd_t    (cmd_t),
      .power_t  (power_t)
  ) u_xcorr (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cmd_valid_i  (xcorr_cmd_valid),
      .cmd_ready_o  (xcorr_cmd_ready),
      .cmd_i        (xcorr_cmd),
      .span_ready_i (span_written),
      .abort_i      (xcorr_abort),
      .power_valid_o(power_valid),
      .power_ready_i(power_ready),
      .power_o      (power),
      .done_o       (xcorr_done),
      .error_o      (xcorr_error),
      .fft_req_o    (fft_req_o),
      .fft_rsp_i    (fft_rsp_i),
      .rd_req_o     (rd_req_o),
      .rd_rsp_i     (rd_rsp_i),
      .wr_req_o     (wr_req_o),
      .wr_rsp_i     (wr_rsp_i),
      .ref_req_o    (xcorr_ref_req),
      .ref_rsp_i    (xcorr_ref_rsp)
  );

  // REFERENCE PORT SHARING
  // The correlation owns the port from its command to its done, the snapshot lanes otherwise.
  // The selected request enters a one-entry register that drives the detector, and a read
  // counts as taken when it enters the register.
  ref_req_t ref_select;
  ref_req_t ref_req_q;
  logic     ref_load;

  assign ref_select = xcorr_open ? xcorr_ref_req : mac_ref_req;
  assign ref_load   = !ref_req_q.valid || ref_rsp_i.ready;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ref_req_q <= '0;
    end else if (ref_load) begin
      ref_req_q <= ref_select;
    end
  end

  assign ref_req_o = ref_req_q;

  always_comb begin
    xcorr_ref_rsp       = ref_rsp_i;
    mac_ref_rsp         = ref_rsp_i;
    xcorr_ref_rsp.ready = ref_load;
    mac_ref_rsp.ready   = ref_load;
    if (xcorr_open) begin
      mac_ref_rsp.ready = 1'b0;
      mac_ref_rsp.valid = 1'b0;
    end else begin
      xcorr_ref_rsp.ready = 1'b0;
      xcorr_ref_rsp.valid = 1'b0;
    end
  end

  // SNAPSHOT CORRELATOR
  logic                                  mac_point_ready;
  logic [CorrWidth-1:0]                  snap_spread;
  logic                                  snap_read;
  logic [          3:0]                  snap_read_lag;
  logic [    NumCh-1:0][2*CorrWidth-1:0] snap_word;

  eu_dr_snap #(
      .Cfg      (Cfg),
      .ref_req_t(ref_req_t),
      .ref_rsp_t(ref_rsp_t),
      .ChunkLog2(ChunkLog2)
  ) u_snap (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .start_i      (mac_start),
      .stop_i       (stop),
      .run_i        (snap_run),
      .len_i        (len),
      .post_i       (post),
      .bank_i       (bank),
      .chan_mask_i  (chan_mask),
      .point_valid_i(point_valid_i),
      .point_ready_o(mac_point_ready),
      .point_i      (point_i.sample),
      .ref_req_o    (mac_ref_req),
      .ref_rsp_i    (mac_ref_rsp),
      .spread_o     (snap_spread),
      .read_i       (snap_read),
      .read_lag_i   (snap_read_lag),
      .read_data_o  (snap_word),
      .busy_o       (mac_busy)
  );

  // Points are dropped while the pass stops, so the resampler can drain.
  assign point_ready_o = mac_point_ready || (stop && drain);

  // PROFILES AND PEAK SEARCH
  logic signed [IndexWidth:0] align;

  eu_dr_profile #(
      .Cfg    (Cfg),
      .power_t(power_t)
  ) u_profile (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (start_valid_i && start_ready_o),
      .stop_i       (abort),
      .win_i        (win),
      .power_valid_i(power_valid),
      .power_ready_o(power_ready),
      .power_post_i (post),
      .power_i      (power),
      .idle_o       (profile_idle),
      .search_i     (search),
      .done_o       (search_done),
      .found_o      (found),
      .align_o      (align),
      .peak_pre_o   (peak_pre),
      .peak_post_o  (peak_post)
  );

  // FINE TIMING
  eu_dr_fine u_fine (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .start_i     (fine_start),
      .stop_i      (abort),
      .spread_i    (snap_spread),
      .read_o      (snap_read),
      .read_lag_o  (snap_read_lag),
      .word_i      (snap_word),
      .grid_valid_o(),
      .grid_power_o(),
      .done_o      (fine_done),
      .offset_o    (fine_offset)
  );

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_n) power_valid |-> xcorr_open && !snap)
  else $error("%m: channel power outside a correlation");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      point_valid_i && point_ready_o && point_i.last && !stop |-> snap_run)
  else $error("%m: span point outside a snapshot chunk");

  assert property (@(posedge clk_i) disable iff (!rst_n) !(ref_select.valid && !xcorr_open
                                                             && xcorr_ref_req.valid))
  else $error("%m: reference read from the correlation outside its command");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      ref_req_o.valid && !ref_rsp_i.ready |=> $stable(
      ref_req_o
  ))
  else $error("%m: reference read changed before the detector took it");

  assert property (@(posedge clk_i) disable iff (!rst_n) snap_read |-> !mac_busy)
  else $error("%m: snapshot read while the lanes run");

endmodule
