// Ownership, ordering and outstanding-count checks of eu_axi_mgr at its memory ports.
module eu_axi_mgr_props
  import eu_pkg::*;
#(
    parameter eu_cfg_t     Cfg          = EuCfgDefault,
    parameter int unsigned WrOrderDepth = 8
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input eu_mem_req_t [NumMemPorts-1:0] mem_req_i,
    input eu_mem_rsp_t [NumMemPorts-1:0] mem_rsp_o,
    input logic                          pick_i      // follow the burst granted now
);

  localparam int unsigned PortWidth = $clog2(NumMemPorts);
  localparam int unsigned CountWidth = $clog2(Cfg.MemOutstanding + 2);
  localparam int unsigned OpenWidth = $clog2(WrOrderDepth + 2);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [OpenWidth-1:0] open_t;

  localparam count_t Limit = count_t'(Cfg.MemOutstanding);

  logic   [NumMemPorts-1:0] aw_ready;
  logic   [NumMemPorts-1:0] ar_ready;
  logic   [NumMemPorts-1:0] aw_done;
  logic   [NumMemPorts-1:0] ar_done;
  logic   [NumMemPorts-1:0] w_ready;
  logic   [NumMemPorts-1:0] w_done;
  logic   [NumMemPorts-1:0] b_valid;
  logic   [NumMemPorts-1:0] r_valid;
  logic   [NumMemPorts-1:0] ring_blocked;
  count_t [NumMemPorts-1:0] wr_open_q;  // bursts granted and not answered
  count_t [NumMemPorts-1:0] rd_open_q;
  logic                     any_aw;
  logic                     any_last;
  logic   [  PortWidth-1:0] aw_port;
  open_t                    open_q;  // granted bursts with beats left
  logic                     follow_q;
  logic   [  PortWidth-1:0] follow_port_q;
  open_t                    follow_ahead_q;

  // HANDSHAKES
  always_comb begin
    any_last = 1'b0;
    aw_port  = '0;
    for (int p = 0; p < NumMemPorts; p++) begin
      aw_ready[p] = mem_rsp_o[p].aw_ready;
      ar_ready[p] = mem_rsp_o[p].ar_ready;
      w_ready[p]  = mem_rsp_o[p].w_ready;
      b_valid[p]  = mem_rsp_o[p].b_valid;
      r_valid[p]  = mem_rsp_o[p].r_valid;
      aw_done[p]  = mem_req_i[p].aw_valid && mem_rsp_o[p].aw_ready;
      ar_done[p]  = mem_req_i[p].ar_valid && mem_rsp_o[p].ar_ready;
      w_done[p]   = mem_req_i[p].w_valid && mem_rsp_o[p].w_ready;
      if (w_done[p] && mem_req_i[p].w_last) any_last = 1'b1;
      if (aw_done[p]) aw_port = PortWidth'(p);
    end
    any_aw = (aw_done != '0);
  end

  // OUTSTANDING PER PORT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_open_q <= '0;
      rd_open_q <= '0;
    end else begin
      for (int p = 0; p < NumMemPorts; p++) begin
        wr_open_q[p] <= wr_open_q[p] + count_t'(aw_done[p])
            - count_t'(b_valid[p] && mem_req_i[p].b_ready);
        rd_open_q[p] <= rd_open_q[p] + count_t'(ar_done[p])
            - count_t'(r_valid[p] && mem_req_i[p].r_ready && mem_rsp_o[p].r_last);
      end
    end
  end

  // FOLLOWED WRITE BURST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= '0;
      follow_q       <= 1'b0;
      follow_port_q  <= '0;
      follow_ahead_q <= '0;
    end else begin
      open_q <= open_q + open_t'(any_aw) - open_t'(any_last);
      if (follow_q) begin
        if (any_last) begin
          follow_q       <= (follow_ahead_q != '0);
          follow_ahead_q <= follow_ahead_q - open_t'(follow_ahead_q != '0);
        end
      end else if (any_aw && pick_i) begin
        follow_q       <= 1'b1;
        follow_port_q  <= aw_port;
        follow_ahead_q <= open_q - open_t'(any_last);
      end
    end
  end

  for (genvar p = 0; p < NumMemPorts; p++) begin : g_port
    assign ring_blocked[p] = (p != MemRingWr) && mem_req_i[MemRingWr].aw_valid
        && wr_open_q[MemRingWr] != Limit;
  end

  // PROPERTIES
`ifdef FORMAL
  aw_one_owner :
  assert property (@(posedge clk_i)
      !rst_ni || ((aw_ready & (aw_ready - 1'b1)) == '0 && (aw_done == aw_ready)));
  ar_one_owner :
  assert property (@(posedge clk_i)
      !rst_ni || ((ar_ready & (ar_ready - 1'b1)) == '0 && (ar_done == ar_ready)));
  w_one_owner :
  assert property (@(posedge clk_i) !rst_ni || (w_ready & (w_ready - 1'b1)) == '0);
  b_one_owner :
  assert property (@(posedge clk_i) !rst_ni || (b_valid & (b_valid - 1'b1)) == '0);
  r_one_owner :
  assert property (@(posedge clk_i) !rst_ni || (r_valid & (r_valid - 1'b1)) == '0);
  ring_first :
  assert property (@(posedge clk_i) !rst_ni || (aw_ready & ring_blocked) == '0);
  open_bounded :
  assert property (@(posedge clk_i) !rst_ni || 32'(open_q) <= WrOrderDepth);
  w_in_order :
  assert property (@(posedge clk_i)
      !rst_ni || !(follow_q && follow_ahead_q == '0 && w_done != '0)
      || w_done == (NumMemPorts'(1) << follow_port_q));
  for (genvar p = 0; p < NumMemPorts; p++) begin : g_check
    wr_limit :
    assert property (@(posedge clk_i) !rst_ni || wr_open_q[p] <= Limit);
    rd_limit :
    assert property (@(posedge clk_i) !rst_ni || rd_open_q[p] <= Limit);
    b_to_owner :
    assert property (@(posedge clk_i) !rst_ni || !b_valid[p] || wr_open_q[p] != '0);
    r_to_owner :
    assert property (@(posedge clk_i) !rst_ni || !r_valid[p] || rd_open_q[p] != '0);
  end
`else
  aw_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_ready != '0 |-> $onehot(
      aw_ready
  ) && aw_done == aw_ready)
  else $error("eu_axi_mgr AW ready %b with valid %b", aw_ready, aw_done);
  ar_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_ready != '0 |-> $onehot(
      ar_ready
  ) && ar_done == ar_ready)
  else $error("eu_axi_mgr AR ready %b with valid %b", ar_ready, ar_done);
  w_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(w_ready))
  else $error("eu_axi_mgr W ready on ports %b", w_ready);
  b_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(b_valid))
  else $error("eu_axi_mgr B on ports %b", b_valid);
  r_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(r_valid))
  else $error("eu_axi_mgr R on ports %b", r_valid);
  ring_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_ready != '0 |-> (aw_ready & ring_blocked) == '0)
  else $error("eu_axi_mgr AW to port %b ahead of the ring writer", aw_ready);
  open_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(open_q) <= WrOrderDepth)
  else $error("eu_axi_mgr %0d write bursts open", open_q);
  w_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      follow_q && follow_ahead_q == '0 && w_done != '0
      |-> w_done == (NumMemPorts'(1) << follow_port_q))
  else
    $error("eu_axi_mgr W beat from ports %b, oldest burst is on port %0d", w_done, follow_port_q);
  for (genvar p = 0; p < NumMemPorts; p++) begin : g_check
    wr_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_open_q[p] <= Limit)
    else $error("eu_axi_mgr port %0d has %0d writes outstanding", p, wr_open_q[p]);
    rd_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_open_q[p] <= Limit)
    else $error("eu_axi_mgr port %0d has %0d reads outstanding", p, rd_open_q[p]);
    b_to_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid[p] |-> wr_open_q[p] != '0)
    else $error("eu_axi_mgr B to port %0d with no write outstanding", p);
    r_to_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid[p] |-> rd_open_q[p] != '0)
    else $error("eu_axi_mgr R to port %0d with no read outstanding", p);
  end
`endif

endmodule
