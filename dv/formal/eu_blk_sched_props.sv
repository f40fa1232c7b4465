// Scratch-slot ownership and block order checks of eu_blk_sched.
module eu_blk_sched_props
  import eu_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               clear_i,
    input logic        [15:0] nblk_i,
    input logic               rs_cmd_valid_o,
    input logic               rs_cmd_ready_i,
    input eu_blk_cmd_t        rs_cmd_o,
    input logic               rs_done_valid_i,
    input logic               cfo_cmd_valid_o,
    input logic               cfo_cmd_ready_i,
    input eu_blk_cmd_t        cfo_cmd_o,
    input logic               cfo_done_valid_i,
    input logic               omp_cmd_valid_o,
    input logic               omp_cmd_ready_i,
    input eu_blk_cmd_t        omp_cmd_o,
    input logic               omp_done_valid_i,
    input logic               comb_cmd_valid_o,
    input logic               comb_cmd_ready_i,
    input eu_blk_cmd_t        comb_cmd_o,
    input logic               comb_done_valid_i
);

  localparam int unsigned NumStages = 4;
  localparam int unsigned Rs = 0;
  localparam int unsigned Cfo = 1;
  localparam int unsigned Omp = 2;
  localparam int unsigned Comb = 3;

  eu_blk_cmd_t [NumStages-1:0]       cmd;
  logic        [NumStages-1:0]       taken;
  logic        [NumStages-1:0]       done_valid;
  logic        [NumStages-1:0]       order_ok;
  logic        [NumStages-1:0][16:0] issued_q;  // commands taken
  logic        [NumStages-1:0][16:0] done_q;  // done pulses seen
  logic        [NumStages-1:0][16:0] blk;

  // SLOT CREDITS
  // Each array has two slots. Its writer holds one from the command it takes until the reader is
  // done with that block, so two minus the blocks in between are left, and an offered command
  // must already have one.
  localparam int unsigned NumArrays = 4;
  localparam int unsigned SlotCount = 2;
  localparam int unsigned ArrayX = 0;
  localparam int unsigned ArrayY = 1;
  localparam int unsigned ArrayPilot = 2;
  localparam int unsigned ArrayH = 3;

  logic [NumStages-1:0] cmd_valid;
  logic signed [18:0] credit[NumArrays];  // unpacked, so each element stays signed
  logic [NumArrays-1:0] credit_floor_ok;
  logic [NumArrays-1:0] credit_ceiling_ok;
  logic [NumArrays-1:0] credit_for_offer_ok;

  function automatic logic signed [18:0] slots_left(input logic [16:0] writer_taken,
                                                    input logic [16:0] reader_done);
    return $signed(19'(SlotCount)) - $signed({2'b00, writer_taken}) + $signed({2'b00, reader_done});
  endfunction

  assign cmd = {comb_cmd_o, omp_cmd_o, cfo_cmd_o, rs_cmd_o};
  assign taken = {
    comb_cmd_valid_o && comb_cmd_ready_i,
    omp_cmd_valid_o && omp_cmd_ready_i,
    cfo_cmd_valid_o && cfo_cmd_ready_i,
    rs_cmd_valid_o && rs_cmd_ready_i
  };
  assign done_valid = {comb_done_valid_i, omp_done_valid_i, cfo_done_valid_i, rs_done_valid_i};
  assign cmd_valid = {comb_cmd_valid_o, omp_cmd_valid_o, cfo_cmd_valid_o, rs_cmd_valid_o};

  // REFERENCE COUNTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      done_q   <= '0;
    end else if (clear_i) begin
      issued_q <= '0;
      done_q   <= '0;
    end else begin
      for (int s = 0; s < NumStages; s++) begin
        issued_q[s] <= issued_q[s] + 17'(taken[s]);
        done_q[s]   <= done_q[s] + 17'(done_valid[s]);
      end
    end
  end

  // Every command names the next block of its stage, in the slot of its parity.
  for (genvar s = 0; s < NumStages; s++) begin : g_order
    assign blk[s] = 17'(cmd[s].blk);
    assign order_ok[s] = !taken[s] || (blk[s] == issued_q[s] && blk[s] < 17'(nblk_i)
        && cmd[s].slot == cmd[s].blk[0] && issued_q[s] == done_q[s]);
  end

  // Writer and reader of each array
  assign credit[ArrayX] = slots_left(issued_q[Rs], done_q[Cfo]);
  assign credit[ArrayY] = slots_left(issued_q[Cfo], done_q[Comb]);
  assign credit[ArrayPilot] = slots_left(issued_q[Cfo], done_q[Omp]);
  assign credit[ArrayH] = slots_left(issued_q[Omp], done_q[Comb]);

  for (genvar a = 0; a < NumArrays; a++) begin : g_credit
    localparam int unsigned Writer = (a == ArrayX) ? Rs : (a == ArrayH) ? Omp : Cfo;
    assign credit_floor_ok[a] = credit[a] >= 19'sd0;
    assign credit_ceiling_ok[a] = credit[a] <= $signed(19'(SlotCount));
    assign credit_for_offer_ok[a] = !cmd_valid[Writer] || credit[a] >= 19'sd1;
  end

  // PROPERTIES
  // A producer may take a slot only while the block two back has left it.
`ifdef FORMAL
  in_order :
  assert property (@(posedge clk_i) !rst_ni || clear_i || order_ok == '1);
  x_slot_free :
  assert property (@(posedge clk_i)
      !rst_ni || clear_i || !taken[Rs] || blk[Rs] < done_q[Cfo] + 17'd2);
  y_slot_free :
  assert property (@(posedge clk_i)
      !rst_ni || clear_i || !taken[Cfo] || blk[Cfo] < done_q[Comb] + 17'd2);
  pilot_slot_free :
  assert property (@(posedge clk_i)
      !rst_ni || clear_i || !taken[Cfo] || blk[Cfo] < done_q[Omp] + 17'd2);
  h_slot_free :
  assert property (@(posedge clk_i)
      !rst_ni || clear_i || !taken[Omp] || blk[Omp] < done_q[Comb] + 17'd2);
  cfo_input_ready :
  assert property (@(posedge clk_i) !rst_ni || clear_i || !taken[Cfo] || blk[Cfo] < done_q[Rs]);
  omp_input_ready :
  assert property (@(posedge clk_i) !rst_ni || clear_i || !taken[Omp] || blk[Omp] < done_q[Cfo]);
  comb_input_ready :
  assert property (@(posedge clk_i)
      !rst_ni || clear_i || !taken[Comb] || (blk[Comb] < done_q[Omp] && blk[Comb] < done_q[Cfo]));
  credit_floor :
  assert property (@(posedge clk_i) !rst_ni || clear_i || credit_floor_ok == '1);
  credit_ceiling :
  assert property (@(posedge clk_i) !rst_ni || clear_i || credit_ceiling_ok == '1);
  credit_for_offer :
  assert property (@(posedge clk_i) !rst_ni || clear_i || credit_for_offer_ok == '1);
`else
  in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) order_ok == '1)
  else $error("eu_blk_sched command out of order, stages %b", ~order_ok);
  x_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      taken[Rs] |-> blk[Rs] < done_q[Cfo] + 17'd2)
  else $error("eu_blk_sched resampler block %0d into an occupied slot", blk[Rs]);
  y_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      taken[Cfo] |-> blk[Cfo] < done_q[Comb] + 17'd2)
  else $error("eu_blk_sched CFO block %0d into an occupied Y slot", blk[Cfo]);
  pilot_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      taken[Cfo] |-> blk[Cfo] < done_q[Omp] + 17'd2)
  else $error("eu_blk_sched CFO block %0d into an occupied pilot slot", blk[Cfo]);
  h_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      taken[Omp] |-> blk[Omp] < done_q[Comb] + 17'd2)
  else $error("eu_blk_sched OMP block %0d into an occupied H slot", blk[Omp]);
  cfo_input_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      taken[Cfo] |-> blk[Cfo] < done_q[Rs])
  else $error("eu_blk_sched CFO block %0d before its resampled input", blk[Cfo]);
  omp_input_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      taken[Omp] |-> blk[Omp] < done_q[Cfo])
  else $error("eu_blk_sched OMP block %0d before its pilots", blk[Omp]);
  comb_input_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      taken[Comb] |-> blk[Comb] < done_q[Omp] && blk[Comb] < done_q[Cfo])
  else $error("eu_blk_sched combiner block %0d before its inputs", blk[Comb]);
  credit_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) credit_floor_ok == '1)
  else $error("eu_blk_sched slot credit below zero, arrays %b", ~credit_floor_ok);
  credit_ceiling :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) credit_ceiling_ok == '1)
  else $error("eu_blk_sched slot credit above %0d, arrays %b", SlotCount, ~credit_ceiling_ok);
  credit_for_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) credit_for_offer_ok == '1)
  else $error("eu_blk_sched command offered with no free slot, arrays %b", ~credit_for_offer_ok);
`endif

endmodule
