// Ring writer that packs baseband frames into 16-beat bursts of the DRAM ring.
module eu_ring_wr
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg       = EuCfgDefault,
    parameter type     mem_req_t = eu_mem_req_t,
    parameter type     mem_rsp_t = eu_mem_rsp_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  eu_mode_t     mode_i,
    input  logic         bb_valid_i,
    input  eu_bb_frame_t bb_frame_i,
    output mem_req_t     mem_req_o,
    input  mem_rsp_t     mem_rsp_i,
    output frame_idx_t   commit_ptr_o,
    input  logic         protect_valid_i,
    input  frame_idx_t   protect_ptr_i,
    output logic         drop_o,
    output frame_idx_t   drop_index_o,
    output logic         error_o
);

  // RESET RELEASE
  logic rst_n;

  eu_rst_sync #(
      .Stages(1)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // SIZES
  localparam int unsigned FramesPerBurst = 8;
  localparam int unsigned BeatsPerBurst = 2 * FramesPerBurst;
  localparam int unsigned Slots = 2 ** $clog2(2 * Cfg.MemOutstanding);
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned BeatBits = $clog2(BeatsPerBurst);
  localparam int unsigned BurstWidth = FrameIdxWidth - 3;
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned BeatWidth = DataWidth + 1 + SlotBits;
  localparam int unsigned FrameShift = $clog2(FrameBytes);

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [SlotBits:0] slot_ptr_t;  // index plus wrap bit
  typedef logic [BurstWidth-1:0] burst_t;

  function automatic data_t pack_beat(input cplx16_t [NumCh-1:0] sample, input logic upper);
    data_t beat;
    for (int word = 0; word < 4; word++) begin
      beat[32*word+:16]    = sample[4*upper+word].re;
      beat[32*word+16+:16] = sample[4*upper+word].im;
    end
    return beat;
  endfunction

  // SLOT BOOKKEEPING
  // Slots run in order: head (oldest, awaiting its B), check, close, alloc.
  slot_ptr_t              head_ptr_q;
  slot_ptr_t              check_ptr_q;
  slot_ptr_t              close_ptr_q;
  slot_ptr_t              alloc_ptr_q;
  burst_t     [Slots-1:0] burst_q;
  logic       [Slots-1:0] done_q;
  logic       [Slots-1:0] lost_q;
  slot_t                  head_slot;
  slot_t                  check_slot;
  slot_t                  fill_slot;
  logic                   filling_q;
  logic                   slot_free;

  logic                   head_pop;
  logic                   head_report;
  frame_idx_t             commit_next;

  assign head_slot  = head_ptr_q[SlotBits-1:0];
  assign check_slot = check_ptr_q[SlotBits-1:0];
  assign fill_slot  = close_ptr_q[SlotBits-1:0];
  assign slot_free  = (alloc_ptr_q - head_ptr_q) != slot_ptr_t'(Slots);

  // FRAME INPUT
  logic   [         2:0] position;
  burst_t                frame_burst;
  logic                  frame_start;
  logic                  frame_end;
  logic                  allocate;
  logic                  take;
  logic                  second_q;
  data_t                 second_beat_q;
  logic   [BeatBits-1:0] second_addr_q;
  logic                  burst_dropped;
  logic                  whole_drop_q;
  logic                  dropping_q;  // frames of a burst that found no slot
  burst_t                whole_drop_burst_q;
  burst_t                next_burst_q;

  assign position      = bb_frame_i.index[2:0];
  assign frame_burst   = bb_frame_i.index[FrameIdxWidth-1:3];
  assign frame_start   = bb_valid_i && (position == 3'd0);
  assign frame_end     = bb_valid_i && (position == 3'd7);
  assign allocate      = frame_start && slot_free;
  assign take          = bb_valid_i && (allocate || (filling_q && !frame_start));
  assign burst_dropped = frame_start && !slot_free;

  // DATA BUFFER
  logic                          ram_we;
  logic  [SlotBits+BeatBits-1:0] ram_waddr;
  data_t                         ram_wdata;
  logic                          ram_re;
  logic  [SlotBits+BeatBits-1:0] ram_raddr;
  data_t                         ram_rdata;

  assign ram_we = take || second_q;
  assign ram_waddr = take ? {(allocate ? alloc_ptr_q[SlotBits-1:0] : fill_slot), position, 1'b0}
                          : {fill_slot, second_addr_q};
  assign ram_wdata = take ? pack_beat(bb_frame_i.sample, 1'b0) : second_beat_q;

  eu_ram_1r1w #(
      .Depth(Slots * BeatsPerBurst),
      .Width(DataWidth)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (take) begin
      second_beat_q <= pack_beat(bb_frame_i.sample, 1'b1);
      second_addr_q <= {position, 1'b1};
    end
  end

  // The second beat of a frame is written in the next cycle, so the fill slot
  // may only close after it.
  logic close_pending_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      second_q           <= 1'b0;
      filling_q          <= 1'b0;
      close_pending_q    <= 1'b0;
      alloc_ptr_q        <= '0;
      close_ptr_q        <= '0;
      whole_drop_q       <= 1'b0;
      whole_drop_burst_q <= '0;
      next_burst_q       <= '0;
      dropping_q         <= 1'b0;
    end else begin
      if (frame_start) begin
        dropping_q <= burst_dropped;
      end
      second_q        <= take;
      close_pending_q <= take && frame_end;
      if (close_pending_q) begin
        close_ptr_q <= close_ptr_q + 1'b1;
        filling_q   <= 1'b0;
      end
      if (allocate) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
        filling_q   <= 1'b1;
      end
      if (burst_dropped) begin
        filling_q          <= 1'b0;
        whole_drop_q       <= 1'b1;
        whole_drop_burst_q <= frame_burst;
      end else if (whole_drop_q && !head_report) begin
        whole_drop_q <= 1'b0;
      end
      if (bb_valid_i) begin
        next_burst_q <= frame_end ? frame_burst + 1'b1 : frame_burst;
      end
    end
  end

  // PROTECTION CHECK
  // A burst is written only if its last frame is below protect_ptr + 2^ring_log2.
  // Claims start on any frame, so a burst that would fit only in part is refused
  // whole, as its drop is reported for all eight frames anyway. The limit is taken
  // one cycle before the compare, and a claim that appears in between restarts it.
  typedef enum logic [1:0] {
    CheckIdle,
    CheckLimit,
    CheckCompare,
    CheckDecide
  } check_state_e;

  check_state_e                   check_state_q;
  frame_idx_t                     limit_q;
  logic                           limit_valid_q;
  logic signed  [FrameIdxWidth:0] room;
  logic                           refused_q;
  addr_t                          burst_addr_q;
  logic                           check_push;
  logic                           check_skip;
  frame_idx_t                     check_first;
  frame_idx_t                     ring_mask;
  logic                           issue_full;

  assign check_first = {burst_q[check_slot], 3'd0};
  assign ring_mask   = (frame_idx_t'(1) << mode_i.ring_log2) - frame_idx_t'(1);
  assign room        = $signed({1'b0, limit_q}) - $signed({1'b0, check_first});
  assign check_push  = (check_state_q == CheckDecide) && !refused_q;
  assign check_skip  = (check_state_q == CheckDecide) && refused_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      check_state_q <= CheckIdle;
      check_ptr_q   <= '0;
      limit_q       <= '0;
      limit_valid_q <= 1'b0;
      refused_q     <= 1'b0;
      burst_addr_q  <= '0;
    end else begin
      case (check_state_q)
        CheckIdle: begin
          if (check_ptr_q != close_ptr_q && !issue_full) begin
            check_state_q <= CheckLimit;
          end
        end
        CheckLimit: begin
          limit_q       <= protect_ptr_i + (frame_idx_t'(1) << mode_i.ring_log2);
          limit_valid_q <= protect_valid_i;
          check_state_q <= CheckCompare;
        end
        CheckCompare: begin
          if (protect_valid_i && !limit_valid_q) begin
            check_state_q <= CheckLimit;
          end else begin
            refused_q <= limit_valid_q && (room <= $signed(
                (FrameIdxWidth + 1)'(FramesPerBurst - 1)
            ));
            burst_addr_q <= mode_i.ring_base + addr_t'((check_first & ring_mask) << FrameShift);
            check_state_q <= CheckDecide;
          end
        end
        CheckDecide: begin
          check_ptr_q   <= check_ptr_q + 1'b1;
          check_state_q <= CheckIdle;
        end
        default: check_state_q <= CheckIdle;
      endcase
    end
  end

  // W FEEDER AND AW
  // The feeder reads a burst's beats into the output FIFO and raises aw_valid
  // only after two beats are on their way, so W never stalls once AW is taken.
  // Beats wait for their own AW, because a voided burst must not have shown one.
  // Both valids leave from flops, and a beat may enter the W register in the
  // cycle its AW is taken, so W follows AW one cycle later as before.
  logic                             issue_empty;
  logic                             issue_pop;
  slot_t                            feed_slot;
  addr_t                            feed_addr;
  logic                             feeding_q;
  slot_t                            feeding_slot_q;
  logic   [           BeatBits-1:0] feed_beat_q;
  logic                             aw_pending_q;
  logic                             aw_pending_d;
  addr_t                            aw_addr_q;
  logic                             read_valid_q;
  logic                             read_last_q;
  slot_t                            read_slot_q;
  logic                             beat_full;
  logic                             beat_empty;
  logic   [$clog2(BeatDepth+1)-1:0] beat_count;
  logic   [          BeatWidth-1:0] beat_data;
  slot_t                            beat_slot;
  logic                             w_fire;
  logic                             aw_fire;
  logic                             b_fire;
  logic                             feed_go;
  logic                             aw_valid_q;
  logic                             aw_valid_d;
  burst_t                           feeding_burst_q;
  logic                             beat_void;
  logic                             beat_pop;
  logic                             gate_refuse;
  logic                             feed_issued_q;  // AW of the feeding burst taken
  logic                             beat_held;
  logic                             beat_offer;
  logic                             w_load;
  logic                             w_valid_q;
  data_t                            w_data_q;
  logic                             w_last_q;

  assign aw_fire    = aw_valid_q && mem_rsp_i.aw_ready;
  assign w_fire     = w_valid_q && mem_rsp_i.w_ready;
  assign beat_held  = (beat_slot == feeding_slot_q) && !feed_issued_q && !aw_fire;
  assign beat_offer = !beat_empty && !beat_void && !beat_held;
  assign w_load     = beat_offer && (!w_valid_q || mem_rsp_i.w_ready);
  assign beat_pop   = w_load || beat_void;
  assign b_fire     = mem_rsp_i.b_valid && mem_req_o.b_ready;
  assign issue_pop  = !feeding_q && !aw_pending_q && !issue_empty;
  assign beat_slot  = beat_data[BeatWidth-1-:SlotBits];
  assign feed_go    = feeding_q && (32'(beat_count) + 32'(read_valid_q) < BeatDepth);
  assign ram_re     = feed_go;
  assign ram_raddr  = {feeding_slot_q, feed_beat_q};

  eu_fifo #(
      .Width(SlotBits + AddrWidth),
      .Depth(Slots)
  ) u_issue_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .flush_i(1'b0),
      .push_i (check_push),
      .data_i ({check_slot, burst_addr_q}),
      .full_o (issue_full),
      .pop_i  (issue_pop),
      .data_o ({feed_slot, feed_addr}),
      .empty_o(issue_empty),
      .count_o()
  );

  always_comb begin
    aw_pending_d = aw_pending_q;
    if (!issue_pop && feed_go) begin
      if (feed_beat_q == BeatBits'(1)) begin
        aw_pending_d = 1'b1;
      end
    end
    if (aw_fire || gate_refuse) begin
      aw_pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      feeding_q      <= 1'b0;
      feeding_slot_q <= '0;
      feed_beat_q    <= '0;
      aw_pending_q   <= 1'b0;
      aw_valid_q     <= 1'b0;
      aw_addr_q      <= '0;
      read_valid_q   <= 1'b0;
      feed_issued_q  <= 1'b0;
    end else begin
      read_valid_q <= feed_go;
      aw_pending_q <= aw_pending_d;
      aw_valid_q   <= aw_valid_d;
      if (issue_pop) begin
        feed_issued_q  <= 1'b0;
        feeding_q      <= 1'b1;
        feeding_slot_q <= feed_slot;
        feed_beat_q    <= '0;
        aw_addr_q      <= feed_addr;
      end else if (feed_go) begin
        feed_beat_q <= feed_beat_q + 1'b1;
        if (feed_beat_q == '1) begin
          feeding_q <= 1'b0;
        end
      end
      if (aw_fire) begin
        feed_issued_q <= 1'b1;
      end
    end
  end

  // W REGISTER
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_last_q  <= beat_data[DataWidth];
      end else if (w_fire) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data_q <= beat_data[DataWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_pop) begin
      feeding_burst_q <= burst_q[feed_slot];
    end
  end

  always_ff @(posedge clk_i) begin
    read_last_q <= (feed_beat_q == '1);
    read_slot_q <= feeding_slot_q;
  end

  eu_fifo #(
      .Width(BeatWidth),
      .Depth(BeatDepth)
  ) u_beat_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .flush_i(1'b0),
      .push_i (read_valid_q),
      .data_i ({read_slot_q, read_last_q, ram_rdata}),
      .full_o (beat_full),
      .pop_i  (beat_pop),
      .data_o (beat_data),
      .empty_o(beat_empty),
      .count_o(beat_count)
  );

  // AW GATE
  // A burst may have passed the check before the current claim appeared, so every burst is
  // compared again while its AW waits, and its AW is raised only once the claim has been held for
  // the two cycles of that compare. A burst that fails is voided: its beats are dropped from the
  // output FIFO and it is reported like a refused burst. An AW already shown must stay up until
  // taken, so a claim that appears under it cannot stop it, and the burst is reported lost. The
  // AW flop is loaded one cycle ahead from the compare against the limit of the cycle before, so
  // a claim that appears in the first cycle of an AW counts as one that appears under it.
  localparam int unsigned LimitWidth = FrameIdxWidth + 1;

  logic [           1:0] claim_age_q;  // protect_valid_i one and two cycles back
  logic [LimitWidth-1:0] gate_limit_q;
  logic                  gate_limit_valid_q;
  logic                  gate_fits;
  logic                  gate_fits_q;
  logic                  claim_settled;
  logic                  discarding_q;  // beats of a voided burst still in the FIFO
  logic [     Slots-1:0] void_q;
  logic                  void_last;
  logic                  aw_unchecked;

  assign claim_settled = protect_valid_i && (claim_age_q == 2'b11);
  assign gate_fits = !gate_limit_valid_q || ({1'b0, feeding_burst_q, 3'd7} < gate_limit_q);
  assign gate_refuse = aw_pending_q && !aw_valid_q && !discarding_q && claim_settled
                       && !gate_fits_q;
  assign aw_valid_d = (aw_valid_q && !mem_rsp_i.aw_ready) || (!aw_valid_q && aw_pending_d
                    && !discarding_q && (!protect_valid_i || (claim_age_q[0] && gate_fits)));
  assign aw_unchecked = protect_valid_i && !(claim_settled && gate_fits_q);
  assign beat_void = !beat_empty && void_q[beat_slot];
  assign void_last = beat_void && beat_data[DataWidth];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      claim_age_q        <= '0;
      gate_limit_q       <= '0;
      gate_limit_valid_q <= 1'b0;
      gate_fits_q        <= 1'b0;
      discarding_q       <= 1'b0;
    end else begin
      claim_age_q        <= {claim_age_q[0], protect_valid_i};
      gate_limit_q       <= {1'b0, protect_ptr_i} + (LimitWidth'(1) << mode_i.ring_log2);
      gate_limit_valid_q <= protect_valid_i;
      gate_fits_q        <= gate_fits;
      if (gate_refuse) begin
        discarding_q <= 1'b1;
      end else if (void_last) begin
        discarding_q <= 1'b0;
      end
    end
  end

  // B RESPONSES
  logic  response_full;
  logic  response_empty;
  slot_t response_slot;

  eu_fifo #(
      .Width(SlotBits),
      .Depth(Slots)
  ) u_response_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .flush_i(1'b0),
      .push_i (aw_fire),
      .data_i (feeding_slot_q),
      .full_o (response_full),
      .pop_i  (b_fire),
      .data_o (response_slot),
      .empty_o(response_empty),
      .count_o()
  );

  // SLOT STATE
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      burst_q <= '0;
      done_q  <= '0;
      lost_q  <= '0;
      void_q  <= '0;
      error_o <= 1'b0;
    end else begin
      error_o <= b_fire && (mem_rsp_i.b_resp != AxiRespOkay);
      if (allocate) begin
        burst_q[alloc_ptr_q[SlotBits-1:0]] <= frame_burst;
        done_q[alloc_ptr_q[SlotBits-1:0]]  <= 1'b0;
        lost_q[alloc_ptr_q[SlotBits-1:0]]  <= 1'b0;
        void_q[alloc_ptr_q[SlotBits-1:0]]  <= 1'b0;
      end
      if (check_skip) begin
        done_q[check_slot] <= 1'b1;
        lost_q[check_slot] <= 1'b1;
      end
      if (gate_refuse) begin
        void_q[feeding_slot_q] <= 1'b1;
      end
      if (void_last) begin
        done_q[beat_slot] <= 1'b1;
        lost_q[beat_slot] <= 1'b1;
      end
      if (aw_fire && aw_unchecked) begin
        lost_q[feeding_slot_q] <= 1'b1;
      end
      if (b_fire) begin
        done_q[response_slot] <= 1'b1;
        if (mem_rsp_i.b_resp != AxiRespOkay) begin
          lost_q[response_slot] <= 1'b1;
        end
      end
    end
  end

  // COMMIT AND DROP REPORTS
  assign head_pop = (head_ptr_q != check_ptr_q) && done_q[head_slot];
  assign head_report = head_pop && lost_q[head_slot];
  assign commit_next = (head_ptr_q != alloc_ptr_q) ? {burst_q[head_slot], 3'd0}
                                                   : {next_burst_q, 3'd0};

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      head_ptr_q   <= '0;
      commit_ptr_o <= '0;
      drop_o       <= 1'b0;
      drop_index_o <= '0;
    end else begin
      commit_ptr_o <= commit_next;
      if (head_pop) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      drop_o <= head_report || whole_drop_q;
      if (head_report) begin
        drop_index_o <= {burst_q[head_slot], 3'd0};
      end else if (whole_drop_q) begin
        drop_index_o <= {whole_drop_burst_q, 3'd0};
      end
    end
  end

  // MEMORY PORT
  always_comb begin
    mem_req_o          = '0;
    mem_req_o.aw_valid = aw_valid_q;
    mem_req_o.aw_addr  = aw_addr_q;
    mem_req_o.aw_len   = 4'(BeatsPerBurst - 1);
    mem_req_o.w_valid  = w_valid_q;
    mem_req_o.w_data   = w_data_q;
    mem_req_o.w_strb   = '1;
    mem_req_o.w_last   = w_last_q;
    mem_req_o.b_ready  = 1'b1;
    mem_req_o.r_ready  = 1'b1;
  end

  // ASSERTIONS
  // Yosys reads no implications, so synthesis skips them.
`ifndef SYNTHESIS
  frame_index_steps :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    bb_valid_i && filling_q && !frame_start |-> frame_burst == burst_q[fill_slot])
  else $error("eu_ring_wr frame outside the burst being filled");
  no_stray_frame :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    bb_valid_i && !frame_start |-> filling_q || dropping_q)
  else $error("eu_ring_wr frame of a burst whose first frame never came");
  burst_starts_clean :
  assert property (@(posedge clk_i) disable iff (!rst_n) frame_start |-> !filling_q)
  else $error("eu_ring_wr new burst while the previous one is still filling");
  frames_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_n) second_q |-> !bb_valid_i)
  else $error("eu_ring_wr frames closer than two cycles");
  out_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_n) read_valid_q |-> !beat_full)
  else $error("eu_ring_wr output FIFO overflow");
  b_matches_aw :
  assert property (@(posedge clk_i) disable iff (!rst_n) b_fire |-> !response_empty)
  else $error("eu_ring_wr B response without a burst");
  aw_slot_room :
  assert property (@(posedge clk_i) disable iff (!rst_n) aw_fire |-> !response_full)
  else $error("eu_ring_wr more bursts in flight than slots");
  commit_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_n) commit_ptr_o <= commit_next)
  else $error("eu_ring_wr committed pointer moved back");
  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    aw_valid_q && !mem_rsp_i.aw_ready |=> aw_valid_q && $stable(
      aw_addr_q
  ))
  else $error("eu_ring_wr withdrew an AW");
  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    w_valid_q && !mem_rsp_i.w_ready |=> w_valid_q && $stable(
      w_data_q
  ) && $stable(
      w_last_q
  ))
  else $error("eu_ring_wr withdrew a W beat");
  void_unissued :
  assert property (@(posedge clk_i) disable iff (!rst_n) gate_refuse |-> !aw_valid_q)
  else $error("eu_ring_wr voided a burst whose AW is shown");
  // A burst written under a claim and not reported lost stays below the claim
  ring_invariant :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    aw_fire && !aw_unchecked && protect_valid_i
    |-> {1'b0, feeding_burst_q, 3'd7} < {1'b0, protect_ptr_i}
        + LimitWidth'(64'd1 << mode_i.ring_log2))
  else $error("eu_ring_wr burst %0d reaches a claimed frame", feeding_burst_q);
`endif

endmodule
