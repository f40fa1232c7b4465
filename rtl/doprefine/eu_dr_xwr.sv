// Scratch writer of the reference spectrum, four samples a beat in bursts of whole beats.
module eu_dr_xwr
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg       = EuCfgDefault,
    parameter type     mem_req_t = eu_mem_req_t,
    parameter type     mem_rsp_t = eu_mem_rsp_t
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            start_i,
    input  logic            stop_i,
    input  addr_t           base_i,
    input  logic     [11:0] beats_i,         // Nf / 4, stable from start_i on
    // samples in order
    input  logic            sample_valid_i,
    output logic            sample_ready_o,
    input  logic     [31:0] sample_i,
    // memory
    output mem_req_t        wr_req_o,
    // Only the write channels of the port are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rsp_t        wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            written_o,       // every beat has its B response
    output logic            idle_o,
    output logic            error_o
);

  localparam int unsigned Depth = 2 * MaxBurst;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [11:0] beat_t;

  // PACKING
  logic   [95:0] pack_q;
  logic   [ 1:0] lane_q;
  logic          sample_take;
  logic          beat_push;
  logic          fifo_full;
  logic          fifo_empty;
  logic          fifo_pop;
  data_t         fifo_head;
  count_t        fifo_count;

  assign sample_ready_o = stop_i || !fifo_full;
  assign sample_take    = sample_valid_i && sample_ready_o && !stop_i;
  assign beat_push      = sample_take && (lane_q == 2'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
      pack_q <= '0;
    end else if (start_i) begin
      lane_q <= '0;
    end else if (sample_take) begin
      lane_q <= lane_q + 1'b1;
      pack_q <= {sample_i, pack_q[95:32]};
    end
  end

  // Beats left without a burst after a stop stay queued until the next start flushes them.
  // The queue holds exactly 4,096 bits, which the FIFO would keep in flops by its own rule, so
  // it is given the RAM here.
  eu_fifo #(
      .Width (DataWidth),
      .Depth (Depth),
      .UseRam(1'b1)
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(start_i),
      .push_i (beat_push),
      .data_i ({sample_i, pack_q}),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (fifo_head),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  // BURSTS
  logic         aw_valid_q;
  addr_t        aw_addr_q;
  logic   [3:0] aw_len_q;
  logic         aw_take;
  beat_t        issued_q;  // beats covered by accepted or offered bursts
  count_t       owed_q;  // W beats of accepted bursts still to send
  beat_t        sent_q;
  logic   [8:0] bursts_q;  // accepted bursts
  logic   [8:0] answered_q;  // B responses
  beat_t        remaining;
  logic   [4:0] next_beats;
  logic         w_take;
  count_t       owed_next;
  beat_t        sent_next;
  logic         w_valid_q;
  logic         w_last_q;

  assign remaining = beats_i - issued_q;
  assign next_beats = (remaining > beat_t'(MaxBurst)) ? 5'(MaxBurst) : 5'(remaining);
  assign aw_take = aw_valid_q && wr_rsp_i.aw_ready;
  assign w_take = w_valid_q && wr_rsp_i.w_ready;
  assign owed_next = owed_q + (aw_take ? count_t'(aw_len_q) + 1'b1 : '0) - count_t'(w_take);
  assign sent_next = start_i ? '0 : sent_q + beat_t'(w_take);

  // W VALID AND LAST
  // Both come from flops and are set from the next owed and sent counts. Bursts start on
  // 16-beat boundaries of a 256-byte aligned array, so the last beat of a burst is the one
  // before such a boundary or the last beat of the array.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
    end else begin
      w_valid_q <= start_i ? owed_q != '0 : owed_next != '0;
      w_last_q  <= (sent_next[3:0] == 4'hf) || (sent_next + 1'b1 == beats_i);
    end
  end
  assign fifo_pop = w_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
      issued_q   <= '0;
      owed_q     <= '0;
      sent_q     <= '0;
      bursts_q   <= '0;
      answered_q <= '0;
      error_o    <= 1'b0;
    end else if (start_i) begin
      issued_q   <= '0;
      sent_q     <= '0;
      bursts_q   <= '0;
      answered_q <= '0;
      error_o    <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_valid_q <= 1'b0;
      end else if (!aw_valid_q && !stop_i && remaining != '0
                   && 32'(fifo_count) >= 32'(owed_q) + 32'(next_beats)
                   && 32'(bursts_q - answered_q) < Cfg.MemOutstanding) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= base_i + (addr_t'(issued_q) << 4);
        aw_len_q   <= 4'(next_beats - 5'd1);
        issued_q   <= issued_q + beat_t'(next_beats);
      end
      owed_q <= owed_next;
      if (w_take) begin
        sent_q <= sent_q + 1'b1;
      end
      if (aw_take) begin
        bursts_q <= bursts_q + 1'b1;
      end
      if (wr_rsp_i.b_valid) begin
        answered_q <= answered_q + 1'b1;
        if (wr_rsp_i.b_resp[1]) begin
          error_o <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    wr_req_o          = '0;
    wr_req_o.aw_valid = aw_valid_q;
    wr_req_o.aw_addr  = aw_addr_q;
    wr_req_o.aw_len   = aw_len_q;
    wr_req_o.w_valid  = w_valid_q;
    wr_req_o.w_data   = fifo_head;
    wr_req_o.w_strb   = '1;
    wr_req_o.w_last   = w_last_q;
    wr_req_o.b_ready  = 1'b1;
  end

  assign written_o = (issued_q == beats_i) && !aw_valid_q && (owed_q == '0)
                     && (answered_q == bursts_q);
  assign idle_o = !aw_valid_q && (owed_q == '0) && (answered_q == bursts_q);

  // ASSERTIONS
  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_q && !wr_rsp_i.aw_ready |=> aw_valid_q && $stable(
      aw_addr_q
  ) && $stable(
      aw_len_q
  ))
  else $error("eu_dr_xwr withdrew or changed a write burst");
  beats_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_q |-> 32'(fifo_count) >= 32'(owed_q) + 32'(aw_len_q) + 1)
  else $error("eu_dr_xwr write burst offered before its beats are buffered");
  w_from_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q != '0 |-> !fifo_empty)
  else $error("eu_dr_xwr W beat owed with an empty queue");
  w_valid_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_q == (owed_q != '0))
  else $error("eu_dr_xwr W valid flop differs from the owed count");
  w_last_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_q |-> w_last_q == ((sent_q[3:0] == 4'hf) || (sent_q + 1'b1 == beats_i)))
  else $error("eu_dr_xwr W last flop differs from the beat count");
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(beat_push && fifo_full))
  else $error("eu_dr_xwr beat queue overflow");
  burst_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(bursts_q - answered_q) <= Cfg.MemOutstanding)
  else $error("eu_dr_xwr more write bursts in flight than the port allows");
  no_stray_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(wr_rsp_i.b_valid && answered_q == bursts_q))
  else $error("eu_dr_xwr B response without an outstanding burst");

endmodule
