// CLOCK, RESET AND WATCHDOG
logic               clk = 1'b0;
logic               rst_n = 1'b0;
logic        [63:0] cycle = '0;
int unsigned        seed = 1;
int unsigned        errors = 0;

always #1 clk = !clk;

always @(posedge clk) cycle <= cycle + 1;

eu_tb_watchdog #(.DefaultLimit(2_000_000)) u_watchdog (.clk_i(clk));

function automatic void fail(input string message);
  errors++;
  $display("ERROR at cycle %0d: %s", cycle, message);
endfunction

function automatic void finish_test();
  if (errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED: %0d errors", errors);
  end
  $finish;
endfunction

// TEST SELECTION
// Every test of the bench is compiled in, and only the one named by +test=NAME runs.
function automatic bit selected(input string name);
  string chosen;
  return $value$plusargs("test=%s", chosen) && chosen == name;
endfunction

// DUT PORTS
eu_mode_t             mode;
eu_det_evt_t          det_evt = '0;
eu_health_t           health = '0;
logic                 ring_drop = 1'b0;
frame_idx_t           ring_drop_index = '0;
logic                 ring_error = 1'b0;
frame_idx_t           commit_ptr = 48'h7fff_ffff_ffff;
logic                 capture_off = 1'b0;
logic                 capture_skip = 1'b0;
frame_idx_t           capture_next_index = '0;
logic                 protect_valid;
frame_idx_t           protect_ptr;
logic                 claims_held;
bank_use_t            bank_use;
logic                 desc_valid;
eu_desc_t             desc;
logic                 desc_take;
logic                 host_abort = 1'b0;
eu_job_t              job;
logic                 job_active;
logic                 job_abort;
logic                 cpl_valid;
logic                 cpl_ready;
eu_cpl_t              cpl;
logic                 cpl_done;
logic                 desc_error = 1'b0;
irq_vec_t             irq;
logic           [1:0] drops;

logic           [3:0] cmd_valid;
logic           [3:0] cmd_ready;
eu_blk_cmd_t    [3:0] cmd;
logic           [3:0] done_valid;
eu_blk_done_t   [3:0] done;
logic           [3:0] stage_busy;

logic                 refine_req_valid;
logic                 refine_req_ready;
logic                 refine_rsp_valid;
eu_refine_rsp_t       refine_rsp;
logic                 refine_no_peak;
logic                 refine_busy;

eu_job_seq u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .mode_i              (mode),
    .cycle_i             (cycle),
    .det_evt_i           (det_evt),
    .health_i            (health),
    .ring_drop_i         (ring_drop),
    .ring_drop_index_i   (ring_drop_index),
    .ring_error_i        (ring_error),
    .commit_ptr_i        (commit_ptr),
    .capture_off_i       (capture_off),
    .capture_skip_i      (capture_skip),
    .capture_next_index_i(capture_next_index),
    .protect_valid_o     (protect_valid),
    .protect_ptr_o       (protect_ptr),
    .claims_held_o       (claims_held),
    .bank_use_o          (bank_use),
    .desc_valid_i        (desc_valid),
    .desc_i              (desc),
    .desc_take_o         (desc_take),
    .host_abort_i        (host_abort),
    .job_o               (job),
    .job_active_o        (job_active),
    .job_abort_o         (job_abort),
    .rs_cmd_valid_o      (cmd_valid[0]),
    .rs_cmd_ready_i      (cmd_ready[0]),
    .rs_cmd_o            (cmd[0]),
    .rs_done_valid_i     (done_valid[0]),
    .rs_done_i           (done[0]),
    .cfo_cmd_valid_o     (cmd_valid[1]),
    .cfo_cmd_ready_i     (cmd_ready[1]),
    .cfo_cmd_o           (cmd[1]),
    .cfo_done_valid_i    (done_valid[1]),
    .cfo_done_i          (done[1]),
    .omp_cmd_valid_o     (cmd_valid[2]),
    .omp_cmd_ready_i     (cmd_ready[2]),
    .omp_cmd_o           (cmd[2]),
    .omp_done_valid_i    (done_valid[2]),
    .omp_done_i          (done[2]),
    .comb_cmd_valid_o    (cmd_valid[3]),
    .comb_cmd_ready_i    (cmd_ready[3]),
    .comb_cmd_o          (cmd[3]),
    .comb_done_valid_i   (done_valid[3]),
    .comb_done_i         (done[3]),
    .refine_req_valid_o  (refine_req_valid),
    .refine_req_ready_i  (refine_req_ready),
    .refine_rsp_valid_i  (refine_rsp_valid),
    .refine_rsp_i        (refine_rsp),
    .refine_busy_i       (refine_busy),
    .refine_no_peak_o    (refine_no_peak),
    .cpl_valid_o         (cpl_valid),
    .cpl_ready_i         (cpl_ready),
    .cpl_o               (cpl),
    .cpl_done_i          (cpl_done),
    .desc_error_i        (desc_error),
    .irq_events_o        (irq),
    .drop_o              (drops)
);

