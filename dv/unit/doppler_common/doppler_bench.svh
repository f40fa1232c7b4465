// PORTS
localparam int NumStages = 4;

logic                           clk;
logic                           rst_n;
logic                           enable;
longint                         cycle;
longint                         max_cycles;
int                             errors;

eu_mode_t                       mode;
eu_tbl_wr_t                     tbl_wr;
logic                           bb_valid;
eu_bb_frame_t                   bb_frame;
eu_det_evt_t                    det_evt;
logic                           boundary;
eu_ref_rd_req_t                 ref_req;
eu_ref_rd_rsp_t                 ref_rsp;

frame_idx_t                     commit_ptr;
logic                           protect_valid;
frame_idx_t                     protect_ptr;
logic                           ring_drop;
frame_idx_t                     ring_drop_index;
logic                           ring_error;
logic                           claims_held;
bank_use_t                      bank_use;
logic                           desc_valid;
eu_desc_t                       desc;
logic                           desc_take;
eu_job_t                        job;
logic                           job_active;
logic                           job_abort;
logic                           cpl_valid;
logic                           cpl_ready;
eu_cpl_t                        cpl;
logic                           cpl_done;
irq_vec_t                       irq_events;

logic                           refine_req_valid;
logic                           refine_req_ready;
logic                           refine_rsp_valid;
eu_refine_rsp_t                 refine_rsp;
logic                           refine_busy;
logic                           refine_no_peak;

logic           [NumStages-1:0] cmd_valid;
logic           [NumStages-1:0] cmd_ready;
eu_blk_cmd_t    [NumStages-1:0] cmd;
logic           [NumStages-1:0] done_valid;
eu_blk_done_t   [NumStages-1:0] done;

// CLOCK AND WATCHDOG
initial clk = 1'b0;
always #1 clk = ~clk;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (max_cycles > 0 && cycle > max_cycles) begin
    $display("TEST FAILED");
    $fatal(1, "watchdog: %0d cycles", cycle);
  end
end

// DETECTOR AND SEQUENCER
eu_detector u_detector (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .enable_i  (enable),
    .mode_i    (mode),
    .tbl_wr_i  (tbl_wr),
    .bb_valid_i(bb_valid),
    .bb_frame_i(bb_frame),
    .evt_o     (det_evt),
    .boundary_o(boundary),
    .ref_req_i (ref_req),
    .ref_rsp_o (ref_rsp)
);

