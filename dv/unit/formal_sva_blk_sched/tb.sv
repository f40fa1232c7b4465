// The eu_blk_sched proof properties in simulation, over jobs of random length.
module tb;
  import eu_pkg::*;

  localparam int unsigned NumStages = 4;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         clear = 1'b0;
  logic                         enable = 1'b0;
  logic         [         15:0] nblk = 16'd1;
  logic         [NumStages-1:0] cmd_valid;
  logic         [NumStages-1:0] cmd_ready;
  eu_blk_cmd_t  [NumStages-1:0] cmd;
  eu_blk_done_t [NumStages-1:0] done;
  logic         [NumStages-1:0] done_valid;
  logic         [NumStages-1:0] busy;
  int                           wait_left     [NumStages];
  logic         [         15:0] blocks_done;
  logic                         finished;
  logic                         drained;
  logic                         axi_error;
  logic                         rs_advance;
  int                           seed = 1;
  int                           jobs = 0;

  always #5 clk = !clk;

  eu_tb_watchdog #(.DefaultLimit(80_000)) u_watchdog (.clk_i(clk));

  eu_blk_sched dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clear_i          (clear),
      .enable_i         (enable),
      .tag_i            ('0),
      .nblk_i           (nblk),
      .chan_mask_i      ('1),
      .rs_cmd_valid_o   (cmd_valid[0]),
      .rs_cmd_ready_i   (cmd_ready[0]),
      .rs_cmd_o         (cmd[0]),
      .rs_done_valid_i  (done_valid[0]),
      .rs_done_i        (done[0]),
      .cfo_cmd_valid_o  (cmd_valid[1]),
      .cfo_cmd_ready_i  (cmd_ready[1]),
      .cfo_cmd_o        (cmd[1]),
      .cfo_done_valid_i (done_valid[1]),
      .cfo_done_i       (done[1]),
      .omp_cmd_valid_o  (cmd_valid[2]),
      .omp_cmd_ready_i  (cmd_ready[2]),
      .omp_cmd_o        (cmd[2]),
      .omp_done_valid_i (done_valid[2]),
      .omp_done_i       (done[2]),
      .comb_cmd_valid_o (cmd_valid[3]),
      .comb_cmd_ready_i (cmd_ready[3]),
      .comb_cmd_o       (cmd[3]),
      .comb_done_valid_i(done_valid[3]),
      .comb_done_i      (done[3]),
      .blocks_done_o    (blocks_done),
      .finished_o       (finished),
      .drained_o        (drained),
      .axi_error_o      (axi_error),
      .rs_advance_o     (rs_advance)
  );

  eu_blk_sched_props u_props (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clear_i          (clear),
      .nblk_i           (nblk),
      .rs_cmd_valid_o   (cmd_valid[0]),
      .rs_cmd_ready_i   (cmd_ready[0]),
      .rs_cmd_o         (cmd[0]),
      .rs_done_valid_i  (done_valid[0]),
      .cfo_cmd_valid_o  (cmd_valid[1]),
      .cfo_cmd_ready_i  (cmd_ready[1]),
      .cfo_cmd_o        (cmd[1]),
      .cfo_done_valid_i (done_valid[1]),
      .omp_cmd_valid_o  (cmd_valid[2]),
      .omp_cmd_ready_i  (cmd_ready[2]),
      .omp_cmd_o        (cmd[2]),
      .omp_done_valid_i (done_valid[2]),
      .comb_cmd_valid_o (cmd_valid[3]),
      .comb_cmd_ready_i (cmd_ready[3]),
      .comb_cmd_o       (cmd[3]),
      .comb_done_valid_i(done_valid[3])
  );

  // STAGES
  // Each stage takes one command at a time and answers it after a random delay.
  initial begin
    cmd_ready  = '0;
    done_valid = '0;
    busy       = '0;
    done       = '0;
  end

  always @(negedge clk) begin
    for (int s = 0; s < NumStages; s++) begin
      cmd_ready[s]  = !busy[s] && ($urandom_range(99) < 60);
      done_valid[s] = busy[s] && (wait_left[s] == 0);
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < NumStages; s++) begin
      if (!rst_n || clear) begin
        busy[s] <= 1'b0;
      end else if (cmd_valid[s] && cmd_ready[s]) begin
        busy[s]      <= 1'b1;
        done[s].blk  <= cmd[s].blk;
        done[s].slot <= cmd[s].slot;
        wait_left[s] <= $urandom_range(($urandom_range(3) == 0) ? 40 : 6);
      end else if (done_valid[s]) begin
        busy[s] <= 1'b0;
      end else if (wait_left[s] > 0) begin
        wait_left[s] <= wait_left[s] - 1;
      end
    end
  end

  // SLOT CREDITS
  // Every array must run out of free slots at some point, or the credit floor is never tested.
  int unsigned credit_empty[4];

  initial foreach (credit_empty[a]) credit_empty[a] = 0;

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      for (int a = 0; a < 4; a++) begin
        if (u_props.credit[a] == 0) credit_empty[a]++;
      end
    end
  end

  // JOBS
  task automatic run_job(input int blocks);
    @(negedge clk);
    nblk  = 16'(blocks);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    while (!(finished && drained)) begin
      enable = ($urandom_range(99) < 90);
      @(negedge clk);
    end
    enable = 1'b0;
    jobs++;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int j = 0; j < 30; j++) run_job($urandom_range(1, 24));

    // Reset under traffic
    @(negedge clk);
    nblk  = 16'd24;
    clear = 1'b1;
    @(negedge clk);
    clear  = 1'b0;
    enable = 1'b1;
    repeat ($urandom_range(20, 300)) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int j = 0; j < 30; j++) run_job($urandom_range(1, 24));

    $display("jobs finished %0d", jobs);
    $display("cycles with no free slot: X %0d, Y %0d, pilot %0d, H %0d", credit_empty[0],
             credit_empty[1], credit_empty[2], credit_empty[3]);
    if (jobs != 60) begin
      $display("TEST FAILED: not every job finished");
    end else if (credit_empty[0] == 0 || credit_empty[1] == 0 || credit_empty[2] == 0
                 || credit_empty[3] == 0) begin
      $display("TEST FAILED: an array never ran out of free slots");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
