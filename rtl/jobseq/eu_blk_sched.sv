// Block scheduler for the four packet stages, with two scratch slots per array.
module eu_blk_sched
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,            // new job, counters back to block 0
    input  logic                enable_i,           // running and allowed to issue
    input  job_tag_t            tag_i,
    input  logic         [15:0] nblk_i,
    input  ch_mask_t            chan_mask_i,
    output logic                rs_cmd_valid_o,
    input  logic                rs_cmd_ready_i,
    output eu_blk_cmd_t         rs_cmd_o,
    input  logic                rs_done_valid_i,
    input  eu_blk_done_t        rs_done_i,
    output logic                cfo_cmd_valid_o,
    input  logic                cfo_cmd_ready_i,
    output eu_blk_cmd_t         cfo_cmd_o,
    input  logic                cfo_done_valid_i,
    input  eu_blk_done_t        cfo_done_i,
    output logic                omp_cmd_valid_o,
    input  logic                omp_cmd_ready_i,
    output eu_blk_cmd_t         omp_cmd_o,
    input  logic                omp_done_valid_i,
    input  eu_blk_done_t        omp_done_i,
    output logic                comb_cmd_valid_o,
    input  logic                comb_cmd_ready_i,
    output eu_blk_cmd_t         comb_cmd_o,
    input  logic                comb_done_valid_i,
    input  eu_blk_done_t        comb_done_i,
    output logic         [15:0] blocks_done_o,      // blocks the combiner finished
    output logic                finished_o,         // every block combined
    output logic                drained_o,          // no command pending or outstanding
    output logic                axi_error_o,        // a done reported an AXI error
    output logic                rs_advance_o        // the resampler finished a block
);

  localparam int unsigned NumStages = 4;
  localparam int unsigned CountWidth = 17;

  typedef enum int unsigned {
    StageRs   = 0,
    StageCfo  = 1,
    StageOmp  = 2,
    StageComb = 3
  } stage_e;

  typedef logic [CountWidth-1:0] count_t;

  count_t      [NumStages-1:0] issued;  // commands accepted
  count_t      [NumStages-1:0] done;  // done pulses seen
  logic        [NumStages-1:0] cmd_valid;
  logic        [NumStages-1:0] cmd_ready;
  logic        [NumStages-1:0] done_valid;
  logic        [NumStages-1:0] done_error;
  logic        [NumStages-1:0] may_issue;
  eu_blk_cmd_t [NumStages-1:0] cmd;
  count_t                      nblk;

  assign nblk = CountWidth'(nblk_i);

  assign cmd_ready = {comb_cmd_ready_i, omp_cmd_ready_i, cfo_cmd_ready_i, rs_cmd_ready_i};
  assign done_valid = {comb_done_valid_i, omp_done_valid_i, cfo_done_valid_i, rs_done_valid_i};
  assign done_error = {
    comb_done_i.axi_error, omp_done_i.axi_error, cfo_done_i.axi_error, rs_done_i.axi_error
  };

  // CREDIT RULES
  // "Done with b - 2" is written as done + 1 >= b so that blocks 0 and 1 pass.
  // The pilot-slot term of eu_cfo and the H-slot term of eu_omp already follow
  // from the other terms. They are kept so that each slot has its own rule.
  always_comb begin
    may_issue[StageRs] = done[StageCfo] + 1'b1 >= issued[StageRs];
    may_issue[StageCfo] = done[StageRs] > issued[StageCfo]
                          && done[StageComb] + 1'b1 >= issued[StageCfo]
                          && done[StageOmp] + 1'b1 >= issued[StageCfo];
    may_issue[StageOmp] = done[StageCfo] > issued[StageOmp]
                          && done[StageComb] + 1'b1 >= issued[StageOmp];
    may_issue[StageComb] = done[StageOmp] > issued[StageComb] && done[StageCfo] > issued[StageComb];
  end

  // COMMANDS AND COUNTS
  for (genvar s = 0; s < NumStages; s++) begin : g_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issued[s]    <= '0;
        done[s]      <= '0;
        cmd_valid[s] <= 1'b0;
        cmd[s]       <= '0;
      end else if (clear_i) begin
        issued[s]    <= '0;
        done[s]      <= '0;
        cmd_valid[s] <= 1'b0;
      end else begin
        if (done_valid[s]) begin
          done[s] <= done[s] + 1'b1;
        end

        // A command once offered stays until taken, even after a stop.
        if (cmd_valid[s]) begin
          if (cmd_ready[s]) begin
            cmd_valid[s] <= 1'b0;
            issued[s]    <= issued[s] + 1'b1;
          end
        end else if (enable_i && issued[s] < nblk && issued[s] == done[s] && may_issue[s]) begin
          cmd_valid[s]     <= 1'b1;
          cmd[s].tag       <= tag_i;
          cmd[s].blk       <= issued[s][15:0];
          cmd[s].slot      <= issued[s][0];
          cmd[s].first     <= (issued[s] == '0);
          cmd[s].last      <= (issued[s] + 1'b1 == nblk);
          cmd[s].chan_mask <= chan_mask_i;
        end
      end
    end
  end

  assign rs_cmd_valid_o   = cmd_valid[StageRs];
  assign cfo_cmd_valid_o  = cmd_valid[StageCfo];
  assign omp_cmd_valid_o  = cmd_valid[StageOmp];
  assign comb_cmd_valid_o = cmd_valid[StageComb];
  assign rs_cmd_o         = cmd[StageRs];
  assign cfo_cmd_o        = cmd[StageCfo];
  assign omp_cmd_o        = cmd[StageOmp];
  assign comb_cmd_o       = cmd[StageComb];

  // STATUS
  logic [NumStages-1:0] stage_idle;

  for (genvar s = 0; s < NumStages; s++) begin : g_idle
    assign stage_idle[s] = !cmd_valid[s] && issued[s] == done[s];
  end

  assign blocks_done_o = done[StageComb][15:0];
  assign finished_o    = (done[StageComb] == nblk);
  assign drained_o     = &stage_idle;
  assign axi_error_o   = |(done_valid & done_error);
  assign rs_advance_o  = rs_done_valid_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar s = 0; s < NumStages; s++) begin : g_stage_checks
    cmd_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      cmd_valid[s] && !cmd_ready[s] |=> cmd_valid[s] && $stable(
        cmd[s]
    ));
    done_only_when_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      done_valid[s] |-> done[s] < issued[s]);
    one_block_at_a_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) issued[s] <= done[s] + 1'b1);
  end

  rs_slot_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    issued[StageRs] <= done[StageCfo] + CountWidth'(2));
  y_slot_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    issued[StageCfo] <= done[StageComb] + CountWidth'(2));
  pilot_slot_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    issued[StageCfo] <= done[StageOmp] + CountWidth'(2));
  h_slot_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    issued[StageOmp] <= done[StageComb] + CountWidth'(2));

  cfo_input_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    cfo_cmd_valid_o |-> done[StageRs] > 17'(cfo_cmd_o.blk));
  omp_input_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    omp_cmd_valid_o |-> done[StageCfo] > 17'(omp_cmd_o.blk));
  comb_input_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    comb_cmd_valid_o |-> done[StageOmp] > 17'(comb_cmd_o.blk)
        && done[StageCfo] > 17'(comb_cmd_o.blk));

  rs_done_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    rs_done_valid_i |-> 17'(rs_done_i.blk) == done[StageRs]);
  cfo_done_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    cfo_done_valid_i |-> 17'(cfo_done_i.blk) == done[StageCfo]);
  omp_done_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    omp_done_valid_i |-> 17'(omp_done_i.blk) == done[StageOmp]);
  comb_done_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    comb_done_valid_i |-> 17'(comb_done_i.blk) == done[StageComb]);
`endif

endmodule