eu_job_seq u_job_seq (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .mode_i              (mode),
    .cycle_i             (64'(cycle)),
    .det_evt_i           (det_evt),
    .health_i            ('0),
    .ring_drop_i         (ring_drop),
    .ring_drop_index_i   (ring_drop_index),
    .ring_error_i        (ring_error),
    .commit_ptr_i        (commit_ptr),
    .capture_off_i       (1'b0),
    .capture_skip_i      (1'b0),
    .capture_next_index_i('0),
    .protect_valid_o     (protect_valid),
    .protect_ptr_o       (protect_ptr),
    .claims_held_o       (claims_held),
    .bank_use_o          (bank_use),
    .desc_valid_i        (desc_valid),
    .desc_i              (desc),
    .desc_take_o         (desc_take),
    .host_abort_i        (1'b0),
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
    .desc_error_i        (1'b0),
    .irq_events_o        (irq_events)
);

// STAGE RESPONDERS
// Each stage takes one block at a time and reports it done a few cycles later.
logic        [NumStages-1:0] busy;
int                          busy_left[NumStages];
eu_blk_cmd_t                 held     [NumStages];

assign cmd_ready = ~busy & {NumStages{rst_n}};

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    busy       <= '0;
    done_valid <= '0;
    done       <= '0;
  end else begin
    for (int s = 0; s < NumStages; s++) begin
      done_valid[s] <= 1'b0;
      if (!busy[s] && cmd_valid[s]) begin
        busy[s]      <= 1'b1;
        held[s]      <= cmd[s];
        busy_left[s] <= 2 + int'($urandom_range(6));
      end else if (busy[s]) begin
        if (busy_left[s] == 0) begin
          busy[s]           <= 1'b0;
          done_valid[s]     <= 1'b1;
          done[s].tag       <= held[s].tag;
          done[s].blk       <= held[s].blk;
          done[s].slot      <= held[s].slot;
          done[s].axi_error <= 1'b0;
        end else begin
          busy_left[s] <= busy_left[s] - 1;
        end
      end
    end
  end
end

// DESCRIPTORS AND COMPLETIONS
int unsigned desc_taken;
int unsigned completions;
int unsigned completed_ok;
int          results_file;
int          done_delay;

assign desc_valid = rst_n;
assign cpl_ready  = rst_n;

always_comb begin
  desc              = '0;
  desc.index        = 16'(desc_taken);
  desc.scratch_addr = 40'h10_0000_0000 + 40'(desc_taken) * 40'h10_0000;
  desc.scratch_size = 32'h0010_0000;
end

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    desc_taken   <= 0;
    completions  <= 0;
    completed_ok <= 0;
    cpl_done     <= 1'b0;
    done_delay   <= -1;
  end else begin
    cpl_done <= 1'b0;
    if (desc_take) desc_taken <= desc_taken + 1;
    if (done_delay == 0) cpl_done <= 1'b1;
    if (done_delay >= 0) done_delay <= done_delay - 1;
    if (cpl_valid && cpl_ready) begin
      $fdisplay(results_file, "%h %h %h %h", cpl.status, cpl.ratio, cpl.t_pre, cpl.t_post);
      completions <= completions + 1;
      if (cpl.status == StatusOk) completed_ok <= completed_ok + 1;
      done_delay <= 3;
    end
  end
end

always @(posedge clk) begin
  if (rst_n && cpl_valid && cpl_ready && cpl.status != StatusOk) begin
    $display("completion with status %0d at frame %0d", cpl.status, commit_ptr);
  end
end

// RESET AND SUMMARY
task automatic start_bench();
  int seed;

  errors     = 0;
  cycle      = 0;
  max_cycles = 0;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));

  rst_n        = 1'b0;
  enable       = 1'b0;
  mode         = '0;
  tbl_wr       = '0;
  bb_valid     = 1'b0;
  bb_frame     = '0;
  results_file = $fopen("results.txt", "w");
endtask

task automatic release_reset();
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  repeat (5) @(posedge clk);
endtask

task automatic finish_bench(input string summary);
  $fclose(results_file);
  if (errors == 0) begin
    $display("%s", summary);
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED");
  end
  $finish;
endtask

// CASE FILES
localparam int NumModeFields = 30;

int unsigned frames_sent = 0;

// trial and frame counts, then the mode
task automatic read_mode(output int trials, output int frames);
  int fd;
  int code;
  int values[NumModeFields];

  fd = $fopen("cfg.txt", "r");
  if (fd == 0) $fatal(1, "cfg.txt missing");
  for (int i = 0; i < NumModeFields; i++) begin
    code = $fscanf(fd, "%d", values[i]);
    if (code != 1) $fatal(1, "cfg.txt field %0d unreadable", i);
  end
  $fclose(fd);

  trials             = values[0];
  frames             = values[1];
  mode               = '0;
  mode.nco_word      = values[2];
  mode.cic_ratio     = 7'(values[3]);
  mode.cic_shift     = 5'(values[4]);
  mode.pre_len       = 13'(values[5]);
  mode.post_len      = 13'(values[6]);
  mode.det_theta     = 16'(values[7]);
  mode.det_hold      = 12'(values[8]);
  mode.l_nom         = 24'(values[9]);
  mode.post_margin   = 16'(values[10]);
  mode.osr_log2      = 2'(values[11]);
  mode.n_log2        = 4'(values[12]);
  mode.cp_mode       = values[13][0];
  mode.lg            = 13'(values[14]);
  mode.lpc           = 13'(values[15]);
  mode.d0            = 24'(values[16]);
  mode.nblk          = 16'(values[17]);
  mode.rs_taps       = 7'(values[18]);
  mode.sweep_delay   = values[19];
  mode.pilot_k0      = 13'(values[20]);
  mode.pilot_dp_log2 = 4'(values[21]);
  mode.pilot_count   = 12'(values[22]);
  mode.s_max         = 6'(values[23]);
  mode.omp_o_log2    = 2'(values[24]);
  mode.omp_eta       = 16'(values[25]);
  mode.cfo_start     = 16'(values[26]);
  mode.cfo_step      = 16'(values[27]);
  mode.cfo_count     = 6'(values[28]);
  mode.cfo_refine    = 4'(values[29]);
  mode.det_mask      = '1;
  mode.hydro_mask    = '1;
  mode.modulation    = ModQpsk;
  mode.llr_gain      = 16'h0100;
  mode.health_log2   = 5'd10;
  mode.clip_level    = 24'h7F_FF00;
  mode.clip_limit    = 16'hFFFF;
endtask

// cycles per frame the correlator can follow
function automatic int frame_pace();
  return (int'(mode.pre_len) + 7) / 8 + (int'(mode.post_len) + 7) / 8 + 8;
endfunction

// tables, then the detector enabled
task automatic load_tables();
  int fd;
  int code;
  int count;
  int table_id;
  int bank;
  int addr;
  int data;

  fd = $fopen("tbl.txt", "r");
  if (fd == 0) $fatal(1, "tbl.txt missing");
  code = $fscanf(fd, "%d", count);
  for (int i = 0; i < count; i++) begin
    code = $fscanf(fd, "%d %d %d %d", table_id, bank, addr, data);
    if (code != 4) $fatal(1, "tbl.txt line %0d unreadable", i);
    @(negedge clk);
    tbl_wr.valid    = 1'b1;
    tbl_wr.table_id = table_e'(table_id);
    tbl_wr.bank     = 1'(bank);
    tbl_wr.addr     = 14'(addr);
    tbl_wr.data     = 32'(data);
  end
  $fclose(fd);
  @(negedge clk);
  tbl_wr = '0;
  repeat (10) @(negedge clk);
  enable = 1'b1;
  repeat (10) @(negedge clk);
endtask

// baseband frames, one every pace cycles
task automatic play_frames(input int frames, input int pace);
  int          frames_fd;
  int          code;
  logic [31:0] words     [NumCh];

  frames_fd = $fopen("frames.hex", "r");
  if (frames_fd == 0) $fatal(1, "frames.hex missing");
  for (int f = 0; f < frames; f++) begin
    for (int c = 0; c < NumCh; c++) begin
      code = $fscanf(frames_fd, "%h", words[c]);
      if (code != 1) $fatal(1, "frames.hex frame %0d unreadable", f);
    end
    @(negedge clk);
    bb_valid       = 1'b1;
    bb_frame.index = frame_idx_t'(longint'(f));
    for (int c = 0; c < NumCh; c++) begin
      bb_frame.sample[c].re = words[c][31:16];
      bb_frame.sample[c].im = words[c][15:0];
    end
    @(negedge clk);
    bb_valid    = 1'b0;
    frames_sent = f + 1;
    repeat (pace - 2) @(negedge clk);
  end
  $fclose(frames_fd);
endtask

task automatic wait_completions(input int trials, input longint limit);
  longint idle = 0;
  while (completions < trials && idle < limit) begin
    @(negedge clk);
    idle++;
  end
  repeat (20) @(negedge clk);
  if (completions != trials) begin
    $display("expected %0d completions, saw %0d", trials, completions);
    errors++;
  end
endtask

// PROTOCOL CHECKS
for (genvar s = 0; s < NumStages; s++) begin : g_stage_check
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_valid[s] && !cmd_ready[s] |=> cmd_valid[s] && $stable(
      cmd[s]
  ))
  else $error("stage %0d command changed before it was taken", s);
end
