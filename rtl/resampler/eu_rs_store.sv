// Burst buffer and scratch writer for the resampled channels.
module eu_rs_store
  import eu_pkg::*;
#(
    parameter  eu_cfg_t     Cfg       = EuCfgDefault,
    parameter  type         mem_req_t = eu_mem_req_t,
    parameter  type         mem_rsp_t = eu_mem_rsp_t,
    localparam int unsigned Lanes     = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic                 stop_i,
    input  logic                 clear_i,       // command accepted, drop the last error
    input  addr_t                array_base_i,  // channel 0 of the slot
    input  logic     [     31:0] stride_i,      // bytes between channels
    input  ch_mask_t             chan_mask_i,
    output logic                 room_o,
    input  logic                 take_i,
    input  logic                 res_valid_i,
    input  logic                 res_half_i,
    input  logic                 res_final_i,
    input  cplx16_t  [Lanes-1:0] res_data_i,
    output mem_req_t             wr_req_o,
    input  mem_rsp_t             wr_rsp_i,
    output logic                 idle_o,
    output logic                 error_o
);

  // SIZES
  localparam int unsigned Sets = 2;
  localparam int unsigned BeatsPerBurst = MaxBurst;
  localparam int unsigned OutputsPerGroup = Lanes * BeatsPerBurst;
  localparam int unsigned BufDepth = Sets * NumCh * BeatsPerBurst;
  localparam int unsigned BufAddrWidth = $clog2(BufDepth);
  localparam int unsigned CreditWidth = $clog2(Sets * OutputsPerGroup + 1);
  localparam int unsigned OutstandingWidth = $clog2(Cfg.MemOutstanding + 1);
  localparam int unsigned WordDepth = 4;

  typedef struct packed {
    logic       set;
    logic [7:0] group;
    logic [4:0] beats;
    logic [6:0] outputs;
    logic [2:0] tail;     // samples in the last beat, 1 to 4
  } group_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } word_t;

  // QUAD STAGING
  // Four outputs of every channel gather here, then move to the drain register and
  // go into the buffer one channel per cycle. Full quads are at least eight cycles
  // apart, but the short last quad of a block can close while the one before it still
  // drains, so its copy waits in the staging register for the drain to end.
  typedef struct packed {
    logic [3:0] beat;
    logic       close;  // last quad of its group
    group_t     group;
  } quad_info_t;

  data_t      [       NumCh-1:0] stage_q;
  data_t      [       NumCh-1:0] drain_q;
  logic       [             1:0] quad_q;
  logic       [            13:0] stored_q;  // index of the next output to stage
  logic                          draining_q;
  logic       [             2:0] drain_chan_q;
  quad_info_t                    drain_info_q;
  logic                          defer_q;
  quad_info_t                    defer_info_q;
  quad_info_t                    quad_info;
  logic                          quad_full;
  logic                          drain_free;
  logic                          copy_now;
  logic                          copy_late;
  logic                          buf_we;
  logic       [BufAddrWidth-1:0] buf_waddr;
  logic                          group_push;
  logic                          group_full;

  // STOP
  // A stop is held until the next start, so no burst opens after it whatever stop_i does.
  logic                          stopped_q;
  logic                          halt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else if (start_i) begin
      stopped_q <= 1'b0;
    end else if (stop_i) begin
      stopped_q <= 1'b1;
    end
  end

  assign halt       = stop_i || stopped_q;

  assign quad_full  = res_valid_i && res_half_i && (quad_q == 2'd3 || res_final_i);
  assign drain_free = !draining_q || drain_chan_q == 3'd7;
  assign copy_now   = quad_full && drain_free;
  assign copy_late  = defer_q && drain_free;

  always_comb begin
    quad_info.beat          = stored_q[5:2];
    quad_info.close         = stored_q[5:2] == 4'd15 || res_final_i;
    quad_info.group.set     = stored_q[6];
    quad_info.group.group   = stored_q[13:6];
    quad_info.group.beats   = 5'(stored_q[5:2]) + 5'd1;
    quad_info.group.outputs = 7'(stored_q[5:0]) + 7'd1;
    quad_info.group.tail    = 3'(quad_q) + 3'd1;
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_i) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        stage_q[4*res_half_i+lane][32*quad_q+:32] <= {res_data_i[lane].im, res_data_i[lane].re};
      end
    end
    if (copy_now) begin
      for (int chan = 0; chan < NumCh; chan++) begin
        drain_q[chan] <= stage_q[chan];
        if (chan >= Lanes) begin
          drain_q[chan][32*quad_q+:32] <= {res_data_i[chan-Lanes].im, res_data_i[chan-Lanes].re};
        end
      end
    end else if (copy_late) begin
      drain_q <= stage_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_q       <= '0;
      stored_q     <= '0;
      draining_q   <= 1'b0;
      drain_chan_q <= '0;
      drain_info_q <= '0;
      defer_q      <= 1'b0;
      defer_info_q <= '0;
    end else if (start_i) begin
      quad_q     <= '0;
      stored_q   <= '0;
      draining_q <= 1'b0;
      defer_q    <= 1'b0;
    end else begin
      if (res_valid_i && res_half_i) begin
        quad_q   <= quad_q + 1'b1;
        stored_q <= stored_q + 1'b1;
      end
      if (quad_full && !drain_free) begin
        defer_q      <= 1'b1;
        defer_info_q <= quad_info;
      end
      if (copy_now || copy_late) begin
        draining_q   <= 1'b1;
        drain_chan_q <= '0;
        drain_info_q <= copy_now ? quad_info : defer_info_q;
        defer_q      <= 1'b0;
      end else if (draining_q) begin
        drain_chan_q <= drain_chan_q + 1'b1;
        if (drain_chan_q == 3'd7) begin
          draining_q <= 1'b0;
        end
      end
    end
  end

  assign buf_we     = draining_q;
  assign buf_waddr  = {drain_info_q.group.set, drain_chan_q, drain_info_q.beat};
  assign group_push = draining_q && drain_chan_q == 3'd7 && drain_info_q.close && !halt;

  // BURST BUFFER
  logic                     buf_re;
  logic  [BufAddrWidth-1:0] buf_raddr;
  data_t                    buf_rdata;

  eu_ram_1r1w #(
      .Depth(BufDepth),
      .Width(DataWidth)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (buf_we),
      .waddr_i(buf_waddr),
      .wdata_i(drain_q[drain_chan_q]),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata)
  );

  // CLOSED GROUPS
  // The writer copies the head as it opens a group, and a stop flushes the queue. Only an idle
  // writer looks at the head, and only while no stop is held.
  group_t group_head;
  group_t group_q;  // group the writer holds
  logic   group_empty;
  logic   group_pop;

  eu_fifo #(
      .Width($bits(group_t)),
      .Depth(Sets)
  ) u_groups (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(start_i || halt),
      .push_i (group_push),
      .data_i (drain_info_q.group),
      .full_o (group_full),
      .pop_i  (group_pop),
      .data_o (group_head),
      .empty_o(group_empty),
      .count_o()
  );

  // CREDITS
  // One credit is one output's place in the buffer, so the filter never starts an
  // output that the buffer could not take.
  logic [CreditWidth-1:0] credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (start_i) begin
      credit_q <= CreditWidth'(Sets * OutputsPerGroup);
    end else begin
      credit_q <= credit_q - CreditWidth'(take_i)
                + (group_pop ? CreditWidth'(group_q.outputs) : '0);
    end
  end

  assign room_o = credit_q != '0;

  // BURST WRITER
  typedef enum logic [1:0] {
    WrIdle,
    WrChannel,
    WrFeed
  } wr_state_e;

  wr_state_e                           wr_state_q;
  logic      [                    3:0] chan_q;
  addr_t                               chan_base_q;
  logic      [                    4:0] issued_q;  // beats read from the buffer
  logic      [                    4:0] pushed_q;  // beats in the word FIFO
  logic                                read_pending_q;
  logic                                read_last_q;
  logic      [                    2:0] read_tail_q;
  logic                                aw_valid_q;
  logic                                aw_sent_q;
  addr_t                               aw_addr_q;
  logic      [                    3:0] aw_len_q;
  logic      [   OutstandingWidth-1:0] b_owed_q;
  logic      [   OutstandingWidth-1:0] released_q;  // raised bursts with words still queued
  logic                                aw_raise;
  logic                                aw_open;  // AW raised or taken for the burst in feed
  logic                                abandon;
  logic                                aw_fire;
  logic                                b_fire;
  logic      [$clog2(WordDepth+1)-1:0] word_count;
  logic                                word_full;
  logic                                word_empty;
  logic                                word_pop;
  logic                                word_to_w;
  logic                                word_drop;
  word_t                               word_in;
  word_t                               word_head;
  logic                                w_valid;
  logic                                w_ready;
  word_t                               w_word;
  logic      [                    4:0] aw_threshold;
  logic                                burst_done;

  assign aw_fire = aw_valid_q && wr_rsp_i.aw_ready;
  assign b_fire = wr_rsp_i.b_valid;
  assign aw_open = aw_valid_q || aw_sent_q;
  assign abandon = wr_state_q == WrFeed && halt && !aw_open;
  assign aw_threshold = (group_q.beats < 5'd2) ? group_q.beats : 5'd2;
  assign aw_raise     = wr_state_q == WrFeed && !halt && !aw_open && pushed_q >= aw_threshold
                        && b_owed_q < OutstandingWidth'(Cfg.MemOutstanding);
  assign buf_re       = wr_state_q == WrFeed && !abandon && issued_q < group_q.beats
                        && 32'(word_count) + 32'(read_pending_q) < WordDepth;
  assign buf_raddr = {group_q.set, chan_q[2:0], issued_q[3:0]};
  assign burst_done = wr_state_q == WrFeed && pushed_q == group_q.beats && (aw_sent_q || aw_fire);
  assign group_pop = wr_state_q == WrChannel && chan_q == 4'd8 && !halt;

  // A stop drops the burst in feed while its AW is still down, because no beat of it can have
  // left. A raised AW must be taken, so that burst is read and sent to its end.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q     <= WrIdle;
      group_q        <= '0;
      chan_q         <= '0;
      chan_base_q    <= '0;
      issued_q       <= '0;
      pushed_q       <= '0;
      read_pending_q <= 1'b0;
      read_last_q    <= 1'b0;
      read_tail_q    <= '0;
      aw_valid_q     <= 1'b0;
      aw_sent_q      <= 1'b0;
      aw_addr_q      <= '0;
      aw_len_q       <= '0;
    end else begin
      read_pending_q <= buf_re;
      read_last_q    <= issued_q == group_q.beats - 5'd1;
      read_tail_q    <= group_q.tail;
      if (read_pending_q) begin
        pushed_q <= pushed_q + 1'b1;
      end

      case (wr_state_q)
        WrIdle: begin
          if (!group_empty && !halt) begin
            group_q     <= group_head;
            chan_q      <= '0;
            chan_base_q <= array_base_i + (addr_t'(group_head.group) << 8);
            wr_state_q  <= WrChannel;
          end
        end

        WrChannel: begin
          if (chan_q == 4'd8 || halt) begin
            wr_state_q <= WrIdle;
          end else if (chan_mask_i[chan_q[2:0]]) begin
            issued_q   <= '0;
            pushed_q   <= '0;
            aw_sent_q  <= 1'b0;
            aw_addr_q  <= chan_base_q;
            wr_state_q <= WrFeed;
          end else begin
            chan_q      <= chan_q + 1'b1;
            chan_base_q <= chan_base_q + addr_t'(stride_i);
          end
        end

        default: begin
          if (buf_re) begin
            issued_q <= issued_q + 1'b1;
          end
          if (aw_raise) begin
            aw_valid_q <= 1'b1;
            aw_len_q   <= 4'(group_q.beats - 5'd1);
          end
          if (aw_fire) begin
            aw_valid_q <= 1'b0;
            aw_sent_q  <= 1'b1;
          end
          if (abandon) begin
            wr_state_q <= WrIdle;
          end else if (burst_done) begin
            chan_q      <= chan_q + 1'b1;
            chan_base_q <= chan_base_q + addr_t'(stride_i);
            wr_state_q  <= WrChannel;
          end
        end
      endcase
    end
  end

  // WORD FIFO
  // The first beats wait here before AW goes out, so W never gaps once the burst is taken.
  always_comb begin
    word_in.data = buf_rdata;
    word_in.last = read_last_q;
    word_in.strb = '1;
    if (read_last_q) begin
      word_in.strb = strb_t'((32'd1 << (4 * 32'(read_tail_q))) - 32'd1);
    end
  end

  eu_fifo #(
      .Width($bits(word_t)),
      .Depth(WordDepth)
  ) u_words (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (read_pending_q),
      .data_i (word_in),
      .full_o (word_full),
      .pop_i  (word_pop),
      .data_o (word_head),
      .empty_o(word_empty),
      .count_o(word_count)
  );

  // Words pass to W only once their burst's AW is up, so a burst that a stop drops never shows
  // a beat on W. Its words sit behind every raised burst's and are popped and dropped there.
  assign word_to_w = !word_empty && released_q != '0;
  assign word_drop = !word_empty && released_q == '0 && halt;
  assign word_pop  = (word_to_w && w_ready) || word_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
    end else begin
      released_q <= released_q + OutstandingWidth'(aw_raise)
                  - OutstandingWidth'(word_to_w && w_ready && word_head.last);
    end
  end

  // W OUTPUT REGISTER
  eu_skid #(
      .data_t(word_t)
  ) u_w_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(word_to_w),
      .ready_o(w_ready),
      .data_i (word_head),
      .valid_o(w_valid),
      .ready_i(wr_rsp_i.w_ready),
      .data_o (w_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_owed_q <= '0;
      error_o  <= 1'b0;
    end else begin
      if (aw_fire && !b_fire) begin
        b_owed_q <= b_owed_q + 1'b1;
      end else if (b_fire && !aw_fire) begin
        b_owed_q <= b_owed_q - 1'b1;
      end
      if (clear_i) begin
        error_o <= 1'b0;
      end else if (b_fire && wr_rsp_i.b_resp != AxiRespOkay) begin
        error_o <= 1'b1;
      end
    end
  end

  always_comb begin
    wr_req_o          = '0;
    wr_req_o.aw_valid = aw_valid_q;
    wr_req_o.aw_addr  = aw_addr_q;
    wr_req_o.aw_len   = aw_len_q;
    wr_req_o.w_valid  = w_valid;
    wr_req_o.w_data   = w_word.data;
    wr_req_o.w_strb   = w_word.strb;
    wr_req_o.w_last   = w_word.last;
    wr_req_o.b_ready  = 1'b1;
    wr_req_o.r_ready  = 1'b1;
  end

  assign idle_o = wr_state_q == WrIdle && group_empty && word_empty && !read_pending_q
                  && released_q == '0 && !w_valid && !draining_q && !defer_q && b_owed_q == '0
                  && !aw_valid_q;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(quad_full && defer_q))
  else $error("%m: quad closed while an earlier one waits to drain");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(res_valid_i && defer_q))
  else $error("%m: output arrived behind a waiting last quad");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(group_push && group_full))
  else $error("%m: closed group with no place in the queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(group_pop && group_empty))
  else $error("%m: group released with none queued");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_pending_q && word_full))
  else $error("%m: word FIFO overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_i && credit_q == '0))
  else $error("%m: output started with no buffer credit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_fire || b_owed_q != '0)
  else $error("%m: write response with no burst outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i || idle_o)
  else $error("%m: command accepted with writes outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) halt && !aw_valid_q |=> !aw_valid_q)
  else $error("%m: write burst raised after a stop");

  // A raised burst holds its place in the limit until its B, so the count stays within it.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      released_q <= OutstandingWidth'(Cfg.MemOutstanding))
  else $error("%m: %0d raised bursts with words queued", released_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !buf_re || !halt || aw_open)
  else $error("%m: buffer read for a burst that the stop dropped");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_i && res_half_i && stored_q == '1 |-> res_final_i)
  else $error("%m: more than 16,384 outputs in one block or span");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_q |-> 13'(aw_addr_q[11:0]) + ((13'(aw_len_q) + 13'd1) << 4) <= 13'd4096)
  else $error("%m: write burst at %h crosses a 4 KB line", aw_addr_q);

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_q && !wr_rsp_i.aw_ready |=> aw_valid_q && $stable(
      aw_addr_q
  ) && $stable(
      aw_len_q
  ))
  else $error("%m: AW changed while stalled");

  // W BEATS AGAINST AW
  // Lengths of the taken bursts whose W beats are owed, oldest first.
  localparam int unsigned OwedDepth = Cfg.MemOutstanding;

  logic [OwedDepth-1:0][3:0] owed_len_q;
  logic [3:0] owed_count_q;
  logic [3:0] owed_next;  // free entry after this cycle's pop
  logic [3:0] w_beat_q;
  logic w_fire;
  logic w_end;

  assign w_fire    = w_valid && wr_rsp_i.w_ready;
  assign w_end     = w_fire && w_word.last;
  assign owed_next = owed_count_q - 4'(w_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_len_q   <= '0;
      owed_count_q <= '0;
      w_beat_q     <= '0;
    end else begin
      if (w_end) begin
        owed_len_q <= owed_len_q >> 4;
        w_beat_q   <= '0;
      end else if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
      if (aw_fire && 32'(owed_next) < OwedDepth) begin
        owed_len_q[owed_next] <= aw_len_q;
      end
      owed_count_q <= owed_next + 4'(aw_fire);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !w_fire || owed_count_q != '0)
  else $error("%m: W beat with no burst taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_fire && owed_count_q != '0 |-> w_word.last == (w_beat_q == owed_len_q[0]))
  else
    $error(
        "%m: W beat %0d of a burst of %0d beats, last %0b", w_beat_q, owed_len_q[0] + 1, w_word.last
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) !aw_fire || 32'(owed_next) < OwedDepth)
  else $error("%m: more bursts owed W beats than may be in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle_o || owed_count_q == '0)
  else $error("%m: idle with W beats owed");
`endif

endmodule
