// Coarse Doppler scale alone, from the detector and job sequencer with baseband injected directly.
module tb;
  import eu_pkg::*;

  `include "doppler_bench.svh"

  logic abort_seen;

  // There is no ring writer or refinement pass, so each frame counts as committed once it is
  // played.
  assign commit_ptr       = frame_idx_t'(longint'(frames_sent));
  assign ring_drop        = 1'b0;
  assign ring_drop_index  = '0;
  assign ring_error       = 1'b0;
  assign ref_req          = '0;
  assign refine_req_ready = 1'b0;
  assign refine_rsp_valid = 1'b0;
  assign refine_rsp       = '0;
  assign refine_busy      = 1'b0;

  // DETECTOR EVENTS
  int events_file;

  always @(posedge clk) begin
    if (rst_n && det_evt.valid) begin
      $fdisplay(events_file, "%0d %0d %h %0d %0d", det_evt.kind, det_evt.pkt, det_evt.t,
                det_evt.metric, commit_ptr);
    end
  end

  // STIMULUS
  initial begin
    int trials;
    int frames;
    int pace;

    start_bench();
    events_file = $fopen("events.txt", "w");

    read_mode(trials, frames);
    mode.ring_log2 = 5'd20;
    pace           = frame_pace();
    // A passing run ends about a thousand cycles after its last frame.
    max_cycles     = 3 * longint'(frames) * pace + 1_000_000;

    release_reset();
    load_tables();
    play_frames(frames, pace);

    // every trial must close as a job
    wait_completions(trials, 400_000);

    if (abort_seen) errors++;
    $fclose(events_file);
    finish_bench($sformatf("%0d completions logged", completions));
  end

  // PROTOCOL CHECKS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen <= 1'b0;
    end else if (job_abort && !abort_seen) begin
      $display("job_abort_o raised without an abort");
      abort_seen <= 1'b1;
    end
  end

endmodule