// STAGE STUBS
seq_stage_stub u_rs (
    .clk_i(clk),
    .rst_ni(rst_n),
    .abort_i(job_abort),
    .cmd_valid_i(cmd_valid[0]),
    .cmd_ready_o(cmd_ready[0]),
    .cmd_i(cmd[0]),
    .done_valid_o(done_valid[0]),
    .done_o(done[0]),
    .busy_o(stage_busy[0])
);
seq_stage_stub u_cfo (
    .clk_i(clk),
    .rst_ni(rst_n),
    .abort_i(job_abort),
    .cmd_valid_i(cmd_valid[1]),
    .cmd_ready_o(cmd_ready[1]),
    .cmd_i(cmd[1]),
    .done_valid_o(done_valid[1]),
    .done_o(done[1]),
    .busy_o(stage_busy[1])
);
seq_stage_stub u_omp (
    .clk_i(clk),
    .rst_ni(rst_n),
    .abort_i(job_abort),
    .cmd_valid_i(cmd_valid[2]),
    .cmd_ready_o(cmd_ready[2]),
    .cmd_i(cmd[2]),
    .done_valid_o(done_valid[2]),
    .done_o(done[2]),
    .busy_o(stage_busy[2])
);
seq_stage_stub u_comb (
    .clk_i(clk),
    .rst_ni(rst_n),
    .abort_i(job_abort),
    .cmd_valid_i(cmd_valid[3]),
    .cmd_ready_o(cmd_ready[3]),
    .cmd_i(cmd[3]),
    .done_valid_o(done_valid[3]),
    .done_o(done[3]),
    .busy_o(stage_busy[3])
);

seq_refine_stub u_refine (
    .clk_i(clk),
    .rst_ni(rst_n),
    .abort_i(job_abort),
    .job_i(job),
    .req_valid_i(refine_req_valid),
    .req_ready_o(refine_req_ready),
    .rsp_valid_o(refine_rsp_valid),
    .rsp_o(refine_rsp),
    .busy_o(refine_busy)
);

// DEFAULT MODE
function automatic eu_mode_t default_mode();
  eu_mode_t m;
  m             = '0;
  m.nco_word    = 32'h1000_0000;
  m.cic_ratio   = 7'd12;
  m.l_nom       = 24'd20000;
  m.osr_log2    = 2'd1;
  m.n_log2      = 4'd7;
  m.lg          = 13'd16;
  m.lpc         = 13'd4;
  m.d0          = 24'd2000;
  m.nblk        = 16'd4;
  m.rs_taps     = 7'd16;
  m.hydro_mask  = 8'hff;
  m.pilot_count = 12'd32;
  m.s_max       = 6'd8;
  return m;
endfunction

// DESCRIPTORS
bit          desc_avail = 1'b1;
int unsigned desc_taken = 0;

assign desc_valid = desc_avail && rst_n;

always_comb begin
  desc              = '0;
  desc.index        = 16'(desc_taken);
  desc.scratch_addr = 40'h10_0000_0000 + 40'(desc_taken) * 40'h10_0000;
  desc.scratch_size = 32'h0010_0000 + 32'(desc_taken);
end

always @(posedge clk) begin
  if (rst_n && desc_take) begin
    if (!desc_valid) fail("descriptor taken while none was offered");
    desc_taken <= desc_taken + 1;
  end
end

// COMPLETION RESPONDER
int unsigned cpl_ready_percent = 60;
int unsigned cpl_done_max = 15;
eu_cpl_t     cpl_log                [$];
int unsigned cpl_done_count = 0;
int          cpl_done_timer = -1;
logic        cpl_ready_roll = 1'b0;

assign cpl_ready = cpl_ready_roll && rst_n;

