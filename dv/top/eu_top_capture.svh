// Included in the body of a top-level tb module that instantiates eu_tb_env as env and includes
// eu_reg_map.svh.

longint unsigned frames_taken;  // frame syncs taken by the deserializer since the core reset

// FILES FROM GEN.PY
function automatic longint unsigned read_number(input string path);
  int              fd;
  longint unsigned value;
  fd = $fopen(path, "r");
  if (fd == 0 || $fscanf(fd, "%d", value) != 1) $fatal(1, "tb: %s missing", path);
  $fclose(fd);
  return value;
endfunction

// PINNED CAPTURE START
// The CIC counts frames modulo R from the core reset, discarded ones included, so the stimulus
// starts on a frame whose count is a multiple of 2R. Capture is enabled in the middle of the idle
// frame before it, which reaches the FIFO after the enable and is the first frame taken, one
// ahead of the stimulus. The grid comes from the count alone, so the model decimates on the
// device's grid.
task automatic start_up_counted(input int unsigned cycles);
  env.start_up(cycles);
  frames_taken = 0;
  fork
    begin
      // the first sync taken is the one on the third rising edge after the release
      repeat (2) @(posedge env.tdm_bclk);
      forever begin
        @(posedge env.tdm_bclk);
        if (env.tdm_fsync) frames_taken++;
      end
    end
  join_none
endtask

task automatic start_pinned();
  longint unsigned        frames_per_sample;
  logic            [31:0] ctrl;
  frames_per_sample = read_number("grid.txt");
  ctrl = '0;
  ctrl[EuCtrlCaptureEnLsb] = 1'b1;
  ctrl[EuCtrlDetEnLsb] = 1'b1;
  do begin
    do @(posedge env.tdm_bclk); while (!env.tdm_fsync);
    @(negedge env.tdm_bclk);
  end while (frames_taken % frames_per_sample != 0);
  repeat (31) @(negedge env.tdm_bclk);
  env.adc.start();
  env.host.write_ok(EuRegCtrl, ctrl);
endtask
