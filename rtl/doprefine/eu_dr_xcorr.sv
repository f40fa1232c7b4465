// Lag correlation of one refinement span by forward and inverse transforms on the FFT engine.
module eu_dr_xcorr
  import eu_pkg::*;
  import eu_dr_pkg::*;
#(
    parameter eu_cfg_t Cfg       = EuCfgDefault,
    parameter type     cmd_t     = eu_dr_xcorr_cmd_t,
    parameter type     power_t   = eu_dr_power_t,
    parameter type     fft_req_t = eu_fft_req_t,
    parameter type     fft_rsp_t = eu_fft_rsp_t,
    parameter type     mem_req_t = eu_mem_req_t,
    parameter type     mem_rsp_t = eu_mem_rsp_t,
    parameter type     ref_req_t = eu_ref_rd_req_t,
    parameter type     ref_rsp_t = eu_ref_rd_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  cmd_t     cmd_i,
    input  logic     span_ready_i,
    input  logic     abort_i,
    output logic     power_valid_o,
    input  logic     power_ready_i,
    output power_t   power_o,
    output logic     done_o,
    output logic     error_o,
    output fft_req_t fft_req_o,
    input  fft_rsp_t fft_rsp_i,
    output mem_req_t rd_req_o,
    input  mem_rsp_t rd_rsp_i,
    output mem_req_t wr_req_o,
    input  mem_rsp_t wr_rsp_i,
    output ref_req_t ref_req_o,
    input  ref_rsp_t ref_rsp_i
);

  localparam int unsigned MaxItems = 2 * NumCh;  // a forward and an inverse per channel
  localparam int unsigned ItemWidth = $clog2(MaxItems + 2);
  localparam int unsigned PointWidth = Cfg.FftMaxLog2 + 1;
  localparam int unsigned RefDepth = 8;
  localparam int unsigned RefCountWidth = $clog2(RefDepth + 1);
  localparam int unsigned ProductShift = 15;  // product bits dropped ahead of the inverse
  localparam int unsigned SpecShift = 2;  // transform bits dropped in the stored spectrum

  typedef logic [ItemWidth-1:0] item_t;
  typedef logic [PointWidth-1:0] point_t;

  typedef enum logic [1:0] {
    KindRef,
    KindFwd,
    KindInv
  } kind_e;

  // COMMAND
  logic                       active_q;
  cmd_t                       cmd_q;
  logic                       stop_q;
  logic                       accept;
  logic                       finished;
  logic                       done_q;
  logic   [MaxItems-1:0]      item_inv_q;
  logic   [MaxItems-1:0]      item_inv;
  logic   [MaxItems-1:0][2:0] item_chan_q;
  logic   [MaxItems-1:0][2:0] item_chan;
  item_t                      items;
  item_t                      items_q;
  item_t                      total_q;  // transforms, the spectrum's included
  logic   [         2:0]      low_chan_q;
  logic   [         2:0]      high_chan_q;
  logic   [         2:0]      low_chan;
  logic   [         2:0]      high_chan;
  point_t                     points;
  logic   [        13:0]      span_words;
  logic   [        12:0]      two_win;
  logic                       rd_error;
  logic                       wr_error;

  assign cmd_ready_o = !active_q;
  assign accept = cmd_valid_i && !active_q;
  assign points = point_t'(1) << cmd_q.nf_log2;
  assign span_words = 14'(cmd_q.len) + (14'(cmd_q.win) << 1);
  assign two_win = 13'(cmd_q.win) << 1;

  // Channels are taken in pairs, forward, forward, inverse, inverse, because the engine loads
  // each transform while it unloads the one granted two before it. A grant to the other port
  // in between would make an inverse wait on its own forward result, so the engine must serve
  // no other client while a command runs.
  always_comb begin
    logic [NumCh-1:0][2:0] list;
    int unsigned count;
    list      = '0;
    count     = 0;
    low_chan  = '0;
    high_chan = '0;
    item_inv  = '0;
    item_chan = '0;
    for (int c = NumCh - 1; c >= 0; c--) begin
      if (cmd_i.chan_mask[c]) begin
        low_chan = 3'(c);
      end
    end
    for (int c = 0; c < NumCh; c++) begin
      if (cmd_i.chan_mask[c]) begin
        list[count[2:0]] = 3'(c);
        high_chan        = 3'(c);
        count++;
      end
    end
    for (int i = 0; i < NumCh; i += 2) begin
      if (i + 1 < count) begin
        item_chan[2*i]   = list[i];
        item_chan[2*i+1] = list[i+1];
        item_chan[2*i+2] = list[i];
        item_chan[2*i+3] = list[i+1];
        item_inv[2*i+2]  = 1'b1;
        item_inv[2*i+3]  = 1'b1;
      end else if (i < count) begin
        item_chan[2*i]   = list[i];
        item_chan[2*i+1] = list[i];
        item_inv[2*i+1]  = 1'b1;
      end
    end
    items = item_t'(2 * count);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      cmd_q       <= '0;
      stop_q      <= 1'b0;
      done_q      <= 1'b0;
      error_o     <= 1'b0;
      item_inv_q  <= '0;
      item_chan_q <= '0;
      items_q     <= '0;
      total_q     <= '0;
      low_chan_q  <= '0;
      high_chan_q <= '0;
    end else begin
      done_q  <= 1'b0;
      error_o <= 1'b0;
      if (accept) begin
        active_q    <= 1'b1;
        cmd_q       <= cmd_i;
        stop_q      <= abort_i;
        item_inv_q  <= item_inv;
        item_chan_q <= item_chan;
        items_q     <= items;
        total_q     <= (items == '0) ? '0 : items + 1'b1;
        low_chan_q  <= low_chan;
        high_chan_q <= high_chan;
      end else if (active_q) begin
        if (abort_i || rd_error || wr_error) begin
          stop_q <= 1'b1;
        end
        if (finished) begin
          active_q <= 1'b0;
          done_q   <= 1'b1;
          error_o  <= rd_error || wr_error;
        end
      end
    end
  end

  assign done_o = done_q;

  function automatic kind_e kind_of(item_t index, logic [MaxItems-1:0] inverse);
    if (index == '0) begin
      return KindRef;
    end
    return inverse[4'(index-1'b1)] ? KindInv : KindFwd;
  endfunction

  // REFERENCE READS
  logic                     ref_pend_q;
  logic [             12:0] ref_issued_q;
  logic [              2:0] ref_flight_q;  // taken and not yet answered
  logic                     ref_taken;
  logic                     ref_empty;
  logic                     ref_full;
  logic                     ref_pop;
  logic [             15:0] ref_head;
  logic [RefCountWidth-1:0] ref_count;

  assign ref_taken = ref_pend_q && ref_rsp_i.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_pend_q   <= 1'b0;
      ref_issued_q <= '0;
      ref_flight_q <= '0;
    end else begin
      ref_flight_q <= ref_flight_q + 3'(ref_taken) - 3'(ref_rsp_i.valid);
      if (accept) begin
        ref_issued_q <= '0;
      end else if (ref_taken) begin
        ref_issued_q <= ref_issued_q + 1'b1;
      end
      if (!ref_pend_q || ref_taken) begin
        ref_pend_q <= active_q && !accept && !stop_q && (total_q != '0)
                      && (ref_issued_q + 13'(ref_taken) < cmd_q.len)
                      && (32'(ref_count) + 32'(ref_flight_q) + 2 <= RefDepth);
      end
    end
  end

  always_comb begin
    ref_req_o       = '0;
    ref_req_o.valid = ref_pend_q;
    ref_req_o.post  = cmd_q.post;
    ref_req_o.bank  = cmd_q.bank;
    ref_req_o.addr  = ref_issued_q[11:0];
  end

  eu_fifo #(
      .Width(16),
      .Depth(RefDepth)
  ) u_ref_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(stop_q || accept),
      .push_i (ref_rsp_i.valid && !stop_q),
      .data_i ({ref_rsp_i.im, ref_rsp_i.re}),
      .full_o (ref_full),
      .pop_i  (ref_pop),
      .data_o (ref_head),
      .empty_o(ref_empty),
      .count_o(ref_count)
  );

  // TRANSFORM COMMANDS
  item_t issue_q;  // transforms granted
  logic  fft_cmd_q;
  logic  fft_grant;
  kind_e issue_kind;
  logic  issue_allowed;

  assign issue_kind = kind_of(issue_q, item_inv_q);
  assign issue_allowed = (issue_kind != KindFwd) || span_ready_i;
  assign fft_grant = fft_cmd_q && fft_rsp_i.cmd_ready;

  // A raised command is kept through an abort, and its transform then runs on zeros.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q   <= '0;
      fft_cmd_q <= 1'b0;
    end else if (accept) begin
      issue_q <= '0;
    end else if (fft_grant) begin
      issue_q   <= issue_q + 1'b1;
      fft_cmd_q <= 1'b0;
    end else if (!fft_cmd_q && active_q && !stop_q && issue_q != total_q && issue_allowed) begin
      fft_cmd_q <= 1'b1;
    end
  end

  // LOAD
  item_t          load_index_q;
  logic           load_busy_q;
  point_t         feed_q;
  kind_e          load_kind;
  logic           in_valid;
  cplx18_t        in_data;
  logic           in_take;
  logic           rd_valid;
  logic           rd_spec;
  logic    [31:0] rd_sample;
  logic           rd_ready;
  logic           span_take_ready;
  logic           product_valid;
  cplx18_t        product;
  logic           product_ready;

  assign load_kind = kind_of(load_index_q, item_inv_q);

  always_comb begin
    in_valid        = 1'b0;
    in_data         = '0;
    ref_pop         = 1'b0;
    span_take_ready = 1'b0;
    product_ready   = 1'b0;
    if (load_busy_q) begin
      if (stop_q) begin
        in_valid = 1'b1;
      end else begin
        unique case (load_kind)
          KindRef: begin
            if (feed_q < point_t'(cmd_q.len)) begin
              in_valid   = !ref_empty;
              in_data.re = FftDataWidth'($signed(ref_head[7:0]));
              in_data.im = FftDataWidth'($signed(ref_head[15:8]));
              ref_pop    = fft_rsp_i.in_ready && !ref_empty;
            end else begin
              in_valid = 1'b1;
            end
          end
          KindFwd: begin
            if (feed_q < point_t'(span_words)) begin
              in_valid        = rd_valid && !rd_spec;
              in_data.re      = FftDataWidth'($signed(rd_sample[15:0]));
              in_data.im      = FftDataWidth'($signed(rd_sample[31:16]));
              span_take_ready = fft_rsp_i.in_ready;
            end else begin
              in_valid = 1'b1;
            end
          end
          default: begin
            in_valid      = product_valid;
            in_data       = product;
            product_ready = fft_rsp_i.in_ready;
          end
        endcase
      end
    end
  end

  assign in_take = in_valid && fft_rsp_i.in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_index_q <= '0;
      load_busy_q  <= 1'b0;
      feed_q       <= '0;
    end else if (fft_grant) begin
      load_index_q <= issue_q;
      load_busy_q  <= 1'b1;
      feed_q       <= '0;
    end else if (in_take) begin
      feed_q <= feed_q + 1'b1;
      if (feed_q + 1'b1 == points) begin
        load_busy_q <= 1'b0;
      end
    end
  end


  // UNLOAD
  item_t              unload_q;  // transforms fully unloaded
  point_t             out_point_q;
  kind_e              unload_kind;
  logic        [ 2:0] unload_chan;
  logic               out_ready;
  logic               out_take;
  logic               in_window;
  logic               spec_ready;
  logic               spec_valid;
  logic signed [ 6:0] spec_exp_q;
  logic signed [ 6:0] fwd_exp_q                              [NumCh];
  logic signed [ 8:0] scale;
  logic               y_ready;
  logic               pow_ready;
  logic        [31:0] spec_word;
  logic        [11:0] lag;

  assign unload_kind = kind_of(unload_q, item_inv_q);
  assign unload_chan = (unload_q == '0) ? 3'd0 : item_chan_q[4'(unload_q-1'b1)];
  assign in_window = (out_point_q <= point_t'(two_win));
  assign lag = out_point_q[11:0];

  always_comb begin
    out_ready  = 1'b1;
    spec_valid = 1'b0;
    if (!stop_q) begin
      unique case (unload_kind)
        KindRef: begin
          out_ready  = spec_ready;
          spec_valid = fft_rsp_i.out_valid;
        end
        KindFwd: begin
          out_ready = y_ready;
        end
        default: begin
          out_ready = !in_window || pow_ready;
        end
      endcase
    end
  end

  assign out_take = fft_rsp_i.out_valid && out_ready;

  always_comb begin
    fft_req_o             = '0;
    fft_req_o.cmd_valid   = fft_cmd_q;
    fft_req_o.cmd_log2n   = cmd_q.nf_log2;
    fft_req_o.cmd_inverse = (issue_kind == KindInv);
    fft_req_o.in_valid    = in_valid;
    fft_req_o.in_data     = in_data;
    fft_req_o.out_ready   = out_ready;
  end

  // Spectrum words keep 16 of the 18 bits, rounded and clamped.
  function automatic logic [15:0] spec_part(logic signed [FftDataWidth-1:0] value);
    logic signed [FftDataWidth:0] rounded;
    rounded = ((FftDataWidth + 1)'(value) + (FftDataWidth + 1)'(2)) >>> SpecShift;
    if (rounded > (FftDataWidth + 1)'(32767)) begin
      return 16'h7fff;
    end
    return rounded[15:0];
  endfunction

  assign spec_word = {spec_part(fft_rsp_i.out_data.im), spec_part(fft_rsp_i.out_data.re)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unload_q    <= '0;
      out_point_q <= '0;
      spec_exp_q  <= '0;
      for (int c = 0; c < NumCh; c++) begin
        fwd_exp_q[c] <= '0;
      end
    end else if (accept) begin
      unload_q    <= '0;
      out_point_q <= '0;
    end else if (out_take) begin
      if (fft_rsp_i.out_last) begin
        unload_q    <= unload_q + 1'b1;
        out_point_q <= '0;
      end else begin
        out_point_q <= out_point_q + 1'b1;
      end
      if (unload_kind == KindRef) begin
        spec_exp_q <= fft_rsp_i.out_exp;
      end
      if (unload_kind == KindFwd) begin
        fwd_exp_q[unload_chan] <= fft_rsp_i.out_exp;
      end
    end
  end

  // c(m - W) is the inverse point m times 2^scale: the spectrum and the product drop
  // SpecShift and ProductShift bits, and the inverse lacks its 1 / Nf.
  assign scale = 9'(fft_rsp_i.out_exp) + 9'(fwd_exp_q[unload_chan]) + 9'(spec_exp_q)
                 + 9'(SpecShift + ProductShift) - 9'(cmd_q.nf_log2);

  // PRODUCT AND POWER
  logic mul_empty;
  logic pow_empty;
  logic pow_valid;

  eu_dr_xmul #(
      .Shift(ProductShift)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (stop_q || accept),
      .y_valid_i(fft_rsp_i.out_valid && unload_kind == KindFwd && !stop_q),
      .y_ready_o(y_ready),
      .y_i      (fft_rsp_i.out_data),
      .r_valid_i(rd_valid && rd_spec),
      .r_ready_o(rd_ready),
      .r_i      (rd_sample),
      .p_valid_o(product_valid),
      .p_ready_i(product_ready),
      .p_o      (product),
      .empty_o  (mul_empty)
  );

  eu_dr_xpow #(
      .power_t(power_t)
  ) u_pow (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (stop_q || accept),
      .in_valid_i   (fft_rsp_i.out_valid && unload_kind == KindInv && in_window && !stop_q),
      .in_ready_o   (pow_ready),
      .in_i         (fft_rsp_i.out_data),
      .scale_i      (scale),
      .lag_i        (lag),
      .first_i      (unload_chan == low_chan_q),
      .last_i       (unload_chan == high_chan_q && out_point_q == point_t'(two_win)),
      .power_valid_o(pow_valid),
      .power_ready_i(power_ready_i),
      .power_o      (power_o),
      .empty_o      (pow_empty)
  );

  assign power_valid_o = pow_valid && !stop_q && !abort_i;

  // MEMORY
  logic rd_idle;
  logic wr_idle;
  logic spec_written;

  eu_dr_xrd #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t),
      .MaxJobs  (MaxItems)
  ) u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (accept),
      .stop_i        (stop_q),
      .jobs_i        (items_q),
      .job_spec_i    (item_inv_q),
      .job_chan_i    (item_chan_q),
      .span_base_i   (cmd_q.span_base),
      .span_stride_i (cmd_q.span_stride),
      .span_words_i  (span_words),
      .spec_base_i   (cmd_q.spec_base),
      .spec_words_i  (14'(points)),
      .span_ready_i  (span_ready_i),
      .spec_ready_i  (spec_written),
      .sample_valid_o(rd_valid),
      .sample_ready_i(rd_spec ? rd_ready : span_take_ready),
      .sample_o      (rd_sample),
      .sample_spec_o (rd_spec),
      .rd_req_o      (rd_req_o),
      .rd_rsp_i      (rd_rsp_i),
      .idle_o        (rd_idle),
      .error_o       (rd_error)
  );

  eu_dr_xwr #(
      .Cfg      (Cfg),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_wr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (accept),
      .stop_i        (stop_q),
      .base_i        (cmd_q.spec_base),
      .beats_i       (12'(points >> 2)),
      .sample_valid_i(spec_valid),
      .sample_ready_o(spec_ready),
      .sample_i      (spec_word),
      .wr_req_o      (wr_req_o),
      .wr_rsp_i      (wr_rsp_i),
      .written_o     (spec_written),
      .idle_o        (wr_idle),
      .error_o       (wr_error)
  );

  // COMPLETION
  assign finished = !accept && !fft_cmd_q && !load_busy_q && (unload_q == issue_q)
                    && (stop_q || issue_q == total_q) && rd_idle && wr_idle && mul_empty
                    && pow_empty && !ref_pend_q && (ref_flight_q == '0);

  // ASSERTIONS
  cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fft_cmd_q && !fft_rsp_i.cmd_ready |=> fft_cmd_q && $stable(
      issue_q
  ))
  else $error("eu_dr_xcorr withdrew a transform command");
  ref_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_pend_q && !ref_rsp_i.ready |=> ref_pend_q && $stable(
      ref_req_o
  ))
  else $error("eu_dr_xcorr withdrew or changed a reference read");
  power_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      power_valid_o && !power_ready_i |=> power_valid_o && $stable(
      power_o
  ) || stop_q || abort_i)
  else $error("eu_dr_xcorr withdrew or changed a power");
  no_power_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_q |-> !power_valid_o)
  else $error("eu_dr_xcorr power after an abort or error");
  done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> !active_q && !$past(done_q))
  else $error("eu_dr_xcorr more than one done for a command");
  ref_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ref_rsp_i.valid && ref_full))
  else $error("eu_dr_xcorr reference queue overflow");
  ref_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ref_taken && !ref_rsp_i.valid && ref_flight_q == 3'd7))
  else $error("eu_dr_xcorr more reference reads in flight than counted");
  ref_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ref_rsp_i.valid && ref_flight_q == '0))
  else $error("eu_dr_xcorr reference answer without a request");
  grant_with_free_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fft_grant |-> !load_busy_q)
  else $error("eu_dr_xcorr transform granted before the previous load was complete");
  out_only_for_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fft_rsp_i.out_valid |-> unload_q != issue_q)
  else $error("eu_dr_xcorr transform result without a granted command");
  items_match_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q |-> 32'(items_q) == 2 * $countones(
      cmd_q.chan_mask
  ))
  else $error("eu_dr_xcorr transform list does not match the channel mask");
  window_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q |-> 32'(span_words) <= 32'(points) && 32'(cmd_q.len) <= 32'(points))
  else $error("eu_dr_xcorr span longer than the transform");

endmodule