always @(posedge clk) begin
  cpl_ready_roll <= ($urandom_range(99) < cpl_ready_percent) && cpl_done_timer < 0;
  cpl_done       <= 1'b0;
  if (cpl_valid && cpl_ready) begin
    cpl_log.push_back(cpl);
    cpl_done_timer <= int'($urandom_range(cpl_done_max));
  end else if (cpl_done_timer == 0) begin
    cpl_done       <= 1'b1;
    cpl_done_count <= cpl_done_count + 1;
    cpl_done_timer <= -1;
  end else if (cpl_done_timer > 0) begin
    cpl_done_timer <= cpl_done_timer - 1;
  end
end

// INTERRUPT COUNTS
int unsigned irq_count[NumIrq];

always @(posedge clk) begin
  for (int i = 0; i < NumIrq; i++) begin
    if (rst_n && irq[i]) irq_count[i] <= irq_count[i] + 1;
  end
  if (rst_n && irq[IrqJobDone] && irq_count[IrqJobDone] >= cpl_done_count) begin
    fail($sformatf(
         "job done interrupt before the completion write-back (%0d irqs, %0d write-backs)",
         irq_count[IrqJobDone],
         cpl_done_count
         ));
  end
end

// JOB LOG
eu_job_t job_log                [$];
logic    job_active_seen = 1'b0;

always @(posedge clk) begin
  job_active_seen <= rst_n && job_active;
  if (rst_n && job_active && !job_active_seen) begin
    job_log.push_back(job);
  end
end

// SCHEDULER MODEL
// Independent bookkeeping of the credit rules, slot use and order per job.
int                model_issued         [4];
int                model_done           [4];
int                slot_rs              [2];
int                slot_y               [2];
int                slot_pilot           [2];
int                slot_h               [2];
bit                model_stopped = 1'b0;
logic        [3:0] cmd_valid_seen = '0;
int unsigned       cpl_this_job = 0;
int unsigned       commands_total = 0;

task automatic model_clear();
  for (int s = 0; s < 4; s++) begin
    model_issued[s] = 0;
    model_done[s]   = 0;
  end
  for (int k = 0; k < 2; k++) begin
    slot_rs[k]    = -1;
    slot_y[k]     = -1;
    slot_pilot[k] = -1;
    slot_h[k]     = -1;
  end
  model_stopped = 1'b0;
  cpl_this_job  = 0;
endtask

initial model_clear();

