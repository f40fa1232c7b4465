// Sparse memory model behind internal burst memory ports, with the port rule checked.

// The model keeps queues and counters with blocking assignments in clocked processes, and its
// assertions name the asynchronous reset.
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
module eu_tb_mem_port #(
    parameter type         mem_req_t    = eu_pkg::eu_mem_req_t,
    parameter type         mem_rsp_t    = eu_pkg::eu_mem_rsp_t,
    parameter int unsigned NumPorts     = 1,
    parameter int unsigned MinLatency   = 2,                     // cycles before a response is due
    parameter int unsigned MaxLatency   = 24,
    parameter int unsigned ReadyPercent = 70,                    // AW, W and AR
    parameter int unsigned ValidPercent = 80,                    // R and B once due
    parameter int unsigned MaxBursts    = 8,                     // per port and direction
    parameter int unsigned SeedSalt     = 0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  mem_req_t [NumPorts-1:0] mem_req_i,
    output mem_rsp_t [NumPorts-1:0] mem_rsp_o
);
  import eu_pkg::*;

  localparam int unsigned WordAddrWidth = AddrWidth - 4;

  typedef logic [WordAddrWidth-1:0] word_addr_t;

  typedef struct packed {
    addr_t       addr;
    logic [3:0]  len;
    logic [4:0]  beat;
    logic [1:0]  resp;
    logic [63:0] due;
  } burst_t;

  localparam string PlusargPrefix = "mem_port_";
  localparam logic [31:0] SeedBase = 32'h7f4a_7c15;

  `include "dv/tb/eu_tb_mem_store.svh"

  // OUTSTANDING WORK
  burst_t aw_wait[NumPorts][$];
  burst_t b_pend[NumPorts][$];
  burst_t r_pend[NumPorts][$];
  logic [63:0] cycle;
  logic [NumPorts-1:0] w_owed;  // an accepted burst still waits for W beats
  logic [NumPorts-1:0] rd_owed;
  logic [NumPorts-1:0] wr_owed;
  mem_rsp_t [NumPorts-1:0] rsp_next;

  // Counters that a testbench may read.
  int unsigned wr_outstanding[NumPorts];
  int unsigned rd_outstanding[NumPorts];
  int unsigned wr_outstanding_max[NumPorts];
  int unsigned rd_outstanding_max[NumPorts];
  int unsigned wr_bursts;
  int unsigned rd_bursts;

  function automatic int unsigned total_outstanding();
    int unsigned sum = 0;
    for (int i = 0; i < NumPorts; i++) sum += wr_outstanding[i] + rd_outstanding[i];
    return sum;
  endfunction

  // B LATENCY
  // +mem_port_b_lat_min and +mem_port_b_lat_max give B a latency range of its own.
  bit          b_lat_own;
  int unsigned b_lat_min;
  int unsigned b_lat_max;

  initial begin
    b_lat_own = $value$plusargs({PlusargPrefix, "b_lat_min=%d"}, b_lat_min) &&
        $value$plusargs({PlusargPrefix, "b_lat_max=%d"}, b_lat_max);
  end

  function automatic int unsigned pick_b_latency();
    if (!b_lat_own) return pick_latency();
    if (b_lat_max <= b_lat_min) return b_lat_min;
    return b_lat_min + (next_random() % (b_lat_max - b_lat_min + 1));
  endfunction

  // CHANNEL ENGINE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        aw_wait[p].delete();
        b_pend[p].delete();
        r_pend[p].delete();
        wr_outstanding[p] = 0;
        rd_outstanding[p] = 0;
      end
      cycle = '0;
      w_owed  <= '0;
      rd_owed <= '0;
      wr_owed <= '0;
      rsp_next = '0;
    end else begin
      cycle++;
      for (int p = 0; p < NumPorts; p++) begin
        burst_t burst;

        // accepted requests
        if (mem_req_i[p].aw_valid && mem_rsp_o[p].aw_ready) begin
          burst.addr = mem_req_i[p].aw_addr;
          burst.len  = mem_req_i[p].aw_len;
          burst.beat = '0;
          burst.resp = burst_resp(burst.addr, burst.len);
          burst.due  = '0;
          aw_wait[p].push_back(burst);
          wr_outstanding[p]++;
          if (wr_outstanding[p] > wr_outstanding_max[p]) wr_outstanding_max[p] = wr_outstanding[p];
          wr_bursts++;
        end
        if (mem_req_i[p].ar_valid && mem_rsp_o[p].ar_ready) begin
          burst.addr = mem_req_i[p].ar_addr;
          burst.len  = mem_req_i[p].ar_len;
          burst.beat = '0;
          burst.resp = burst_resp(burst.addr, burst.len);
          burst.due  = cycle + 64'(pick_latency());
          r_pend[p].push_back(burst);
          rd_outstanding[p]++;
          if (rd_outstanding[p] > rd_outstanding_max[p]) rd_outstanding_max[p] = rd_outstanding[p];
          rd_bursts++;
        end

        // W beat, offered only to a burst whose AW was accepted in an earlier cycle
        if (mem_req_i[p].w_valid && mem_rsp_o[p].w_ready) begin
          if (mem_req_i[p].w_last != (aw_wait[p][0].beat == 5'(aw_wait[p][0].len))) begin
            $error("%m: port %0d w_last %0b on beat %0d of a %0d-beat burst", p,
                   mem_req_i[p].w_last, aw_wait[p][0].beat, aw_wait[p][0].len + 1);
          end
          if (aw_wait[p][0].resp == AxiRespOkay) begin
            write_word(aw_wait[p][0].addr + (addr_t'(aw_wait[p][0].beat) << 4), mem_req_i[p].w_data,
                       mem_req_i[p].w_strb);
          end
          if (aw_wait[p][0].beat == 5'(aw_wait[p][0].len)) begin
            burst     = aw_wait[p].pop_front();
            burst.due = cycle + 64'(pick_b_latency());
            b_pend[p].push_back(burst);
          end else begin
            aw_wait[p][0].beat++;
          end
        end

        // accepted responses
        if (mem_rsp_o[p].b_valid && mem_req_i[p].b_ready) begin
          void'(b_pend[p].pop_front());
          wr_outstanding[p]--;
        end
        if (mem_rsp_o[p].r_valid && mem_req_i[p].r_ready) begin
          r_pend[p][0].beat++;
          if (r_pend[p][0].beat > 5'(r_pend[p][0].len)) begin
            void'(r_pend[p].pop_front());
            rd_outstanding[p]--;
          end
        end

        // drive outputs, holding an offered response until it is taken
        rsp_next[p].aw_ready = (wr_outstanding[p] < MaxBursts) && chance(ready_pct);
        rsp_next[p].ar_ready = (rd_outstanding[p] < MaxBursts) && chance(ready_pct);
        rsp_next[p].w_ready  = (aw_wait[p].size() > 0) && chance(ready_pct);
        w_owed[p]  <= aw_wait[p].size() > 0;
        wr_owed[p] <= wr_outstanding[p] > 0;
        rd_owed[p] <= rd_outstanding[p] > 0;

        if (mem_rsp_o[p].b_valid && !mem_req_i[p].b_ready) begin
          rsp_next[p].b_valid = 1'b1;
        end else if (b_pend[p].size() > 0 && b_pend[p][0].due <= cycle && chance(valid_pct)) begin
          rsp_next[p].b_valid = 1'b1;
          rsp_next[p].b_resp  = b_pend[p][0].resp;
        end else begin
          rsp_next[p].b_valid = 1'b0;
        end

        if (mem_rsp_o[p].r_valid && !mem_req_i[p].r_ready) begin
          rsp_next[p].r_valid = 1'b1;
        end else if (r_pend[p].size() > 0 && r_pend[p][0].due <= cycle && chance(valid_pct)) begin
          burst = r_pend[p][0];
          rsp_next[p].r_valid = 1'b1;
          rsp_next[p].r_resp = burst.resp;
          rsp_next[p].r_last = burst.beat == 5'(burst.len);
          rsp_next[p].r_data = (burst.resp == AxiRespOkay) ?
              read_word(burst.addr + (addr_t'(burst.beat) << 4)) : '0;
        end else begin
          rsp_next[p].r_valid = 1'b0;
        end
      end
    end
  end

  // Outputs change on the falling edge, so that no sampling order at the rising edge can see
  // a response before the cycle in which it is offered.
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mem_rsp_o <= '0;
    else mem_rsp_o <= rsp_next;
  end

  // PORT RULE AND PROTOCOL CHECKS
  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    logic [12:0] aw_end;
    logic [12:0] ar_end;
    assign aw_end = 13'(mem_req_i[p].aw_addr[11:0]) + ((13'(mem_req_i[p].aw_len) + 13'd1) << 4);
    assign ar_end = 13'(mem_req_i[p].ar_addr[11:0]) + ((13'(mem_req_i[p].ar_len) + 13'd1) << 4);

    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {
          mem_req_i[p].aw_valid,
          mem_req_i[p].w_valid,
          mem_req_i[p].ar_valid,
          mem_req_i[p].b_ready,
          mem_req_i[p].r_ready
        }
    ))
    else $error("%m: port %0d unknown valid or ready", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_i[p].aw_valid && !mem_rsp_o[p].aw_ready
      |=> mem_req_i[p].aw_valid && $stable(
        mem_req_i[p].aw_addr
    ) && $stable(
        mem_req_i[p].aw_len
    ))
    else $error("%m: port %0d AW changed while stalled", p);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_i[p].ar_valid && !mem_rsp_o[p].ar_ready
      |=> mem_req_i[p].ar_valid && $stable(
        mem_req_i[p].ar_addr
    ) && $stable(
        mem_req_i[p].ar_len
    ))
    else $error("%m: port %0d AR changed while stalled", p);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_i[p].w_valid && !mem_rsp_o[p].w_ready
      |=> mem_req_i[p].w_valid && $stable(
        mem_req_i[p].w_data
    ) && $stable(
        mem_req_i[p].w_strb
    ) && $stable(
        mem_req_i[p].w_last
    ))
    else $error("%m: port %0d W changed while stalled", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_i[p].aw_valid |-> mem_req_i[p].aw_addr[3:0] == 4'd0 && aw_end <= 13'h1000)
    else $error("%m: port %0d AW unaligned or across 4 KB at %h", p, mem_req_i[p].aw_addr);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_i[p].ar_valid |-> mem_req_i[p].ar_addr[3:0] == 4'd0 && ar_end <= 13'h1000)
    else $error("%m: port %0d AR unaligned or across 4 KB at %h", p, mem_req_i[p].ar_addr);

    // Port rule: beats back to back once the burst is accepted, responses never stalled.
    assert property (@(posedge clk_i) disable iff (!rst_ni) w_owed[p] |-> mem_req_i[p].w_valid)
    else $error("%m: port %0d gap in the W beats of an accepted burst", p);
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_owed[p] |-> mem_req_i[p].r_ready)
    else $error("%m: port %0d r_ready low with reads outstanding", p);
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_owed[p] |-> mem_req_i[p].b_ready)
    else $error("%m: port %0d b_ready low with writes outstanding", p);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on BLKSEQ */
