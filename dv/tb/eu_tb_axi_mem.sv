// Sparse AXI4 memory model with seeded random latency and backpressure.

// The model keeps queues and counters with blocking assignments in clocked processes, and its
// assertions name the asynchronous reset.
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
module eu_tb_axi_mem #(
    parameter type axi_req_t = eu_pkg::eu_axi_req_t,
    parameter type axi_rsp_t = eu_pkg::eu_axi_rsp_t,
    parameter int unsigned MinLatency = 2,  // cycles before a response is due
    parameter int unsigned MaxLatency = 24,
    parameter int unsigned ReadyPercent = 70,  // AW, W and AR
    parameter int unsigned ValidPercent = 80,  // R and B once due
    parameter int unsigned MaxBursts = 64,  // per direction, accepted and unanswered
    parameter bit ReadInterleave = 1'b1,  // R beats of different IDs may mix
    parameter int unsigned SeedSalt = 0
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o
);
  import eu_pkg::*;

  localparam int unsigned NumIds = 1 << IdWidth;
  localparam int unsigned WordAddrWidth = AddrWidth - 4;

  typedef logic [WordAddrWidth-1:0] word_addr_t;

  typedef struct packed {
    id_t         id;
    addr_t       addr;
    logic [7:0]  len;
    logic [7:0]  beat;
    logic [1:0]  resp;
    logic [63:0] due;
  } burst_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } beat_t;

  localparam string PlusargPrefix = "axi_mem_";
  localparam logic [31:0] SeedBase = 32'h9e37_79b9;

  `include "dv/tb/eu_tb_mem_store.svh"

  // OUTSTANDING WORK
  burst_t             aw_wait           [     $];
  beat_t              w_wait            [     $];
  burst_t             b_pend            [NumIds] [$];
  burst_t             r_pend            [NumIds] [$];
  logic        [63:0] cycle;
  logic               b_busy;
  id_t                b_id;
  logic               r_busy;
  id_t                r_id;
  logic               r_locked;
  axi_rsp_t           rsp_next;

  // Counters that a testbench may read.
  int unsigned        wr_outstanding    [NumIds];
  int unsigned        rd_outstanding    [NumIds];
  int unsigned        wr_outstanding_max[NumIds];
  int unsigned        rd_outstanding_max[NumIds];
  int unsigned        wr_bursts;
  int unsigned        rd_bursts;
  int unsigned        wr_beats;
  int unsigned        rd_beats;

  function automatic int unsigned total_outstanding();
    int unsigned sum = 0;
    for (int i = 0; i < NumIds; i++) sum += wr_outstanding[i] + rd_outstanding[i];
    return sum;
  endfunction

  // Error windows for one direction only, on top of the ranges of both directions.
  err_range_t  rd_err_ranges                                   [$];
  err_range_t  wr_err_ranges                                   [$];
  int unsigned rd_err_bursts;  // bursts answered with an error
  int unsigned wr_err_bursts;

  initial begin
    addr_t       low;
    addr_t       high;
    int unsigned resp;
    rd_err_bursts = 0;
    wr_err_bursts = 0;
    if ($value$plusargs(
            {PlusargPrefix, "rd_err_low=%h"}, low
        ) && $value$plusargs(
            {PlusargPrefix, "rd_err_high=%h"}, high
        )) begin
      resp = 2;
      void'($value$plusargs({PlusargPrefix, "rd_err_resp=%d"}, resp));
      add_read_error_range(low, high, resp[1:0]);
    end
    if ($value$plusargs(
            {PlusargPrefix, "wr_err_low=%h"}, low
        ) && $value$plusargs(
            {PlusargPrefix, "wr_err_high=%h"}, high
        )) begin
      resp = 2;
      void'($value$plusargs({PlusargPrefix, "wr_err_resp=%d"}, resp));
      add_write_error_range(low, high, resp[1:0]);
    end
  end

  task automatic add_read_error_range(input addr_t low, input addr_t high, input logic [1:0] resp);
    err_range_t range;
    range.low  = low;
    range.high = high;
    range.resp = resp;
    rd_err_ranges.push_back(range);
  endtask

  task automatic add_write_error_range(input addr_t low, input addr_t high, input logic [1:0] resp);
    err_range_t range;
    range.low  = low;
    range.high = high;
    range.resp = resp;
    wr_err_ranges.push_back(range);
  endtask

  function automatic logic [1:0] direction_resp(input bit is_read, input addr_t addr,
                                                input int unsigned len);
    addr_t last = addr + ((addr_t'(len) + 1) << 4) - 1;
    logic [1:0] resp = burst_resp(addr, len);
    if (resp != AxiRespOkay) return resp;
    if (is_read) begin
      foreach (rd_err_ranges[i]) begin
        if (addr <= rd_err_ranges[i].high && last >= rd_err_ranges[i].low)
          return rd_err_ranges[i].resp;
      end
    end else begin
      foreach (wr_err_ranges[i]) begin
        if (addr <= wr_err_ranges[i].high && last >= wr_err_ranges[i].low)
          return wr_err_ranges[i].resp;
      end
    end
    return AxiRespOkay;
  endfunction

  // LATENCY BY ID
  // One ID of one direction may take its own latency range, counted from the same point as
  // every other burst: the last W beat of a write, the AR of a read.
  bit          id_latency_set[2][NumIds];  // [0] writes, [1] reads
  int unsigned id_latency_min[2][NumIds];
  int unsigned id_latency_max[2][NumIds];

  initial begin
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < NumIds; i++) begin
        id_latency_set[d][i] = 1'b0;
        id_latency_min[d][i] = 0;
        id_latency_max[d][i] = 0;
      end
    end
  end

  function automatic void set_id_latency(input bit is_read, input id_t id,
                                         input int unsigned min_latency,
                                         input int unsigned max_latency);
    id_latency_set[is_read][id] = 1'b1;
    id_latency_min[is_read][id] = min_latency;
    id_latency_max[is_read][id] = max_latency;
  endfunction

  function automatic int unsigned burst_latency(input bit is_read, input id_t id);
    int unsigned low = id_latency_min[is_read][id];
    int unsigned high = id_latency_max[is_read][id];
    if (!id_latency_set[is_read][id]) return pick_latency();
    if (high <= low) return low;
    return low + (next_random() % (high - low + 1));
  endfunction

  // RING FRAME TAGS
  // Every 16-byte word of the ring carries the frame index last written into it. The writer's
  // index is not on the port, so each ring burst is placed by the writer's order and by the ADC
  // frames captured since its last burst (source_frames, kept up by the environment). Every beat
  // that the resampler reads is kept with the tag it carried, and at the job's completion the
  // frame it asked for is worked out from the job's t_pre alone, without the claim logic.
  localparam longint FrameWords = longint'(FrameBytes / 16);
  localparam logic [63:0] TimeMask = (64'd1 << 56) - 1;

  addr_t ring_base;
  int unsigned ring_log2;
  bit ring_set;
  longint ring_tag[longint];  // by word offset in the ring
  longint unsigned source_frames;  // ADC frames captured, kept up by the environment
  longint aw_frame[$];  // first frame of each AW in aw_wait, -1 off the ring
  longint writer_next;  // frame after the last ring burst
  longint unsigned writer_source;  // source_frames at that burst
  longint stretch_frame;  // start of the current run of back-to-back bursts
  longint unsigned stretch_source;
  int unsigned source_per_frame;  // ADC frames per baseband frame, 0 until measured
  bit writer_seen;
  longint job_word[$];  // resampler beats since the last completion
  longint job_tag[$];
  addr_t cpl_addr[$];  // completion half of every descriptor
  longint r_word_next;
  longint r_word_out;
  longint r_tag_next;
  longint r_tag_out;

  int unsigned ring_errors;
  int unsigned ring_jobs_checked;
  longint unsigned ring_beats_checked;

  initial begin
    ring_set           = 1'b0;
    source_frames      = 0;
    ring_errors        = 0;
    ring_jobs_checked  = 0;
    ring_beats_checked = 0;
    r_word_next        = -1;
    r_word_out         = -1;
    forget_ring_writer();
  end

  function automatic void set_ring(input addr_t base, input int unsigned log2_frames);
    ring_base = base;
    ring_log2 = log2_frames;
    ring_set  = 1'b1;
  endfunction

  function automatic void watch_completion(input addr_t desc_addr);
    cpl_addr.push_back(desc_addr + addr_t'(64));
  endfunction

  function automatic bit is_completion(input addr_t addr);
    foreach (cpl_addr[i]) if (cpl_addr[i] == addr) return 1'b1;
    return 1'b0;
  endfunction

  // A core reset restarts the frame index at 0, so tags of the old index are dropped.
  function automatic void forget_ring_writer();
    ring_tag.delete();
    job_word.delete();
    job_tag.delete();
    writer_next      = 0;
    writer_source    = 0;
    stretch_frame    = 0;
    stretch_source   = 0;
    source_per_frame = 0;
    writer_seen      = 1'b0;
  endfunction

  function automatic longint ring_frames();
    return longint'(1) << ring_log2;
  endfunction

  function automatic longint ring_word(input addr_t addr);
    if (!ring_set || addr < ring_base) return -1;
    if (longint'(addr - ring_base) >= ring_frames() * longint'(FrameBytes)) return -1;
    return longint'(addr - ring_base) >> 4;
  endfunction

  // value congruent to slot modulo the ring, nearest to target
  function automatic longint nearest_frame(input longint slot, input longint target);
    longint size = ring_frames();
    longint offset = (slot - target) % size;
    if (offset < 0) offset += size;
    if (offset >= size / 2) offset -= size;
    return target + offset;
  endfunction

  // Frame index of a ring burst at issue. A run of back-to-back bursts gives the ADC frames per
  // baseband frame, rounded to the even integer 2R. After a gap the burst is the one nearest to
  // the frames captured since the last burst, which holds while the writer issues within half a
  // ring of its newest frame.
  function automatic longint ring_burst_frame(input addr_t addr);
    longint slot = ring_word(addr) / FrameWords;
    longint size = ring_frames();
    longint frame;
    real    ratio;
    real    rounded;
    if (!writer_seen) begin
      frame = slot;
      writer_seen = 1'b1;
      stretch_frame = frame;
      stretch_source = source_frames;
    end else if (source_per_frame == 0) begin
      frame = writer_next + ((slot - writer_next) % size + size) % size;
    end else begin
      frame = nearest_frame(
          slot, writer_next - 8 + longint'((source_frames - writer_source) / source_per_frame));
      while (frame < writer_next) frame += size;
    end
    if (frame != writer_next) begin
      stretch_frame  = frame;
      stretch_source = source_frames;
    end else if (frame + 8 - stretch_frame >= 64 && source_frames > stretch_source) begin
      ratio   = real'(source_frames - stretch_source) / real'(frame + 8 - stretch_frame);
      rounded = 2.0 * $floor(ratio / 2.0 + 0.5);
      if (rounded >= 2.0 && ratio > rounded - 0.25 && ratio < rounded + 0.25) begin
        source_per_frame = int'(rounded);
      end
    end
    writer_next   = frame + 8;
    writer_source = source_frames;
    return frame;
  endfunction

  // The job's first beat is the lowest frame it reads: the preamble span with the refinement
  // pass, block 0 without it. It is placed nearest to t_pre, and every other beat within the
  // ring that starts four frames below it.
  function automatic void check_job_reads(input addr_t cpl);
    logic        [63:0] t_pre;
    longint             first;
    longint             low;
    longint             size = ring_frames();
    longint             frame;
    longint             wanted;
    longint             highest;
    int unsigned        bad = 0;
    if (job_word.size() == 0) return;
    for (int i = 0; i < 8; i++) t_pre[8*i+:8] = read_byte(cpl + addr_t'(16 + i));
    first   = nearest_frame(job_word[0] / FrameWords, longint'((t_pre & TimeMask) >> 8));
    low     = first - 4;
    highest = low;
    foreach (job_word[i]) begin
      frame  = job_word[i] / FrameWords;
      wanted = low + ((frame - low) % size + size) % size;
      if (wanted > highest) highest = wanted;
      if (job_tag[i] != wanted) begin
        if (bad < 8) begin
          $error("%m: ring slot %0d read for frame %0d holds frame %0d (job at %h)", frame, wanted,
                 job_tag[i], cpl - addr_t'(64));
        end
        bad++;
      end
    end
    $display("%m: job at %h read frames %0d to %0d, %0d beats, %0d with another frame's data",
             cpl - addr_t'(64), first, highest, job_word.size(), bad);
    if (bad != 0) ring_errors++;
    ring_beats_checked += longint'(job_word.size());
    ring_jobs_checked++;
    job_word.delete();
    job_tag.delete();
  endfunction

  // Beats that no completion has claimed yet, reported by the environment at the end.
  function automatic int unsigned ring_beats_pending();
    return job_word.size();
  endfunction

  // CHANNEL ENGINE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait.delete();
      w_wait.delete();
      for (int i = 0; i < NumIds; i++) begin
        b_pend[i].delete();
        r_pend[i].delete();
        wr_outstanding[i] = 0;
        rd_outstanding[i] = 0;
      end
      cycle    = '0;
      b_busy   = 1'b0;
      b_id     = '0;
      r_busy   = 1'b0;
      r_id     = '0;
      r_locked = 1'b0;
      rsp_next = '0;
      aw_frame.delete();
      forget_ring_writer();
    end else begin
      burst_t        burst;
      beat_t         beat;
      id_t           due_ids  [$];
      logic   [63:0] aw_count;
      logic   [63:0] ar_count;

      cycle++;

      // accepted requests
      if (axi_req_i.aw_valid && axi_rsp_o.aw_ready) begin
        burst.id   = axi_req_i.aw.id;
        burst.addr = axi_req_i.aw.addr;
        burst.len  = axi_req_i.aw.len;
        burst.beat = '0;
        burst.resp = direction_resp(1'b0, burst.addr, burst.len);
        burst.due  = '0;
        if (burst.resp != AxiRespOkay) wr_err_bursts++;
        aw_wait.push_back(burst);
        if (ring_word(burst.addr) < 0) aw_frame.push_back(-1);
        else if (burst.id == id_t'(MemRingWr)) aw_frame.push_back(ring_burst_frame(burst.addr));
        else aw_frame.push_back(-2);
        wr_outstanding[burst.id]++;
        if (wr_outstanding[burst.id] > wr_outstanding_max[burst.id])
          wr_outstanding_max[burst.id] = wr_outstanding[burst.id];
        wr_bursts++;
      end
      if (axi_req_i.w_valid && axi_rsp_o.w_ready) begin
        beat.data = axi_req_i.w.data;
        beat.strb = axi_req_i.w.strb;
        beat.last = axi_req_i.w.last;
        w_wait.push_back(beat);
        wr_beats++;
      end
      if (axi_req_i.ar_valid && axi_rsp_o.ar_ready) begin
        burst.id   = axi_req_i.ar.id;
        burst.addr = axi_req_i.ar.addr;
        burst.len  = axi_req_i.ar.len;
        burst.beat = '0;
        burst.resp = direction_resp(1'b1, burst.addr, burst.len);
        burst.due  = cycle + 64'(burst_latency(1'b1, burst.id));
        if (burst.resp != AxiRespOkay) rd_err_bursts++;
        r_pend[burst.id].push_back(burst);
        rd_outstanding[burst.id]++;
        if (rd_outstanding[burst.id] > rd_outstanding_max[burst.id])
          rd_outstanding_max[burst.id] = rd_outstanding[burst.id];
        rd_bursts++;
      end

      // accepted responses
      if (axi_rsp_o.b_valid && axi_req_i.b_ready) begin
        burst = b_pend[b_id].pop_front();
        if (burst.id == id_t'(MemDmaWr) && is_completion(burst.addr)) begin
          if (burst.resp == AxiRespOkay) check_job_reads(burst.addr);
          else if (job_word.size() != 0) begin
            $error("%m: completion at %h failed, its job's ring reads cannot be checked",
                   burst.addr);
            ring_errors++;
          end
        end
        wr_outstanding[b_id]--;
        b_busy = 1'b0;
      end
      if (axi_rsp_o.r_valid && axi_req_i.r_ready) begin
        if (r_id == id_t'(MemRsRd) && r_word_out >= 0) begin
          job_word.push_back(r_word_out);
          job_tag.push_back(r_tag_out);
        end
        r_pend[r_id][0].beat++;
        rd_beats++;
        r_locked = 1'b1;
        if (r_pend[r_id][0].beat > r_pend[r_id][0].len) begin
          void'(r_pend[r_id].pop_front());
          rd_outstanding[r_id]--;
          r_locked = 1'b0;
        end
        r_busy = 1'b0;
      end

      // W beats into memory in AW order
      while (aw_wait.size() > 0 && w_wait.size() > 0) begin
        beat = w_wait.pop_front();
        if (beat.last != (aw_wait[0].beat == aw_wait[0].len)) begin
          $error("%m: WLAST %0b on beat %0d of a %0d-beat burst at %h", beat.last, aw_wait[0].beat,
                 aw_wait[0].len + 1, aw_wait[0].addr);
        end
        if (aw_wait[0].resp == AxiRespOkay) begin
          write_word(aw_wait[0].addr + (addr_t'(aw_wait[0].beat) << 4), beat.data, beat.strb);
          if (aw_frame[0] != -1) begin
            ring_tag[ring_word(aw_wait[0].addr)+longint'(aw_wait[0].beat)] = aw_frame[0] < 0 ?
                aw_frame[0] : aw_frame[0] + longint'(aw_wait[0].beat) / FrameWords;
          end
        end
        if (aw_wait[0].beat == aw_wait[0].len) begin
          void'(aw_frame.pop_front());
          burst     = aw_wait.pop_front();
          burst.due = cycle + 64'(burst_latency(1'b0, burst.id));
          b_pend[burst.id].push_back(burst);
        end else begin
          aw_wait[0].beat++;
        end
      end

      // next B
      if (!b_busy && chance(valid_pct)) begin
        due_ids.delete();
        for (int i = 0; i < NumIds; i++) begin
          if (b_pend[i].size() > 0 && b_pend[i][0].due <= cycle) due_ids.push_back(id_t'(i));
        end
        if (due_ids.size() > 0) begin
          b_id   = due_ids[next_random()%due_ids.size()];
          b_busy = 1'b1;
        end
      end

      // next R beat
      if (!r_busy && chance(valid_pct)) begin
        if (!ReadInterleave && r_locked) begin
          r_busy = 1'b1;
        end else begin
          due_ids.delete();
          for (int i = 0; i < NumIds; i++) begin
            if (r_pend[i].size() > 0 && r_pend[i][0].due <= cycle) due_ids.push_back(id_t'(i));
          end
          if (due_ids.size() > 0) begin
            r_id   = due_ids[next_random()%due_ids.size()];
            r_busy = 1'b1;
          end
        end
      end

      // drive outputs
      aw_count = 0;
      ar_count = 0;
      for (int i = 0; i < NumIds; i++) begin
        aw_count += 64'(wr_outstanding[i]);
        ar_count += 64'(rd_outstanding[i]);
      end
      rsp_next.aw_ready = (aw_count < 64'(MaxBursts)) && chance(ready_pct);
      rsp_next.w_ready  = chance(ready_pct);
      rsp_next.ar_ready = (ar_count < 64'(MaxBursts)) && chance(ready_pct);

      rsp_next.b_valid  = b_busy;
      if (b_busy) begin
        rsp_next.b.id   = b_id;
        rsp_next.b.resp = b_pend[b_id][0].resp;
      end

      rsp_next.r_valid = r_busy;
      if (r_busy) begin
        burst = r_pend[r_id][0];
        rsp_next.r.id = r_id;
        rsp_next.r.resp = burst.resp;
        rsp_next.r.last = burst.beat == burst.len;
        rsp_next.r.data = (burst.resp == AxiRespOkay) ?
            read_word(burst.addr + (addr_t'(burst.beat) << 4)) : '0;
        r_word_next = ring_word(burst.addr + (addr_t'(burst.beat) << 4));
        r_tag_next = (r_word_next >= 0 && ring_tag.exists(r_word_next)) ? ring_tag[r_word_next] :
            -3;
      end
    end
  end

  // Outputs change on the falling edge, so that no sampling order at the rising edge can see
  // a response before the cycle in which it is offered.
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_rsp_o  <= '0;
      r_word_out <= -1;
    end else begin
      axi_rsp_o  <= rsp_next;
      r_word_out <= r_word_next;
      r_tag_out  <= r_tag_next;
    end
  end

  // PROTOCOL CHECKS
  logic [12:0] aw_end;
  logic [12:0] ar_end;
  assign aw_end = 13'(axi_req_i.aw.addr[11:0]) + ((13'(axi_req_i.aw.len) + 13'd1) << 4);
  assign ar_end = 13'(axi_req_i.ar.addr[11:0]) + ((13'(axi_req_i.ar.len) + 13'd1) << 4);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        axi_req_i.aw_valid,
        axi_req_i.w_valid,
        axi_req_i.ar_valid,
        axi_req_i.b_ready,
        axi_req_i.r_ready
      }
  ))
  else $error("%m: unknown valid or ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.aw_valid && !axi_rsp_o.aw_ready |=> axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ))
  else $error("%m: AW changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.w_valid && !axi_rsp_o.w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ))
  else $error("%m: W changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.ar_valid && !axi_rsp_o.ar_ready |=> axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ))
  else $error("%m: AR changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.aw_valid |-> axi_req_i.aw.burst == 2'b01 && axi_req_i.aw.size == 3'd4
                           && axi_req_i.aw.len <= 8'd15 && axi_req_i.aw.addr[3:0] == 4'd0)
  else $error("%m: AW not an aligned INCR burst of at most 16 beats of 16 bytes");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.ar_valid |-> axi_req_i.ar.burst == 2'b01 && axi_req_i.ar.size == 3'd4
                           && axi_req_i.ar.len <= 8'd15 && axi_req_i.ar.addr[3:0] == 4'd0)
  else $error("%m: AR not an aligned INCR burst of at most 16 beats of 16 bytes");
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_i.aw_valid |-> aw_end <= 13'h1000)
  else $error("%m: AW crosses 4 KB at %h", axi_req_i.aw.addr);
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_i.ar_valid |-> ar_end <= 13'h1000)
  else $error("%m: AR crosses 4 KB at %h", axi_req_i.ar.addr);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on BLKSEQ */
