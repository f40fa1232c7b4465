// Scratch writer of the CFO stage: spectrum, pilot array and info words.
module eu_cfo_writer #(
    parameter eu_pkg::eu_cfg_t Cfg = eu_pkg::EuCfgDefault,
    parameter type mem_req_t = eu_pkg::eu_mem_req_t,
    parameter type mem_rsp_t = eu_pkg::eu_mem_rsp_t
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  eu_pkg::eu_mode_t                                  mode_i,
    input  eu_pkg::addr_t                                     scratch_base_i,
    input  logic                                              slot_i,
    input  eu_pkg::addr_t        [         eu_pkg::NumCh-1:0] y_base_i,
    input  eu_pkg::addr_t        [         eu_pkg::NumCh-1:0] pilot_base_i,
    input  logic                                              drain_i,
    input  logic                                              flush_i,
    input  logic                                              y_valid_i,
    input  eu_pkg::cplx16_t                                   y_i,
    input  logic                 [                       2:0] y_ch_i,
    input  logic                                              pilot_valid_i,
    input  eu_pkg::cplx16_t                                   pilot_i,
    input  logic                 [eu_cfo_pkg::IndexWidth-1:0] pilot_index_i,
    input  logic                                              pilot_last_i,    // last of a run
    input  logic                 [                       2:0] pilot_ch_i,
    input  logic                                              info_valid_i,
    output logic                                              info_ready_o,
    input  logic                 [                       2:0] info_ch_i,
    input  eu_pkg::eu_info_cfo_t                              info_i,
    output logic                                              room_o,
    output mem_req_t                                          wr_req_o,
    input  mem_rsp_t                                          wr_rsp_i,
    output logic                                              wr_error_o,
    output logic                                              quiet_o,
    output logic                                              idle_o
);

  import eu_pkg::*;
  import eu_cfo_pkg::IndexWidth;

  localparam int unsigned YDepth = 32;
  localparam int unsigned PilotDepth = 24;
  localparam int unsigned DescDepth = 4;
  localparam int unsigned PDescDepth = 8;
  localparam int unsigned HoldDepth = 2;
  localparam int unsigned MaxWrites = 4;

  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    addr_t      addr;
    logic [3:0] len;
  } burst_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
  } beat_t;

  typedef struct packed {
    addr_t addr;
    data_t data;
  } info_t;

  typedef struct packed {
    beat_t  beat;
    logic   burst_end;
    burst_t burst;
  } held_t;

  index_t points;
  assign points = index_t'(1) << mode_i.n_log2;

  // SPECTRUM PACKER
  data_t        y_word_q;
  logic   [1:0] y_lane_q;
  logic   [3:0] y_beat_q;
  index_t       y_index_q;
  index_t       y_burst_start_q;
  addr_t        y_base_q;
  addr_t        y_base;
  logic         y_beat_push;
  logic         y_burst_push;
  data_t        y_word;
  logic   [5:0] y_count;
  logic         y_empty;
  logic         y_pop;
  data_t        y_head;
  logic         y_desc_full;
  logic         y_desc_empty;
  logic         y_desc_pop;
  burst_t       y_desc_head;
  burst_t       y_burst;

  assign y_base       = (y_index_q == '0) ? y_base_i[y_ch_i] : y_base_q;
  // Scratch words hold I in the low half, the reverse of cplx16_t.
  assign y_word       = {y_i.im, y_i.re, y_word_q[127:32]};
  assign y_beat_push  = y_valid_i && (y_lane_q == 2'd3);
  assign y_burst_push = y_beat_push && (y_beat_q == 4'd15);
  assign y_burst.addr = y_base + addr_t'({y_burst_start_q, 2'b00});
  assign y_burst.len  = 4'd15;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_lane_q        <= '0;
      y_beat_q        <= '0;
      y_index_q       <= '0;
      y_burst_start_q <= '0;
      y_base_q        <= '0;
    end else if (flush_i) begin
      // An abort can cut a channel short, so the next block's first burst must not start where
      // the cut burst did.
      y_lane_q        <= '0;
      y_beat_q        <= '0;
      y_index_q       <= '0;
      y_burst_start_q <= '0;
    end else if (y_valid_i) begin
      y_base_q  <= y_base;
      y_lane_q  <= y_lane_q + 1'b1;
      y_index_q <= (y_index_q == points - 1) ? '0 : y_index_q + 1'b1;
      if (y_beat_push) begin
        y_beat_q <= y_beat_q + 1'b1;
      end
      if (y_burst_push) begin
        y_burst_start_q <= (y_index_q == points - 1) ? '0 : y_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (y_valid_i) begin
      y_word_q <= y_word;
    end
  end

  eu_fifo #(
      .Width($bits(burst_t)),
      .Depth(DescDepth)
  ) u_y_desc_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (y_burst_push),
      .data_i (y_burst),
      .full_o (y_desc_full),
      .pop_i  (y_desc_pop),
      .data_o (y_desc_head),
      .empty_o(y_desc_empty),
      .count_o()
  );

  // PILOT PACKER
  // Entries are placed by their pilot index, because the comb arrives as two
  // runs that each start at their own entry. A run ends its beat and burst, so
  // the edge beats of a run carry only its own lanes in the strobe, and bursts
  // also end at every 256-byte chunk of the array.
  data_t        p_word_q;
  strb_t        p_strb_q;
  logic         p_open_q;
  logic   [3:0] p_burst_beats_q;
  addr_t        p_burst_addr_q;
  logic   [1:0] p_lane;
  addr_t        p_beat_addr;
  logic         p_beat_push;
  logic         p_burst_push;
  beat_t        p_beat;
  logic   [5:0] p_count;
  logic         p_empty;
  logic         p_pop;
  beat_t        p_head;
  logic   [3:0] p_desc_count;
  held_t        p_held;
  held_t        p_release;
  logic         p_hold_empty;
  logic         p_hold_full;
  logic         p_hold_pop;
  logic   [1:0] p_hold_count;
  logic         p_desc_empty;
  logic         p_desc_pop;
  burst_t       p_desc_head;
  burst_t       p_burst;

  assign p_lane       = pilot_index_i[1:0];
  assign p_beat_addr  = pilot_base_i[pilot_ch_i] + addr_t'({pilot_index_i[IndexWidth-1:2], 4'd0});
  assign p_beat_push  = pilot_valid_i && ((p_lane == 2'd3) || pilot_last_i);
  assign p_burst_push = p_beat_push && ((pilot_index_i[5:2] == 4'hf) || pilot_last_i);
  assign p_beat.strb  = (p_open_q ? p_strb_q : '0) | (strb_t'(4'hf) << {p_lane, 2'b00});
  assign p_burst.addr = (p_burst_beats_q == '0) ? p_beat_addr : p_burst_addr_q;
  assign p_burst.len  = p_burst_beats_q;

  always_comb begin
    p_beat.data = p_word_q;
    p_beat.data[32*p_lane+:32] = {pilot_i.im, pilot_i.re};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_open_q        <= 1'b0;
      p_strb_q        <= '0;
      p_burst_beats_q <= '0;
      p_burst_addr_q  <= '0;
    end else if (flush_i) begin
      p_open_q        <= 1'b0;
      p_burst_beats_q <= '0;
    end else if (pilot_valid_i) begin
      p_open_q <= !p_beat_push;
      p_strb_q <= p_beat.strb;
      if (p_beat_push) begin
        p_burst_beats_q <= p_burst_push ? '0 : p_burst_beats_q + 1'b1;
        p_burst_addr_q  <= p_burst.addr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pilot_valid_i) begin
      p_word_q <= p_beat.data;
    end
  end

  // Pilot beats wait here while a spectrum beat takes the buffer's write port. A burst is
  // described only once its last beat is in the buffer.
  assign p_held.beat      = p_beat;
  assign p_held.burst_end = p_burst_push;
  assign p_held.burst     = p_burst;
  assign p_hold_pop       = !p_hold_empty && !y_beat_push;

  eu_fifo #(
      .Width($bits(held_t)),
      .Depth(HoldDepth)
  ) u_p_hold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (p_beat_push),
      .data_i (p_held),
      .full_o (p_hold_full),
      .pop_i  (p_hold_pop),
      .data_o (p_release),
      .empty_o(p_hold_empty),
      .count_o(p_hold_count)
  );

  // BEAT BUFFER
  // The spectrum and pilot beats share one RAM, and the strobes of the pilot beats stay in flops.
  // The read port goes first to the queue whose burst is streaming or next in line.
  logic [1:0][DataWidth-1:0] buf_head;
  logic [1:0]                buf_empty;
  logic [1:0][          5:0] buf_count;
  logic                      buf_prio;
  logic                      p_strb_empty;

  eu_cfo_wbuf #(
      .Width(DataWidth),
      .Depth(YDepth)
  ) u_wbuf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i ({p_hold_pop, y_beat_push}),
      .data_i (y_beat_push ? y_word : p_release.beat.data),
      .pop_i  ({p_pop, y_pop}),
      .prio_i (buf_prio),
      .data_o (buf_head),
      .empty_o(buf_empty),
      .count_o(buf_count)
  );

  eu_fifo #(
      .Width($bits(strb_t)),
      .Depth(PilotDepth)
  ) u_p_strb_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (p_hold_pop),
      .data_i (p_release.beat.strb),
      .full_o (),
      .pop_i  (p_pop),
      .data_o (p_head.strb),
      .empty_o(p_strb_empty),
      .count_o()
  );

  assign y_head      = buf_head[0];
  assign y_empty     = buf_empty[0];
  assign y_count     = buf_count[0];
  assign p_head.data = buf_head[1];
  assign p_empty     = buf_empty[1];
  assign p_count     = buf_count[1] + 6'(p_hold_count);

  eu_fifo #(
      .Width($bits(burst_t)),
      .Depth(PDescDepth)
  ) u_p_desc_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (p_hold_pop && p_release.burst_end),
      .data_i (p_release.burst),
      .full_o (),
      .pop_i  (p_desc_pop),
      .data_o (p_desc_head),
      .empty_o(p_desc_empty),
      .count_o(p_desc_count)
  );

  // Up to three pilots and six Y samples are still on their way when room falls, because the
  // map lookup holds every bin for two cycles. Near a run end each pilot can close a beat and
  // a burst.
  assign room_o = (32'(y_count) < YDepth - 3) && (32'(p_count) < PilotDepth - 3)
                  && !y_desc_full
                  && (32'(p_desc_count) + 32'(p_hold_count) < PDescDepth - 3);

  // INFO WORDS
  info_t info_entry;
  logic  info_full;
  logic  info_empty;
  logic  info_pop;
  info_t info_head;

  assign info_entry.addr = scratch_base_i + addr_t'({slot_i, 1'b0, info_ch_i, 4'd0});
  assign info_entry.data = info_i;
  assign info_ready_o    = !info_full;

  eu_fifo #(
      .Width($bits(info_t)),
      .Depth(2)
  ) u_info_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (info_valid_i && !info_full),
      .data_i (info_entry),
      .full_o (info_full),
      .pop_i  (info_pop),
      .data_o (info_head),
      .empty_o(info_empty),
      .count_o()
  );

  // BURST ENGINE
  // One burst at a time, its beats starting in the cycle after the AW.
  typedef enum logic [1:0] {
    SrcY,
    SrcPilot,
    SrcInfo
  } src_e;

  logic       aw_pending_q;
  src_e       aw_src_q;
  logic       streaming_q;
  src_e       w_src_q;
  logic [3:0] w_left_q;
  logic [2:0] outstanding_q;
  logic       aw_fire;
  logic       w_fire;
  logic       can_start;

  assign can_start = !aw_pending_q && !streaming_q && !drain_i && !flush_i
                     && (32'(outstanding_q) < MaxWrites);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_pending_q <= 1'b0;
      aw_src_q     <= SrcY;
      streaming_q  <= 1'b0;
      w_src_q      <= SrcY;
      w_left_q     <= '0;
    end else begin
      if (can_start) begin
        if (!y_desc_empty) begin
          aw_pending_q <= 1'b1;
          aw_src_q     <= SrcY;
        end else if (!p_desc_empty) begin
          aw_pending_q <= 1'b1;
          aw_src_q     <= SrcPilot;
        end else if (!info_empty) begin
          aw_pending_q <= 1'b1;
          aw_src_q     <= SrcInfo;
        end
      end
      if (aw_fire) begin
        aw_pending_q <= 1'b0;
        streaming_q  <= 1'b1;
        w_src_q      <= aw_src_q;
        w_left_q     <= wr_req_o.aw_len;
      end
      if (w_fire) begin
        w_left_q <= w_left_q - 1'b1;
        if (w_left_q == '0) begin
          streaming_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    wr_req_o          = '0;
    wr_req_o.aw_valid = aw_pending_q;
    unique case (aw_src_q)
      SrcY: begin
        wr_req_o.aw_addr = y_desc_head.addr;
        wr_req_o.aw_len  = y_desc_head.len;
      end
      SrcPilot: begin
        wr_req_o.aw_addr = p_desc_head.addr;
        wr_req_o.aw_len  = p_desc_head.len;
      end
      default: begin
        wr_req_o.aw_addr = info_head.addr;
        wr_req_o.aw_len  = '0;
      end
    endcase
    wr_req_o.w_valid = streaming_q;
    wr_req_o.w_last  = (w_left_q == '0);
    unique case (w_src_q)
      SrcY: begin
        wr_req_o.w_data = y_head;
        wr_req_o.w_strb = '1;
      end
      SrcPilot: begin
        wr_req_o.w_data = p_head.data;
        wr_req_o.w_strb = p_head.strb;
      end
      default: begin
        wr_req_o.w_data = info_head.data;
        wr_req_o.w_strb = '1;
      end
    endcase
    wr_req_o.b_ready = 1'b1;
    wr_req_o.r_ready = 1'b1;
  end

  assign aw_fire    = wr_req_o.aw_valid && wr_rsp_i.aw_ready;
  assign w_fire     = wr_req_o.w_valid && wr_rsp_i.w_ready;
  assign y_desc_pop = aw_fire && (aw_src_q == SrcY);
  assign p_desc_pop = aw_fire && (aw_src_q == SrcPilot);
  assign y_pop      = w_fire && (w_src_q == SrcY);
  assign p_pop      = w_fire && (w_src_q == SrcPilot);
  assign info_pop   = w_fire && (w_src_q == SrcInfo);

  always_comb begin
    if (streaming_q) begin
      buf_prio = (w_src_q == SrcPilot);
    end else if (aw_pending_q) begin
      buf_prio = (aw_src_q == SrcPilot);
    end else begin
      buf_prio = y_desc_empty && !p_desc_empty;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 3'(aw_fire) - 3'(wr_rsp_i.b_valid);
    end
  end

  assign wr_error_o = wr_rsp_i.b_valid && (wr_rsp_i.b_resp != 2'b00);
  assign quiet_o = (outstanding_q == '0) && !aw_pending_q && !streaming_q;
  assign idle_o     = quiet_o && y_desc_empty && p_desc_empty && info_empty && (y_count == '0)
                      && (p_count == '0);

  // ASSERTIONS
  a_y_beats_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(streaming_q && w_src_q == SrcY && y_empty))
  else $error("eu_cfo_writer: spectrum burst started without its beats");

  a_pilot_beats_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(streaming_q && w_src_q == SrcPilot && p_empty))
  else $error("eu_cfo_writer: pilot burst started without its beats");

  a_y_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(y_beat_push && 32'(y_count) >= YDepth))
  else $error("eu_cfo_writer: spectrum FIFO overflow");

  a_pilot_desc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(p_burst_push && 32'(p_desc_count) >= PDescDepth))
  else $error("eu_cfo_writer: pilot burst FIFO overflow");

  a_pilot_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pilot_valid_i && p_open_q && p_lane == 2'd0))
  else $error("eu_cfo_writer: pilot beat left open across a beat boundary");

  a_pilot_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(p_beat_push && 32'(p_count) >= PilotDepth))
  else $error("eu_cfo_writer: pilot FIFO overflow");

  a_pilot_hold_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(p_beat_push && p_hold_full))
  else $error("eu_cfo_writer: pilot beat held while the hold is full");

  a_pilot_strobes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(!p_empty && p_strb_empty))
  else $error("eu_cfo_writer: pilot strobes and beats out of step");

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wr_rsp_i.b_valid && outstanding_q == '0))
  else $error("eu_cfo_writer: B response with no write outstanding");

endmodule
