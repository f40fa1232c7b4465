// Proof harness of eu_blk_sched with stages that answer in order at any time.
module eu_blk_sched_fv
  import eu_pkg::*;
#(
    parameter int unsigned MaxBlocks = 6
) (
    input logic       clk_i,
    input logic       enable_i,
    input logic [3:0] cmd_ready_i,
    input logic [3:0] done_valid_i,
    input logic [3:0] done_error_i
);

  localparam int unsigned NumStages = 4;

  logic                               rst_ni = 1'b0;
  logic         [         15:0]       nblk;  // free initial value, then held
  logic         [NumStages-1:0]       cmd_valid;
  eu_blk_cmd_t  [NumStages-1:0]       cmd;
  eu_blk_done_t [NumStages-1:0]       done;
  logic         [NumStages-1:0]       busy_q;  // stage holds a command
  logic         [NumStages-1:0][15:0] busy_blk_q;
  logic         [NumStages-1:0]       done_valid;
  logic         [         15:0]       blocks_done;
  logic                               finished;
  logic                               drained;
  logic                               axi_error;
  logic                               rs_advance;

  always_ff @(posedge clk_i) rst_ni <= 1'b1;

  always_ff @(posedge clk_i) nblk <= nblk;

  always_comb begin
    if (rst_ni) assume (nblk != '0 && 32'(nblk) <= MaxBlocks);
  end

  // STAGES
  // A stage answers each command once, some cycles after taking it.
  for (genvar s = 0; s < NumStages; s++) begin : g_stage
    assign done_valid[s] = done_valid_i[s] && busy_q[s];

    always_comb begin
      done[s]           = '0;
      done[s].blk       = busy_blk_q[s];
      done[s].slot      = busy_blk_q[s][0];
      done[s].axi_error = done_error_i[s];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[s]     <= 1'b0;
        busy_blk_q[s] <= '0;
      end else if (cmd_valid[s] && cmd_ready_i[s]) begin
        busy_q[s]     <= 1'b1;
        busy_blk_q[s] <= cmd[s].blk;
      end else if (done_valid[s]) begin
        busy_q[s] <= 1'b0;
      end
    end
  end

  eu_blk_sched dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (1'b0),
      .enable_i         (enable_i),
      .tag_i            ('0),
      .nblk_i           (nblk),
      .chan_mask_i      ('1),
      .rs_cmd_valid_o   (cmd_valid[0]),
      .rs_cmd_ready_i   (cmd_ready_i[0] && !busy_q[0]),
      .rs_cmd_o         (cmd[0]),
      .rs_done_valid_i  (done_valid[0]),
      .rs_done_i        (done[0]),
      .cfo_cmd_valid_o  (cmd_valid[1]),
      .cfo_cmd_ready_i  (cmd_ready_i[1] && !busy_q[1]),
      .cfo_cmd_o        (cmd[1]),
      .cfo_done_valid_i (done_valid[1]),
      .cfo_done_i       (done[1]),
      .omp_cmd_valid_o  (cmd_valid[2]),
      .omp_cmd_ready_i  (cmd_ready_i[2] && !busy_q[2]),
      .omp_cmd_o        (cmd[2]),
      .omp_done_valid_i (done_valid[2]),
      .omp_done_i       (done[2]),
      .comb_cmd_valid_o (cmd_valid[3]),
      .comb_cmd_ready_i (cmd_ready_i[3] && !busy_q[3]),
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
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (1'b0),
      .nblk_i           (nblk),
      .rs_cmd_valid_o   (cmd_valid[0]),
      .rs_cmd_ready_i   (cmd_ready_i[0] && !busy_q[0]),
      .rs_cmd_o         (cmd[0]),
      .rs_done_valid_i  (done_valid[0]),
      .cfo_cmd_valid_o  (cmd_valid[1]),
      .cfo_cmd_ready_i  (cmd_ready_i[1] && !busy_q[1]),
      .cfo_cmd_o        (cmd[1]),
      .cfo_done_valid_i (done_valid[1]),
      .omp_cmd_valid_o  (cmd_valid[2]),
      .omp_cmd_ready_i  (cmd_ready_i[2] && !busy_q[2]),
      .omp_cmd_o        (cmd[2]),
      .omp_done_valid_i (done_valid[2]),
      .comb_cmd_valid_o (cmd_valid[3]),
      .comb_cmd_ready_i (cmd_ready_i[3] && !busy_q[3]),
      .comb_cmd_o       (cmd[3]),
      .comb_done_valid_i(done_valid[3])
  );

endmodule
