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
        burst.due  = cycle + 64'(pick_latency());
        if (burst.resp != AxiRespOkay) rd_err_bursts++;
        r_pend[burst.id].push_back(burst);
        rd_outstanding[burst.id]++;
        if (rd_outstanding[burst.id] > rd_outstanding_max[burst.id])
          rd_outstanding_max[burst.id] = rd_outstanding[burst.id];
        rd_bursts++;
      end

      // accepted responses
      if (axi_rsp_o.b_valid && axi_req_i.b_ready) begin
        void'(b_pend[b_id].pop_front());
        wr_outstanding[b_id]--;
        b_busy = 1'b0;
      end
      if (axi_rsp_o.r_valid && axi_req_i.r_ready) begin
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
        end
        if (aw_wait[0].beat == aw_wait[0].len) begin
          burst     = aw_wait.pop_front();
          burst.due = cycle + 64'(pick_latency());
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
      end
    end
  end

  // Outputs change on the falling edge, so that no sampling order at the rising edge can see
  // a response before the cycle in which it is offered.
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) axi_rsp_o <= '0;
    else axi_rsp_o <= rsp_next;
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
