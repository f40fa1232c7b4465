// Shared top-level bench on samples made at run time by the transmitter, plant and ADC models.
module tb;
  import eu_tb_sig_pkg::*;

  eu_tb_env #(.WatchdogCycles(12_000_000)) env ();

  localparam realtime RealBitPeriod = 40.690ns;  // 24.576 MHz
  localparam realtime CorePeriod = 3.0ns;

  /* verilator lint_off UNUSEDPARAM */
  `include "eu_reg_map.svh"
  /* verilator lint_on UNUSEDPARAM */
  `include "eu_top_capture.svh"

  // SCENE
  longint unsigned tx_seed;
  longint unsigned plant_seed;
  int packets;
  int lead_fb;
  int gap_fb;
  int tail_fb;
  real snr_db;
  real path_delay[$];
  real path_gain[$];
  real path_phase[$];
  real path_scale[$];
  real path_fade_hz[$];
  real path_fade_depth[$];
  bit pinned;  // capture enabled by start_pinned, on the grid of grid.txt
  longint wait_cycles;  // allowed after the last stimulus frame
  int missing_post[$];
  real level[NumHydrophones];  // 0 dead, above 1 overdriven
  int next_mode_from;  // packets in the mode of config_next.txt from here on
  longint change_frame;  // config_next.txt is played once this many frames are sent
  int jobs;  // completions to wait for, the packet count unless given
  int gap_after_packet[$];  // gap after that packet in fb samples, in place of gap_fb
  int gap_after_fb[$];
  int ramp_path[$];  // gain envelope of a path, times in seconds of receive time
  real ramp_t0[$];
  real ramp_t1[$];
  real ramp_g0[$];
  real ramp_g1[$];
  longint event_frame[$];  // host actions once this many ADC frames are sent, in order
  string event_kind[$];  // write, dump, read or reads_ok
  logic [39:0] event_addr[$];
  longint unsigned event_value[$];  // data of a write, bytes of a dump
  string event_name[$];  // file of a dump
  int events_played;
  longint tdm_reset_frame;  // TDM reset once this many frames are sent
  int tdm_reset_held;  // whole frames held in reset after the one it cuts
  longint core_reset_frame;  // core reset in a W burst from this frame on, then config_after.txt
  int core_reset_cycles;
  bit settle;  // after the jobs, play the rest of the stimulus and expect no further packet
  string final_config;  // played after the jobs, for its read checks
  bit watch_job;  // log the first job's start and the end of its refinement pass
  real adc_level_dbfs;  // signal level at the ADC, lower for ambient noise far below the band
  longint abort_in_pass;  // abort the first job this many cycles after it starts, -1 for none
  longint real_bclk_frame;  // bit clock at its real rate from this many frames on, -1 for never
  longint resume_frame;  // capture off on a bit of this stimulus frame, then on again, -1 for never
  int resume_bit;
  longint resume_cycles;  // from the close seen in STATUS, or from the stop, to the resume
  bit resume_poll;  // wait for STATUS.BOUNDARY before the resume cycles
  bit latency_read[$];  // memory latency of one direction and AXI ID, in place of the default
  int latency_id[$];
  int latency_min[$];
  int latency_max[$];
  longint stop_watch_frame;  // look for the first packet's close from this frame on, -1 for never
  longint stop_after_frames;  // then clear CTRL.CAPTURE_EN this many frames after the close
  bit tag_ring_errors;  // tag the slots of a ring burst answered with an error
  longint stop_frame_planned;  // stimulus frame on whose bit the capture stops, -1 for never
  int stop_bit_planned;
  longint stop_settle_cycles;  // from the stop to the second COMMIT_PTR read
  longint stop_resume_cycles;  // from the stop to the completion of CTRL 0x3, -1 for never
  longint bit_period_ps;  // bit clock period, 0 for the plusarg's or the default

  task automatic read_scene(input string file_name);
    int    fd;
    string key;
    real   value[6];
    int    number;
    pinned             = 1'b0;
    wait_cycles        = 1_000_000;
    next_mode_from     = -1;
    change_frame       = -1;
    jobs               = 0;
    events_played      = 0;
    tdm_reset_frame    = -1;
    core_reset_frame   = -1;
    settle             = 1'b0;
    final_config       = "";
    watch_job          = 1'b0;
    adc_level_dbfs     = -30.0;
    abort_in_pass      = -1;
    real_bclk_frame    = -1;
    resume_frame       = -1;
    stop_watch_frame   = -1;
    tag_ring_errors    = 1'b0;
    stop_frame_planned = -1;
    stop_resume_cycles = -1;
    bit_period_ps      = 0;
    foreach (level[h]) level[h] = 1.0;
    fd = $fopen(file_name, "r");
    if (fd == 0) $fatal(1, "tb: cannot open %s", file_name);
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      case (key)
        "tx_seed":         void'($fscanf(fd, "%d", tx_seed));
        "plant_seed":      void'($fscanf(fd, "%d", plant_seed));
        "packets":         void'($fscanf(fd, "%d", packets));
        "lead_fb":         void'($fscanf(fd, "%d", lead_fb));
        "gap_fb":          void'($fscanf(fd, "%d", gap_fb));
        "tail_fb":         void'($fscanf(fd, "%d", tail_fb));
        "snr_db":          void'($fscanf(fd, "%f", snr_db));
        "pinned":          void'($fscanf(fd, "%d", pinned));
        "wait_cycles":     void'($fscanf(fd, "%d", wait_cycles));
        "next_mode_from":  void'($fscanf(fd, "%d", next_mode_from));
        "change_frame":    void'($fscanf(fd, "%d", change_frame));
        "settle":          void'($fscanf(fd, "%d", settle));
        "final_config":    void'($fscanf(fd, "%s", final_config));
        "watch_job":       void'($fscanf(fd, "%d", watch_job));
        "adc_level_dbfs":  void'($fscanf(fd, "%f", adc_level_dbfs));
        "abort_in_pass":   void'($fscanf(fd, "%d", abort_in_pass));
        "real_bclk_frame": void'($fscanf(fd, "%d", real_bclk_frame));
        "tag_ring_errors": void'($fscanf(fd, "%d", tag_ring_errors));
        "write_error": begin
          logic [39:0] low;
          logic [39:0] high;
          if ($fscanf(fd, "%h %h %d", low, high, number) != 3) begin
            $fatal(1, "tb: bad write_error line");
          end
          env.mem.add_write_error_range(low, high, number[1:0]);
        end
        "capture_stop": begin
          if ($fscanf(fd, "%d %d", stop_watch_frame, stop_after_frames) != 2) begin
            $fatal(1, "tb: bad capture_stop line");
          end
        end
        "capture_stop_at": begin
          if ($fscanf(
                  fd, "%d %d %d", stop_frame_planned, stop_bit_planned, stop_settle_cycles
              ) != 3 || stop_bit_planned < 4 || stop_bit_planned > 63) begin
            $fatal(1, "tb: bad capture_stop_at line");
          end
        end
        "capture_resume_after": begin
          if ($fscanf(fd, "%d", stop_resume_cycles) != 1 || stop_resume_cycles < 0) begin
            $fatal(1, "tb: bad capture_resume_after line");
          end
        end
        "bit_period_ps":   void'($fscanf(fd, "%d", bit_period_ps));
        "tdm_reset": begin
          if ($fscanf(fd, "%d %d", tdm_reset_frame, tdm_reset_held) != 2) begin
            $fatal(1, "tb: bad tdm_reset line");
          end
        end
        "core_reset": begin
          if ($fscanf(fd, "%d %d", core_reset_frame, core_reset_cycles) != 2) begin
            $fatal(1, "tb: bad core_reset line");
          end
        end
        "capture_resume_close": begin
          if ($fscanf(
                  fd, "%d %d %d %d", resume_frame, resume_bit, resume_cycles, resume_poll
              ) != 4 || resume_bit < 4 || resume_bit > 63) begin
            $fatal(1, "tb: bad capture_resume_close line");
          end
        end
        "missing_post": begin
          if ($fscanf(fd, "%d", number) != 1) $fatal(1, "tb: bad missing_post line");
          missing_post.push_back(number);
        end
        "jobs":            void'($fscanf(fd, "%d", jobs));
        "gap_after": begin
          int gap;
          if ($fscanf(fd, "%d %d", number, gap) != 2) $fatal(1, "tb: bad gap_after line");
          gap_after_packet.push_back(number);
          gap_after_fb.push_back(gap);
        end
        "ramp": begin
          if ($fscanf(
                  fd, "%d %f %f %f %f", number, value[0], value[1], value[2], value[3]
              ) != 5) begin
            $fatal(1, "tb: bad ramp line in %s", file_name);
          end
          ramp_path.push_back(number);
          ramp_t0.push_back(value[0]);
          ramp_t1.push_back(value[1]);
          ramp_g0.push_back(value[2]);
          ramp_g1.push_back(value[3]);
        end
        "event": begin
          longint        at;
          string         kind;
          logic   [39:0] addr;
          longint        data = 0;
          string         name = "";
          if ($fscanf(fd, "%d %s %h", at, kind, addr) != 3) $fatal(1, "tb: bad event line");
          case (kind)
            "write": if ($fscanf(fd, "%h", data) != 1) $fatal(1, "tb: bad write event");
            "dump": if ($fscanf(fd, "%d %s", data, name) != 2) $fatal(1, "tb: bad dump event");
            "read", "reads_ok": ;
            default: $fatal(1, "tb: unknown event %s", kind);
          endcase
          event_frame.push_back(at);
          event_kind.push_back(kind);
          event_addr.push_back(addr);
          event_value.push_back(data);
          event_name.push_back(name);
        end
        "latency": begin
          string direction;
          int id;
          int low;
          int high;
          if ($fscanf(
                  fd, "%s %d %d %d", direction, id, low, high
              ) != 4 || (direction != "read" && direction != "write")) begin
            $fatal(1, "tb: bad latency line in %s", file_name);
          end
          latency_read.push_back(direction == "read");
          latency_id.push_back(id);
          latency_min.push_back(low);
          latency_max.push_back(high);
        end
        "level": begin
          if ($fscanf(
                  fd, "%d %f", number, value[0]
              ) != 2 || number < 0 || number >= NumHydrophones) begin
            $fatal(1, "tb: bad level line in %s", file_name);
          end
          level[number] = value[0];
        end
        "path": begin
          if ($fscanf(
                  fd,
                  "%f %f %f %f %f %f",
                  value[0],
                  value[1],
                  value[2],
                  value[3],
                  value[4],
                  value[5]
              ) != 6) begin
            $fatal(1, "tb: bad path line in %s", file_name);
          end
          path_delay.push_back(value[0]);
          path_gain.push_back(value[1]);
          path_phase.push_back(value[2]);
          path_scale.push_back(value[3]);
          path_fade_hz.push_back(value[4]);
          path_fade_depth.push_back(value[5]);
        end
        default:           $fatal(1, "tb: unknown scene line %s", key);
      endcase
    end
    $fclose(fd);
    if (jobs == 0) jobs = packets;
    if (packets == 0 || path_delay.size() == 0)
      $fatal(1, "tb: %s has no packets or paths", file_name);
  endtask

  // MODELS
  function automatic eu_tb_tx new_tx(input eu_tb_mode mode, input eu_tb_mode next_mode);
    eu_tb_tx tx = new(mode, tx_seed);
    tx.packets = packets;
    tx.lead_fb = lead_fb;
    tx.gap_fb = gap_fb;
    tx.next_mode = next_mode;
    tx.next_mode_from = next_mode_from;
    foreach (missing_post[i]) tx.no_postamble[missing_post[i]] = 1'b1;
    foreach (gap_after_packet[i]) tx.gap_after[gap_after_packet[i]] = gap_after_fb[i];
    return tx;
  endfunction

  // The noise-free plant takes the same seed, so its faders draw the same gains.
  function automatic eu_tb_plant new_plant(input eu_tb_mode mode, input eu_tb_tx tx,
                                           input bit noise_on);
    eu_tb_plant plant = new(tx, mode.fc_hz(), mode.bw_hz(), plant_seed);
    foreach (path_delay[p]) begin
      plant.add_path(path_delay[p], path_gain[p], path_phase[p], path_scale[p], path_fade_hz[p],
                     path_fade_depth[p]);
    end
    foreach (ramp_path[i]) begin
      plant.set_ramp(ramp_path[i], ramp_t0[i], ramp_t1[i], ramp_g0[i], ramp_g1[i]);
    end
    for (int h = 0; h < NumHydrophones; h++) begin
      plant.snr_db[h] = snr_db;
      plant.level[h]  = level[h];
    end
    plant.noise_on = noise_on;
    return plant;
  endfunction

  function automatic longint stream_frames(input eu_tb_mode mode, input eu_tb_mode next_mode);
    real longest = 0.0;
    real span_fb = lead_fb + tail_fb;
    foreach (path_scale[p]) if (path_scale[p] > longest) longest = path_scale[p];
    for (int k = 0; k < packets; k++) begin
      eu_tb_mode own = (next_mode_from >= 0 && k >= next_mode_from) ? next_mode : mode;
      span_fb += own.packet_fb() * (1.0 + longest) + gap_fb;
    end
    foreach (gap_after_fb[i]) span_fb += gap_after_fb[i] - gap_fb;
    return longint'($ceil(span_fb * 2 * mode.cic_ratio));
  endfunction

  // Core cycles to play that many frames, at the slower of the two bit clocks when the rate
  // changes during the run.
  function automatic longint play_cycles(input longint frames);
    realtime half_period = env.adc.half_period;
    if (real_bclk_frame >= 0 && RealBitPeriod / 2 > half_period) half_period = RealBitPeriod / 2;
    return longint'(real'(frames) * 128.0 * half_period / 3.0ns);
  endfunction

  // EVENTS
  // Each event is logged with the committed pointer, STATUS and the interrupt causes seen so far.
  // A reads_ok event lifts every read error window that holds its address.
  task automatic reads_ok(input logic [39:0] addr);
    for (int r = env.mem.rd_err_ranges.size() - 1; r >= 0; r--) begin
      if (addr >= env.mem.rd_err_ranges[r].low && addr <= env.mem.rd_err_ranges[r].high) begin
        env.mem.rd_err_ranges.delete(r);
      end
    end
  endtask

  task automatic play_event(input int i, input int fd);
    logic [31:0] value = '0;
    logic [31:0] commit_lo;
    logic [31:0] status;
    logic [31:0] causes;
    case (event_kind[i])
      "write":    env.host.write_ok(event_addr[i][11:0], event_value[i][31:0]);
      "dump":     env.dump(event_addr[i], int'(event_value[i]), event_name[i]);
      "reads_ok": reads_ok(event_addr[i]);
      default:    env.host.read_ok(event_addr[i][11:0], value);
    endcase
    env.service_irq(causes);
    env.irq_causes |= causes;
    env.host.read_ok(EuRegCommitPtrLo, commit_lo);
    env.host.read_ok(EuRegStatus, status);
    $fdisplay(fd, "%s %0d %0d %0d %08h %08h %08h %08h", event_kind[i], event_frame[i],
              env.adc.frames_sent, env.cycle, commit_lo, status, env.irq_causes, value);
  endtask

  task automatic wait_with_events(input longint unsigned limit, output bit reached);
    longint unsigned start = env.cycle;
    int              fd = 0;
    reached = 1'b0;
    if (event_frame.size() != 0) begin
      fd = $fopen("events.txt", "w");
      if (fd == 0) $fatal(1, "tb: cannot open events.txt");
    end
    while (events_played < event_frame.size() && env.cycle - start < limit && !reached) begin
      if (longint'(env.adc.frames_sent) >= event_frame[events_played]) begin
        play_event(events_played, fd);
        events_played++;
      end else begin
        env.wait_jobs(jobs[15:0], 1, reached);
      end
    end
    if (fd != 0) $fclose(fd);
    if (!reached && env.cycle - start < limit) begin
      env.wait_jobs(jobs[15:0], limit - (env.cycle - start), reached);
    end
  endtask

  // RESETS IN TRAFFIC
  // rising edge of the bit clock that samples a frame sync
  task automatic wait_sync();
    do @(posedge env.tdm_bclk); while (!env.tdm_fsync);
  endtask

  // TDM reset alone, asserted on bit 32 of a frame. It is released on bit 62 of the last frame
  // held, so the next frame sync is sampled on the third rising edge after the release, the first
  // one that the deserializer may take.
  task automatic tdm_reset_event(output bit ok);
    logic [31:0] value;
    logic [31:0] pointer;
    longint unsigned ring_writes;
    longint unsigned frames_then;
    ok = 1'b1;
    while (env.adc.frames_sent < tdm_reset_frame) @(posedge env.clk);
    wait_sync();
    repeat (32) @(negedge env.tdm_bclk);
    env.tdm_rst_n = 1'b0;
    repeat (tdm_reset_held) wait_sync();
    repeat (62) @(negedge env.tdm_bclk);
    env.tdm_rst_n = 1'b1;
    $display("tb: TDM reset over %0d frames, released at frame %0d", tdm_reset_held,
             env.adc.frames_sent);

    // APB in the first core cycle after the release
    env.host.read_expect(EuRegId, EuRegReset[0]);
    env.host.read_ok(EuRegCaptureGaps, value);
    if (value != 1) begin
      $display("tb: CAPTURE_GAPS %0d after one TDM reset", value);
      ok = 1'b0;
    end

    // No frame arrives while the TDM side is held, so the ring writer may have nothing to write
    // during the reset. Its bursts and committed pointer are looked for over the next 40 frames,
    // more than the 32 ADC frames of one ring burst at R = 2.
    env.host.read_ok(EuRegCommitPtrLo, pointer);
    ring_writes = env.proto.aw_count;
    frames_then = env.adc.frames_total;
    while (env.adc.frames_total < frames_then + 40) @(posedge env.clk);
    env.host.read_ok(EuRegCommitPtrLo, value);
    if (env.proto.aw_count == ring_writes || value == pointer) begin
      $display("tb: ring writer idle after the TDM reset, pointer %08h then %08h", pointer, value);
      ok = 1'b0;
    end
  endtask

  // Core and memory reset part way through a W burst, then the host sets the block up again
  // from config_after.txt.
  task automatic core_reset_event(output bit ok);
    longint unsigned quiet_aw;
    longint unsigned quiet_w;
    longint unsigned quiet_ar;
    ok = 1'b1;
    while (env.adc.frames_sent < core_reset_frame) @(posedge env.clk);
    for (int i = 0; i < 200_000; i++) begin
      @(posedge env.clk);
      if (env.proto.w_beats > 0 && env.axi_req.w_valid) break;
    end
    if (env.proto.w_beats == 0) begin
      $display("tb: no W burst in flight to cut, the reset lands between bursts");
      ok = 1'b0;
    end
    $display("tb: core reset after beat %0d of a W burst at cycle %0d", env.proto.w_beats,
             env.cycle);
    env.core_reset(core_reset_cycles);

    // APB in the first cycle out of reset
    quiet_aw = env.proto.aw_count;
    quiet_w  = env.proto.w_count;
    quiet_ar = env.proto.ar_count;
    env.host.read_expect(EuRegId, EuRegReset[0]);
    env.host.read_expect(EuRegCtrl, EuRegReset[2]);

    // The checker forgets open transactions at the reset, so a survivor shows up as traffic.
    // With capture off and no descriptor posted the port must stay quiet until the host sets the
    // block up again. The wait is twelve whole frames, a multiple of 2R, so that the capture
    // enable keeps the decimation phase that the setup alone gives it.
    repeat (int'(12.0 * 128.0 * env.adc.half_period / 3.0ns)) @(posedge env.clk);
    if (env.proto.aw_count != quiet_aw || env.proto.w_count != quiet_w ||
        env.proto.ar_count != quiet_ar) begin
      $display("tb: AXI traffic after the reset before any setup, %0d AW %0d W %0d AR",
               env.proto.aw_count - quiet_aw, env.proto.w_count - quiet_w,
               env.proto.ar_count - quiet_ar);
      ok = 1'b0;
    end
    env.run_config("config_after.txt");
  endtask

  // The rest of the stimulus must open no further packet.
  task automatic settle_check(output bit ok);
    logic [31:0] value;
    ok = 1'b1;
    env.adc.wait_done();
    repeat (200_000) @(posedge env.clk);
    env.host.read_ok(EuRegDescHead, value);
    if (value[EuDescHeadIndexLsb+:EuDescHeadIndexWidth] != jobs[15:0]) begin
      $display("tb: descriptor head at %0d, a packet was found that was not sent",
               value[EuDescHeadIndexLsb+:EuDescHeadIndexWidth]);
      ok = 1'b0;
    end
  endtask

  // RING BURSTS ON AXI
  // The ring writer's AW and B handshakes, so that a test can count the lost frames itself.
  int ring_fd = 0;
  logic [39:0] ring_aw_addr[$];  // ring bursts waiting for B, with tag_ring_errors
  longint unsigned first_ring_read = 0;  // cycle of the resampler's first AR

  // A job may read the slots of a failed burst before it learns of the error, and their data is
  // not defined. The slots then get the tags of the frames the burst held, taken on from the slot
  // below, so that the memory model's read check still covers every other frame of the job.
  function automatic void tag_failed_burst(input logic [39:0] addr);
    longint word = env.mem.ring_word(addr);
    longint ring_words = longint'(2) << env.mem.ring_log2;
    longint below = (word - 16 + ring_words) % ring_words;
    if (word < 0 || !env.mem.ring_tag.exists(below)) begin
      $display("tb: failed ring burst at %010h left untagged", addr);
      return;
    end
    for (int beat = 0; beat < 16; beat++) begin
      env.mem.ring_tag[word+beat] = env.mem.ring_tag[below] + 8 + beat / 2;
    end
  endfunction

  always @(posedge env.clk) begin
    if (ring_fd == 0) begin
      ring_fd = $fopen("ring_bursts.txt", "w");
      if (ring_fd == 0) $fatal(1, "tb: cannot open ring_bursts.txt");
    end
    if (!env.rst_n) ring_aw_addr.delete();
    if (env.rst_n && env.axi_req.aw_valid && env.axi_rsp.aw_ready &&
        env.axi_req.aw.id == eu_pkg::id_t'(eu_pkg::MemRingWr)) begin
      $fdisplay(ring_fd, "aw %0d %0d %010h", env.cycle, env.adc.frames_total, env.axi_req.aw.addr);
      if (tag_ring_errors) ring_aw_addr.push_back(env.axi_req.aw.addr);
    end
    if (env.rst_n && env.axi_rsp.b_valid && env.axi_req.b_ready &&
        env.axi_rsp.b.id == eu_pkg::id_t'(eu_pkg::MemRingWr)) begin
      $fdisplay(ring_fd, "b %0d %0d", env.cycle, env.axi_rsp.b.resp);
      if (tag_ring_errors && ring_aw_addr.size() != 0) begin
        if (env.axi_rsp.b.resp != eu_pkg::AxiRespOkay) tag_failed_burst(ring_aw_addr[0]);
        void'(ring_aw_addr.pop_front());
      end
    end
    if (env.rst_n && first_ring_read == 0 && env.axi_req.ar_valid && env.axi_rsp.ar_ready &&
        env.axi_req.ar.id == eu_pkg::id_t'(eu_pkg::MemRsRd)) begin
      first_ring_read = env.cycle;
    end
  end

  // Interrupt causes, the final STATUS and the drop counters, for the test's checks
  task automatic write_irq_log(input string path);
    logic [31:0] causes;
    logic [31:0] status;
    logic [31:0] drop_frames;
    logic [31:0] drop_packets;
    logic [31:0] no_peak;
    logic [63:0] read_cycle;
    int          fd;
    env.service_irq(causes);
    env.irq_causes |= causes;
    env.host.read_ok(EuRegStatus, status);
    read_cycle = env.cycle;
    env.host.read_ok(EuRegDropFrames, drop_frames);
    env.host.read_ok(EuRegDropPackets, drop_packets);
    env.host.read_ok(EuRegRefineNoPeak, no_peak);
    $fflush(ring_fd);
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "tb: cannot open %s", path);
    $fdisplay(fd, "irq_causes %08h", env.irq_causes);
    $fdisplay(fd, "status %08h", status);
    $fdisplay(fd, "mem_err_bursts %0d %0d", env.mem.rd_err_bursts, env.mem.wr_err_bursts);
    $fdisplay(fd, "drop_counts %0d %0d %0d", read_cycle, drop_frames, drop_packets);
    $fdisplay(fd, "refine_no_peak %0d", no_peak);
    $fdisplay(fd, "ring_read_first %0d", first_ring_read);
    $fclose(fd);
  endtask

  // The block leaves reset on the third rising edge after rst_n rises.
  function automatic longint block_cycle();
    return longint'(env.cycle - env.release_cycle) - 3;
  endfunction

  // CAPTURE STOP
  // STATUS is polled from stop_watch_frame on until BOUNDARY shows the first packet closed, then
  // CTRL is written with the detector on and capture off. The close and the stop go to
  // capture_stop.txt: name, cycle, ADC frame, COMMIT_PTR_LO and STATUS. Cycles count from the
  // block's release of the core reset, as the completion's time stamps do, and the stop is logged
  // at the cycle its CTRL write starts.
  task automatic capture_stop_event();
    logic   [31:0] status;
    logic   [31:0] commit_lo;
    logic   [31:0] ctrl;
    longint        close_frame;
    longint        stop_cycle;
    longint        stop_frame;
    int            fd;
    fd = $fopen("capture_stop.txt", "w");
    if (fd == 0) $fatal(1, "tb: cannot open capture_stop.txt");
    while (longint'(env.adc.frames_sent) < stop_watch_frame) @(posedge env.clk);
    do begin
      repeat (4) @(posedge env.clk);
      env.host.read_ok(EuRegStatus, status);
    end while (!status[EuStatusBoundaryLsb]);
    close_frame = longint'(env.adc.frames_sent);
    env.host.read_ok(EuRegCommitPtrLo, commit_lo);
    $fdisplay(fd, "close %0d %0d %08h %08h", block_cycle(), close_frame, commit_lo, status);

    while (longint'(env.adc.frames_sent) < close_frame + stop_after_frames) @(posedge env.clk);
    ctrl = '0;
    ctrl[EuCtrlDetEnLsb] = 1'b1;
    stop_cycle = block_cycle();
    stop_frame = longint'(env.adc.frames_sent);
    env.host.write_ok(EuRegCtrl, ctrl);
    $fdisplay(fd, "stop %0d %0d", stop_cycle, stop_frame);
    env.host.read_ok(EuRegCommitPtrLo, commit_lo);
    env.host.read_ok(EuRegStatus, status);
    $fdisplay(fd, "after %0d %0d %08h %08h", block_cycle(), env.adc.frames_sent, commit_lo, status);
    $fclose(fd);
  endtask

  // CTRL WRITE ON A BIT
  // Waits for the frame sync that starts stimulus frame frame, then writes CTRL so that the write
  // completes on the first core edge at or after bit bit_index of that frame. sync_time is the
  // frame's start and done_time the planned completion.
  localparam int unsigned WriteEdges = 3;  // from the edge a write starts on to its completion
  task automatic ctrl_write_on_bit(input logic [31:0] ctrl, input longint frame,
                                   input int bit_index, output realtime sync_time,
                                   output realtime done_time);
    realtime target;
    while (longint'(env.adc.frames_sent) < frame + 1) @(posedge env.clk);
    do @(posedge env.tdm_bclk); while (!env.tdm_fsync);
    if (longint'(env.adc.frames_sent) != frame + 1) begin
      $fatal(1, "tb: frame %0d is on the lines, the stop was planned in frame %0d",
             longint'(env.adc.frames_sent) - 1, frame);
    end
    sync_time = $realtime;
    target = sync_time + bit_index * 2 * env.adc.half_period;
    do @(posedge env.clk); while ($realtime + WriteEdges * CorePeriod < target);
    done_time = $realtime + WriteEdges * CorePeriod;
    env.host.write_ok(EuRegCtrl, ctrl);
    if ($realtime < done_time || $realtime >= done_time + CorePeriod / 2) begin
      $fatal(1, "tb: the CTRL write returned at %t, its completion was planned at %t", $realtime,
             done_time);
    end
  endtask

  // CAPTURE STOP ON A BIT
  // CTRL is written with the detector on and capture off, timed so that the write completes on a
  // core edge inside the bit clock period that starts with the rising edge sampling bit
  // stop_bit_planned of stimulus frame stop_frame_planned. COMMIT_PTR_LO and STATUS are read right
  // after the write and again stop_settle_cycles later. With stop_resume_cycles CTRL is written
  // back to capture and detector on, timed to complete that many cycles after the first write,
  // ahead of the reads. Rows of capture_stop.txt: name, block cycle, core cycle, then the stimulus
  // frame and the bit position of the write's completion from that frame's start (stop, resume),
  // or COMMIT_PTR_LO and STATUS (after, settled).
  task automatic capture_stop_on_bit();
    logic    [31:0] ctrl;
    logic    [31:0] commit_lo;
    logic    [31:0] status;
    realtime        sync_time;
    realtime        done_time;
    realtime        resume_time;
    int             fd;
    fd = $fopen("capture_stop.txt", "w");
    if (fd == 0) $fatal(1, "tb: cannot open capture_stop.txt");
    ctrl = '0;
    ctrl[EuCtrlDetEnLsb] = 1'b1;
    ctrl_write_on_bit(ctrl, stop_frame_planned, stop_bit_planned, sync_time, done_time);
    $fdisplay(fd, "stop %0d %0d %0d %.3f", block_cycle(), env.cycle, stop_frame_planned,
              (done_time - sync_time) / (2 * env.adc.half_period));

    // resume
    if (stop_resume_cycles >= 0) begin
      if (stop_resume_cycles < WriteEdges) begin
        $fatal(1, "tb: a resume %0d cycles after the stop cannot follow its write",
               stop_resume_cycles);
      end
      resume_time = done_time + stop_resume_cycles * CorePeriod;
      while ($realtime + WriteEdges * CorePeriod < resume_time) @(posedge env.clk);
      ctrl[EuCtrlCaptureEnLsb] = 1'b1;
      env.host.write_ok(EuRegCtrl, ctrl);
      if ($realtime < resume_time || $realtime >= resume_time + CorePeriod / 2) begin
        $fatal(1, "tb: the CTRL resume returned at %t, its completion was planned at %t",
               $realtime, resume_time);
      end
      $fdisplay(fd, "resume %0d %0d %0d %.3f", block_cycle(), env.cycle, stop_frame_planned,
                (resume_time - sync_time) / (2 * env.adc.half_period));
    end
    env.host.read_ok(EuRegCommitPtrLo, commit_lo);
    env.host.read_ok(EuRegStatus, status);
    $fdisplay(fd, "after %0d %0d %08h %08h", block_cycle(), env.cycle, commit_lo, status);
    repeat (stop_settle_cycles) @(posedge env.clk);
    env.host.read_ok(EuRegCommitPtrLo, commit_lo);
    env.host.read_ok(EuRegStatus, status);
    $fdisplay(fd, "settled %0d %0d %08h %08h", block_cycle(), env.cycle, commit_lo, status);
    $fclose(fd);
  endtask

  // FIRST JOB SEEN FROM THE HOST
  // STATUS is polled until the first job is active. JOB_RATIO then holds the coarse ratio until
  // the sequencer writes the refined one, so its first change marks the end of the pass. With
  // abort_in_pass the host aborts instead and follows the job and the claims to their release.
  // One line per step goes to job_watch.txt: name, cycle, STATUS, JOB_STATUS, JOB_RATIO and
  // REFINE_NO_PEAK.
  task automatic log_job(input int fd, input string name, output logic [31:0] status,
                         output logic [63:0] ratio);
    logic [31:0] job;
    logic [31:0] no_peak;
    env.host.read_ok(EuRegStatus, status);
    env.host.read_ok(EuRegJobStatus, job);
    env.host.read_ok(EuRegJobRatioLo, ratio[31:0]);
    env.host.read_ok(EuRegJobRatioHi, ratio[63:32]);
    env.host.read_ok(EuRegRefineNoPeak, no_peak);
    $fdisplay(fd, "%s %0d %08h %08h %09h %0d", name, env.cycle, status, job, ratio, no_peak);
  endtask

  task automatic watch_first_job(input longint unsigned limit);
    longint unsigned        start = env.cycle;
    longint unsigned        seen;
    logic            [31:0] status;
    logic            [31:0] ctrl;
    logic            [63:0] ratio;
    logic            [63:0] coarse;
    int                     fd;
    fd = $fopen("job_watch.txt", "w");
    if (fd == 0) $fatal(1, "tb: cannot open job_watch.txt");
    do begin
      repeat (256) @(posedge env.clk);
      env.host.read_ok(EuRegStatus, status);
    end while (!status[EuStatusJobActiveLsb] && env.cycle - start < limit);
    if (!status[EuStatusJobActiveLsb]) begin
      $fdisplay(fd, "no_job %0d", env.cycle);
      $fclose(fd);
      return;
    end
    log_job(fd, "active", status, coarse);
    seen = env.cycle;

    // end of the pass
    if (abort_in_pass < 0) begin
      do begin
        repeat (32) @(posedge env.clk);
        log_job(fd, "poll", status, ratio);
      end while (status[EuStatusJobActiveLsb] && ratio == coarse && env.cycle - start < limit);
      // A refined ratio equal to the coarse one shows only as the job's end.
      log_job(fd, status[EuStatusJobActiveLsb] && ratio != coarse ? "refined" : "ended", status,
              ratio);
      $fclose(fd);
      return;
    end

    // abort, then the job's end and the release of every claim
    while (env.cycle < seen + longint'(abort_in_pass)) @(posedge env.clk);
    log_job(fd, "before_abort", status, ratio);
    ctrl = '0;
    ctrl[EuCtrlCaptureEnLsb] = 1'b1;
    ctrl[EuCtrlDetEnLsb] = 1'b1;
    ctrl[EuCtrlAbortLsb] = 1'b1;
    env.host.write_ok(EuRegCtrl, ctrl);
    $fdisplay(fd, "abort %0d", env.cycle);
    do begin
      repeat (32) @(posedge env.clk);
      env.host.read_ok(EuRegStatus, status);
    end while (status[EuStatusJobActiveLsb] && env.cycle - start < limit);
    log_job(fd, "inactive", status, ratio);
    do begin
      repeat (32) @(posedge env.clk);
      env.host.read_ok(EuRegStatus, status);
    end while (status[EuStatusClaimsHeldLsb] && !status[EuStatusJobActiveLsb] &&
               env.cycle - start < limit);
    log_job(fd, status[EuStatusClaimsHeldLsb] ? "claims_held" : "claims_free", status, ratio);
    $fclose(fd);
  endtask

  // CAPTURE RESUME AROUND A CLOSE
  // CTRL is written 2 so that the write completes on bit resume_bit of stimulus frame
  // resume_frame, as in capture_stop_on_bit. With resume_poll set, STATUS is then read back to
  // back until BOUNDARY is set. CTRL is written 3 resume_cycles later. Rows of capture_resume.txt:
  // name, block cycle, core cycle and ADC frames sent when the access returned, then the bit
  // position of the stop, the STATUS reads with the first and last value (boundary), or
  // COMMIT_PTR_LO and STATUS read right after the resume (after). The task returns once
  // ResumeWatchFrames more ADC frames have been sent, so that the ring bursts after the resume
  // show the frames lost even when the last job completes at once.
  localparam int unsigned ResumeWatchFrames = 96;

  task automatic capture_resume_close();
    logic    [31:0] ctrl;
    logic    [31:0] commit_lo;
    logic    [31:0] status;
    logic    [31:0] first_status;
    realtime        sync_time;
    realtime        done_time;
    longint         resume_sent;
    int             polls;
    int             fd;
    fd = $fopen("capture_resume.txt", "w");
    if (fd == 0) $fatal(1, "tb: cannot open capture_resume.txt");

    // stop
    ctrl = '0;
    ctrl[EuCtrlDetEnLsb] = 1'b1;
    ctrl_write_on_bit(ctrl, resume_frame, resume_bit, sync_time, done_time);
    $fdisplay(fd, "stop %0d %0d %0d %.3f", block_cycle(), env.cycle, env.adc.frames_sent,
              (done_time - sync_time) / (2 * env.adc.half_period));

    // close
    if (resume_poll) begin
      polls = 0;
      do begin
        env.host.read_ok(EuRegStatus, status);
        if (polls == 0) first_status = status;
        polls++;
      end while (!status[EuStatusBoundaryLsb]);
      $fdisplay(fd, "boundary %0d %0d %0d %0d %08h %08h", block_cycle(), env.cycle,
                env.adc.frames_sent, polls, first_status, status);
    end

    // resume
    repeat (resume_cycles) @(posedge env.clk);
    ctrl[EuCtrlCaptureEnLsb] = 1'b1;
    env.host.write_ok(EuRegCtrl, ctrl);
    resume_sent = longint'(env.adc.frames_sent);
    $fdisplay(fd, "resume %0d %0d %0d", block_cycle(), env.cycle, resume_sent);
    env.host.read_ok(EuRegCommitPtrLo, commit_lo);
    env.host.read_ok(EuRegStatus, status);
    $fdisplay(fd, "after %0d %0d %0d %08h %08h", block_cycle(), env.cycle, env.adc.frames_sent,
              commit_lo, status);
    $fclose(fd);
    while (longint'(env.adc.frames_sent) < resume_sent + ResumeWatchFrames) @(posedge env.clk);
  endtask

  // TEST
  task automatic run_test();
    eu_tb_mode       mode = new();
    eu_tb_mode       next_mode = new();
    eu_tb_tx         tx;
    eu_tb_tx         clean_tx;
    eu_tb_plant      plant;
    eu_tb_plant      clean_plant;
    eu_tb_frame_link link = new();
    eu_tb_adc        converter;
    eu_tb_adc        clean_converter;
    int unsigned     seed = 1;
    longint          frames;
    longint          rest;
    longint          jobs_done_frame;
    longint unsigned clipped = 0;
    adc_frame_t      frame;
    bit              reached;
    bit              stimulus_ok = 1'b1;
    bit              event_ok = 1'b1;
    bit              settle_ok = 1'b1;

    void'($value$plusargs("seed=%d", seed));
    read_scene("scene.txt");
    if (bit_period_ps > 0) env.adc.set_rate(real'(bit_period_ps) * 1ps);
    if (pinned) start_up_counted(20 + seed % 7);
    else env.start_up(20 + seed % 7);
    foreach (latency_id[i]) begin
      env.mem.set_id_latency(latency_read[i], eu_pkg::id_t'(latency_id[i]), latency_min[i],
                             latency_max[i]);
    end
    env.run_config("config.txt");
    mode.load_config("config.txt");
    if (next_mode_from >= 0) begin
      next_mode.load_config("config.txt");
      next_mode.load_config("config_next.txt");
    end
    frames = stream_frames(mode, next_mode);

    // noise-free capture, made ahead in zero time
    clean_tx = new_tx(mode, next_mode);
    clean_plant = new_plant(mode, clean_tx, 1'b0);
    clean_converter = new(clean_plant);
    clean_converter.level_dbfs = adc_level_dbfs;
    clean_converter.write_hex_to("adc_clean.hex");
    clean_converter.start();
    repeat (frames) void'(clean_converter.next_frame());
    $fclose(clean_converter.hex_fd);
    clean_converter.hex_fd = 0;

    // noisy capture, streamed through the driver
    tx = new_tx(mode, next_mode);
    tx.write_bits_to("tx_bits.txt");
    plant = new_plant(mode, tx, 1'b1);
    converter = new(plant, link);
    converter.level_dbfs = adc_level_dbfs;
    converter.write_hex_to("adc.hex");
    converter.start();
    env.adc.attach(link);
    fork
      converter.run(frames);
    join_none
    if (pinned) start_pinned();
    else env.adc.start();
    $display("tb: %0d ADC frames planned, %0d packets, %0d paths, SNR %.1f dB", frames, packets,
             path_delay.size(), snr_db);

    // A latency test lets the frames that follow a packet arrive at the real rate.
    if (real_bclk_frame >= 0) begin
      fork
        begin
          while (longint'(env.adc.frames_sent) < real_bclk_frame) @(posedge env.clk);
          env.adc.set_rate(RealBitPeriod);
          $display("tb: real bit clock from frame %0d at cycle %0d", env.adc.frames_sent,
                   env.cycle);
        end
      join_none
    end

    // next mode, left pending until the open packet closes
    if (change_frame >= 0) begin
      while (env.adc.frames_sent < change_frame) @(posedge env.clk);
      env.run_config("config_next.txt");
      $display("tb: config_next.txt played at frame %0d", env.adc.frames_sent);
    end
    if (tdm_reset_frame >= 0) tdm_reset_event(event_ok);
    if (core_reset_frame >= 0) core_reset_event(event_ok);
    if (resume_frame >= 0) capture_resume_close();
    if (stop_watch_frame >= 0) capture_stop_event();
    if (stop_frame_planned >= 0) capture_stop_on_bit();
    if (watch_job || abort_in_pass >= 0) begin
      watch_first_job(play_cycles(frames) + wait_cycles);
    end

    wait_with_events(play_cycles(frames) + wait_cycles, reached);
    if (!reached) $display("tb: only part of the %0d jobs completed", jobs);
    if (events_played != event_frame.size()) begin
      $display("tb: %0d of %0d events played", events_played, event_frame.size());
      stimulus_ok = 1'b0;
    end
    if (reached && settle) settle_check(settle_ok);
    jobs_done_frame = longint'(env.adc.frames_sent);

    // The frames after the last job are made without the driver, so that adc.hex holds the
    // whole plan. The driver is stopped first and given a frame time to let go of the link.
    env.adc.stop();
    repeat (80) @(posedge env.tdm_bclk);
    rest = env.adc.frames_left();
    repeat (rest) link.frames.get(frame);
    @(posedge env.clk);
    if (!env.adc.done() || converter.frames_made != frames) begin
      $display("tb: stream not complete, %0d of %0d frames made", converter.frames_made, frames);
      stimulus_ok = 1'b0;
    end
    tx.close();
    if (tx.built != packets || clean_tx.built != packets) begin
      $display("tb: %0d and %0d packets built, %0d planned", tx.built, clean_tx.built, packets);
      stimulus_ok = 1'b0;
    end
    // overdriven hydrophones are meant to clip
    foreach (converter.clipped[h]) if (level[h] <= 1.0) clipped += converter.clipped[h];
    if (clipped != 0) begin
      $display("tb: %0d samples clipped at the ADC", clipped);
      stimulus_ok = 1'b0;
    end
    $display("tb: %0d frames played until the last job, %0d made after it", jobs_done_frame, rest);

    if (final_config != "") env.run_config(final_config);
    env.run_dumps("dumps.txt");
`ifdef STAGE_TRACE
    // ring for the stage comparison of dv/model/stagetrace.py
    env.dump(env.dut.mode.ring_base, 32'd32 << env.dut.mode.ring_log2, "ring.hex");
`endif
    write_irq_log("irq.txt");
    env.finish(reached && stimulus_ok && event_ok && settle_ok);
  endtask

`ifdef OMP_TRACE
  // OMP STOP TRACE
  // Every context's noise word, threshold and energies, and the pilots it read, for the stop
  // comparison of dv/model/omptrace.py. The pilots are read back from memory once the loader is
  // done, which is before the demodulation pass of the next block in the slot can write them.
  int omp_trace_fd;

  initial omp_trace_fd = $fopen("omp_trace.txt", "w");

  for (genvar c = 0; c < 2; c++) begin : g_omp_trace
    always @(posedge env.clk) begin
      if (env.dut.u_omp.g_ctx[c].u_ctx.threshold_valid_i) begin
        int y_exp;
        y_exp = int'($signed(env.dut.u_omp.g_ctx[c].u_ctx.info_o.y_exp));
        $fwrite(omp_trace_fd, "start %0d %0d %0d %08h %0d %08h %08h %0d", env.dut.u_omp.cmd_q.tag,
                env.dut.u_omp.cmd_q.blk, env.dut.u_omp.g_ctx[c].u_ctx.ch_o,
                env.dut.u_omp.g_ctx[c].u_ctx.info_o.noise, y_exp,
                env.dut.u_omp.g_ctx[c].u_ctx.energy_init_i,
                env.dut.u_omp.g_ctx[c].u_ctx.threshold_i, env.dut.u_omp.pilots);
        for (int p = 0; p < int'(env.dut.u_omp.pilots); p++) begin
          logic [ 39:0] addr;
          logic [127:0] word;
          addr = env.dut.u_omp.ctx_pilot_base[c] + 40'(4 * p);
          word = env.mem.read_word(addr);
          $fwrite(omp_trace_fd, " %08h", word[32*addr[3:2]+:32]);
        end
        $fwrite(omp_trace_fd, "\n");
      end
      if (env.dut.u_omp.g_ctx[c].u_ctx.qr_done_i) begin
        $fwrite(omp_trace_fd, "step %0d %0d %0d %0d %08h %0d\n", env.dut.u_omp.cmd_q.tag,
                env.dut.u_omp.cmd_q.blk, env.dut.u_omp.g_ctx[c].u_ctx.ch_o,
                env.dut.u_omp.g_ctx[c].u_ctx.new_atom_o, env.dut.u_omp.g_ctx[c].u_ctx.energy_i,
                env.dut.u_omp.g_ctx[c].u_ctx.qr_dependent_i);
      end
    end
  end

  final $fclose(omp_trace_fd);
`endif

  initial run_test();
endmodule
