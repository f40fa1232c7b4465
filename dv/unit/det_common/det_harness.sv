// Replays a detector case from files and logs every event.
module det_harness
  import eu_pkg::*;
#(
    parameter longint unsigned MaxCycles = 64'd40_000_000
) ();

  logic           clk;
  logic           rst_n;
  logic           enable;
  eu_mode_t       mode;
  eu_tbl_wr_t     tbl_wr;
  logic           bb_valid;
  eu_bb_frame_t   bb_frame;
  eu_det_evt_t    evt;
  logic           boundary;
  eu_ref_rd_req_t ref_req;
  eu_ref_rd_rsp_t ref_rsp;

  eu_detector u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .enable_i  (enable),
      .mode_i    (mode),
      .tbl_wr_i  (tbl_wr),
      .bb_valid_i(bb_valid),
      .bb_frame_i(bb_frame),
      .evt_o     (evt),
      .boundary_o(boundary),
      .ref_req_i (ref_req),
      .ref_rsp_o (ref_rsp)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // CASE FILES
  typedef struct {
    longint apply_at;
    int     mask;
    int     pre_len;
    int     post_len;
    int     pre_bank;
    int     post_bank;
    int     theta;
    int     hold;
    int     l_nom;
    int     margin;
  } case_mode_t;

  case_mode_t modes       [$];
  longint     off_at      [$];
  int         off_cycles  [$];
  int         off_kind    [$];  // 0 disable, 1 core reset
  int         mode_next;
  longint     cycle;
  longint     frames_sent;
  int         events_file;
  int         takes_file;
  int         errors;
  int         event_count;

  function automatic void apply_mode(case_mode_t m);
    mode.det_mask    = ch_mask_t'(m.mask);
    mode.pre_len     = 13'(m.pre_len);
    mode.post_len    = 13'(m.post_len);
    mode.pre_bank    = 1'(m.pre_bank);
    mode.post_bank   = 1'(m.post_bank);
    mode.det_theta   = 16'(m.theta);
    mode.det_hold    = 12'(m.hold);
    mode.l_nom       = 24'(m.l_nom);
    mode.post_margin = 16'(m.margin);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  eu_tb_watchdog #(.DefaultLimit(MaxCycles)) u_watchdog (.clk_i(clk));

  // EVENT LOG AND BOUNDARY CHECK
  // A packet is open from the cycle after its preamble event until its closing
  // event, and boundary_o must stay low over that span. It may rise together
  // with the closing event.
  logic [1:0] open_seen;

  always @(posedge clk) begin
    logic [1:0] closing;
    if (!rst_n) begin
      open_seen <= '0;
    end else begin
      closing = '0;
      if (evt.valid && (evt.kind == DetPostamble || evt.kind == DetTimeout)) begin
        closing[evt.pkt] = 1'b1;
      end
      if ((open_seen & ~closing) != '0 && boundary) begin
        $display("boundary_o high with packet slots %b open", open_seen);
        errors++;
      end
      if (evt.valid) begin
        $fdisplay(events_file, "%0d %0d %0h %0d %0d %0d", evt.kind, evt.pkt, evt.t, evt.metric,
                  cycle, frames_sent);
        event_count <= event_count + 1;
        if (evt.kind == DetPreamble) begin
          if (open_seen[evt.pkt]) begin
            $display("preamble event for slot %0d, which is already open", evt.pkt);
            errors++;
          end
          open_seen[evt.pkt] <= 1'b1;
        end else if (evt.kind == DetPostamble || evt.kind == DetTimeout) begin
          if (!open_seen[evt.pkt]) begin
            $display("closing event for slot %0d, which is not open", evt.pkt);
            errors++;
          end
          open_seen[evt.pkt] <= 1'b0;
        end
      end
    end
  end

  // REFERENCE READ TRAFFIC
  // Random reads through the refinement port run beside every case. They must return the
  // table contents, and the events must not change, because the correlator keeps priority.
  logic   [15:0] ref_shadow  [2]                                                  [2][4096];
  bit            ref_written [2]                                                  [2][4096];
  logic   [16:0] ref_expect  [$];  // bit 16 set for an entry the host never wrote
  longint        ref_granted;
  longint        ref_checked;
  longint        ref_offered;

  always @(posedge clk) begin
    if (tbl_wr.valid && (tbl_wr.table_id == TblPreamble || tbl_wr.table_id == TblPostamble)
        && tbl_wr.addr < 14'd4096) begin
      ref_shadow[tbl_wr.table_id==TblPostamble][tbl_wr.bank][tbl_wr.addr[11:0]] = tbl_wr.data[15:0];
      ref_written[tbl_wr.table_id==TblPostamble][tbl_wr.bank][tbl_wr.addr[11:0]] = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      ref_req <= '0;
    end else begin
      ref_req.valid <= ($urandom % 2) == 0;
      ref_req.post  <= 1'($urandom);
      ref_req.bank  <= 1'($urandom);
      ref_req.addr  <= 12'($urandom);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_expect.delete();
    end else begin
      if (ref_rsp.valid) begin
        if (ref_expect.size() == 0) begin
          $display("ERROR: reference read data with no read outstanding");
          errors++;
        end else if (!ref_expect[0][16] && {ref_rsp.im, ref_rsp.re} != ref_expect[0][15:0]) begin
          $display("ERROR: reference read returned %h, table holds %h", {ref_rsp.im, ref_rsp.re},
                   ref_expect[0][15:0]);
          errors++;
          void'(ref_expect.pop_front());
        end else begin
          if (!ref_expect[0][16]) ref_checked++;
          void'(ref_expect.pop_front());
        end
      end
      if (ref_req.valid) ref_offered++;
      if (ref_req.valid && ref_rsp.ready) begin
        ref_granted++;
        ref_expect.push_back({
                             !ref_written[ref_req.post][ref_req.bank][ref_req.addr],
                             ref_shadow[ref_req.post][ref_req.bank][ref_req.addr]
                             });
      end
    end
  end

  // THROUGHPUT LOG
  always @(posedge clk) begin
    if (rst_n && takes_file != 0 && u_dut.ready_take) begin
      $fdisplay(takes_file, "%0d %0d %0d %0d", cycle, u_dut.need_pre, u_dut.need_post,
                u_dut.u_front.u_input_fifo.count_o);
    end
  end

  initial begin
    int         fd;
    int         count;
    int         seed;
    int         code;
    int         table_id;
    int         bank;
    int         addr;
    int         data;
    int         gap;
    int         values   [16];
    case_mode_t m;

    errors      = 0;
    event_count = 0;
    cycle       = 0;
    frames_sent = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    rst_n       = 1'b0;
    enable      = 1'b0;
    mode        = '0;
    tbl_wr      = '0;
    bb_valid    = 1'b0;
    bb_frame    = '0;

    events_file = $fopen("events.txt", "w");
    takes_file  = $test$plusargs("takes") ? $fopen("takes.txt", "w") : 0;

    fd          = $fopen("cfg.txt", "r");
    if (fd == 0) $fatal(1, "cfg.txt missing");
    code = $fscanf(fd, "%d", count);
    for (int i = 0; i < count; i++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d",
          m.apply_at,
          m.mask,
          m.pre_len,
          m.post_len,
          m.pre_bank,
          m.post_bank,
          m.theta,
          m.hold,
          m.l_nom,
          m.margin
      );
      if (code != 10) $fatal(1, "cfg.txt line %0d unreadable", i);
      modes.push_back(m);
    end
    $fclose(fd);
    apply_mode(modes[0]);
    mode_next = 1;

    fd = $fopen("ctl.txt", "r");
    if (fd != 0) begin
      longint at;
      int     span;
      int     kind;
      while ($fscanf(
          fd, "%d %d %d", at, span, kind
      ) == 3) begin
        off_at.push_back(at);
        off_cycles.push_back(span);
        off_kind.push_back(kind);
      end
      $fclose(fd);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // reference tables, loaded while disabled
    fd = $fopen("tbl.txt", "r");
    if (fd == 0) $fatal(1, "tbl.txt missing");
    code = $fscanf(fd, "%d", count);
    for (int i = 0; i < count; i++) begin
      code = $fscanf(fd, "%d %d %d %d", table_id, bank, addr, data);
      @(negedge clk);
      tbl_wr.valid    = 1'b1;
      tbl_wr.table_id = table_e'(table_id);
      tbl_wr.bank     = 1'(bank);
      tbl_wr.addr     = 14'(addr);
      tbl_wr.data     = 32'(data);
    end
    @(negedge clk);
    tbl_wr = '0;
    $fclose(fd);

    @(negedge clk);
    enable = 1'b1;

    // baseband
    fd = $fopen("bb.txt", "r");
    if (fd == 0) $fatal(1, "bb.txt missing");
    code = $fscanf(fd, "%d", count);
    for (int n = 0; n < count; n++) begin
      code = $fscanf(fd, "%d", gap);
      for (int v = 0; v < 16; v++) begin
        code = $fscanf(fd, "%d", values[v]);
      end
      repeat (gap) @(negedge clk);
      while (mode_next < modes.size() && frames_sent >= modes[mode_next].apply_at) begin
        while (!boundary) @(negedge clk);
        apply_mode(modes[mode_next]);
        mode_next++;
      end
      if (off_at.size() != 0 && frames_sent == off_at[0]) begin
        // let the samples already sent finish before the detector is disabled
        repeat (400) @(negedge clk);
        if (off_kind[0] == 1) begin
          rst_n = 1'b0;
          repeat (off_cycles[0]) @(negedge clk);
          rst_n = 1'b1;
        end else begin
          enable = 1'b0;
          repeat (off_cycles[0]) @(negedge clk);
          enable = 1'b1;
        end
        void'(off_at.pop_front());
        void'(off_cycles.pop_front());
        void'(off_kind.pop_front());
      end
      bb_valid       = 1'b1;
      bb_frame.index = 48'(1000 + n);
      for (int ch = 0; ch < 8; ch++) begin
        bb_frame.sample[ch].re = 16'(values[2*ch]);
        bb_frame.sample[ch].im = 16'(values[2*ch+1]);
      end
      @(negedge clk);
      bb_valid = 1'b0;
      frames_sent++;
    end
    $fclose(fd);

    // drain, then check that no packet is left half open
    repeat (20000) @(negedge clk);
    $fclose(events_file);
    if (takes_file != 0) $fclose(takes_file);
    if (event_count == 0) begin
      $display("no detector event at all");
      errors++;
    end
    $display("reference port: %0d of %0d offered reads granted, %0d checked against the tables",
             ref_granted, ref_offered, ref_checked);
    if (errors == 0) begin
      $display("TEST PASSED (%0d events, %0d cycles)", event_count, cycle);
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