always @(posedge clk) begin
  if (rst_n) begin
    if (job_active && !job_active_seen) begin
      model_clear();
    end
    if (job_abort) begin
      model_stopped = 1'b1;
    end

    // done pulses
    for (int s = 0; s < 4; s++) begin
      if (done_valid[s]) begin
        int b;
        b = int'(done[s].blk);
        if (b != model_done[s])
          fail($sformatf("stage %0d done for block %0d, expected %0d", s, b, model_done[s]));
        model_done[s]++;
        case (s)
          1: slot_rs[b%2] = -1;
          2: slot_pilot[b%2] = -1;
          3: begin
            slot_y[b%2] = -1;
            slot_h[b%2] = -1;
          end
          default: ;
        endcase
      end
    end

    // command handshakes
    for (int s = 0; s < 4; s++) begin
      if (cmd_valid[s] && !cmd_valid_seen[s] && model_stopped) begin
        fail($sformatf("stage %0d offered a command after the job stopped", s));
      end
      if (cmd_valid[s] && cmd_ready[s]) begin
        int b;
        b = int'(cmd[s].blk);
        commands_total++;
        if (!job_active) fail("command with no job");
        if (job_log.size() == 0 || job_log[$].status != StatusOk)
          fail("command for a job with a bad status");
        if (b != model_issued[s])
          fail($sformatf("stage %0d got block %0d, expected %0d", s, b, model_issued[s]));
        if (model_issued[s] != model_done[s]) fail($sformatf("stage %0d got a second block", s));
        if (cmd[s].slot != b[0]) fail("wrong slot");
        if (cmd[s].first != (b == 0)) fail("wrong first flag");
        if (cmd[s].last != (b == int'(job.mode.nblk) - 1)) fail("wrong last flag");
        if (cmd[s].tag != job.tag) fail("wrong tag");
        if (cmd[s].chan_mask != job.chan_mask) fail("wrong channel mask");
        if (b >= int'(job.mode.nblk)) fail("block past the end");
        case (s)
          0: begin
            if (slot_rs[b%2] >= 0)
              fail($sformatf("rs slot %0d still holds block %0d", b % 2, slot_rs[b%2]));
            slot_rs[b%2] = b;
          end
          1: begin
            if (model_done[0] <= b) fail("cfo started before rs finished the block");
            if (slot_y[b%2] >= 0) fail("Y slot still in use");
            if (slot_pilot[b%2] >= 0) fail("pilot slot still in use");
            slot_y[b%2] = b;
            slot_pilot[b%2] = b;
          end
          2: begin
            if (model_done[1] <= b) fail("omp started before cfo finished the block");
            if (slot_h[b%2] >= 0) fail("H slot still in use");
            slot_h[b%2] = b;
          end
          default: begin
            if (model_done[2] <= b || model_done[1] <= b)
              fail("combiner started before its inputs");
          end
        endcase
        model_issued[s]++;
      end
    end
    cmd_valid_seen <= cmd_valid;

    // completion
    if (cpl_valid && cpl_ready) begin
      if (cpl_this_job != 0) fail("second completion for one job");
      cpl_this_job++;
      if (stage_busy != '0) fail("completion while a stage is busy");
      if (refine_busy) fail("completion while the refinement pass is busy");
      if (cpl.status == StatusOk && model_done[3] != int'(job.mode.nblk))
        fail("completion before the last block");
      if (int'(cpl.blocks) != model_done[3]) fail("completion block count");
      if (cpl.tag != job.tag) fail("completion tag");
    end
  end
end

// STIMULUS HELPERS
task automatic reset_dut();
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
endtask

task automatic send_event(input det_kind_e kind, input logic pkt, input time_t t);
  @(posedge clk);
  det_evt       <= '0;
  det_evt.valid <= 1'b1;
  det_evt.kind  <= kind;
  det_evt.pkt   <= pkt;
  det_evt.t     <= t;
  @(posedge clk);
  det_evt.valid <= 1'b0;
endtask

task automatic wait_cycles(input int n);
  repeat (n) @(posedge clk);
endtask

task automatic wait_completions(input int unsigned count, input int limit);
  int n;
  n = 0;
  while (cpl_done_count < count && n < limit) begin
    @(posedge clk);
    n++;
  end
  if (n >= limit) fail($sformatf("only %0d of %0d completions", cpl_done_count, count));
  repeat (2) @(posedge clk);
endtask

task automatic start_test();
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  mode = default_mode();
  reset_dut();
endtask

task automatic send_packet(input logic pkt, input longint unsigned start_frame);
  send_event(DetPreamble, pkt, TimeWidth'({start_frame, 8'h00}));
  wait_cycles(2);
  send_event(DetPostamble, pkt, TimeWidth'({start_frame + longint'(mode.l_nom), 8'h00}));
  // detector events are at least one baseband sample, over a thousand cycles, apart
  wait_cycles(300);
endtask

// CAPTURE EVENTS
// The capture's next index only grows. A CAPTURE_EN stop fixes it from the clear on, because
// no frame is taken after that, and the skip of the first discarded frame follows.
task automatic set_capture(input logic enable);
  @(posedge clk);
  capture_off <= !enable;
endtask

task automatic stop_capture(input longint unsigned next_index, input int skip_delay);
  @(posedge clk);
  capture_off        <= 1'b1;
  capture_next_index <= FrameIdxWidth'(next_index);
  wait_cycles(skip_delay);
  capture_skip <= 1'b1;
  @(posedge clk);
  capture_skip <= 1'b0;
endtask

// A capture gap seen with the next index at next_index.
task automatic capture_gap(input longint unsigned next_index);
  @(posedge clk);
  health.gap         <= 1'b1;
  capture_next_index <= FrameIdxWidth'(next_index);
  @(posedge clk);
  health.gap <= 1'b0;
endtask

task automatic set_stub_delays(input int unsigned min_delay, input int unsigned max_delay);
  u_rs.min_delay   = min_delay;
  u_rs.max_delay   = max_delay;
  u_cfo.min_delay  = min_delay;
  u_cfo.max_delay  = max_delay;
  u_omp.min_delay  = min_delay;
  u_omp.max_delay  = max_delay;
  u_comb.min_delay = min_delay;
  u_comb.max_delay = max_delay;
endtask
