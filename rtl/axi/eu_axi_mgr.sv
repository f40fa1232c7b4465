// Arbiter of the internal memory ports onto the one AXI4 manager port.
module eu_axi_mgr
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault,
    parameter type mem_req_t = eu_mem_req_t,
    parameter type mem_rsp_t = eu_mem_rsp_t,
    parameter type axi_req_t = eu_axi_req_t,
    parameter type axi_rsp_t = eu_axi_rsp_t,
    parameter int unsigned WrOrderDepth = 8  // granted bursts whose W beats are not all sent
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  mem_req_t [NumMemPorts-1:0] mem_req_i,
    output mem_rsp_t [NumMemPorts-1:0] mem_rsp_o,
    output axi_req_t                   axi_req_o,
    input  axi_rsp_t                   axi_rsp_i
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

  localparam int unsigned PortWidth = $clog2(NumMemPorts);
  localparam int unsigned CountWidth = $clog2(Cfg.MemOutstanding + 1);
  localparam int unsigned OrderWidth = PortWidth + 4;

  typedef logic [PortWidth-1:0] port_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam count_t Limit = count_t'(Cfg.MemOutstanding);

  // Normal non-cacheable bufferable memory, unprivileged data access.
  localparam logic [3:0] AxCache = 4'b0011;

  // OUTSTANDING COUNTS
  count_t     [           NumMemPorts-1:0] wr_count_q;
  count_t     [           NumMemPorts-1:0] rd_count_q;

  // WRITE ADDRESS
  logic       [           NumMemPorts-1:0] aw_req;
  logic       [           NumMemPorts-2:0] aw_rr_gnt;
  logic       [           NumMemPorts-1:0] aw_gnt;
  logic                                    aw_open;
  logic                                    aw_fire;
  port_t                                   aw_port;
  eu_axi_ax_t                              aw_next;
  logic                                    aw_skid_ready;
  logic                                    aw_out_valid;
  eu_axi_ax_t                              aw_out;
  logic                                    order_full;
  logic                                    order_empty;
  logic       [            OrderWidth-1:0] order_head;
  logic       [$clog2(WrOrderDepth+1)-1:0] order_count;

  // Requests are masked while the unit is in reset, because the skid buffers are ready then and
  // a client that is out of reset first would otherwise have its AW or AR taken and lost.
  always_comb begin
    for (int p = 0; p < NumMemPorts; p++) begin
      aw_req[p] = rst_n && mem_req_i[p].aw_valid && (wr_count_q[p] != Limit);
    end
  end

  eu_rr_arb #(
      .N(NumMemPorts - 1)
  ) u_aw_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (aw_req[NumMemPorts-1:1]),
      .gnt_o    (aw_rr_gnt),
      .advance_i(aw_fire && !aw_req[MemRingWr])
  );

  // The ring writer wins AW outright so that capture never waits behind the packet half.
  assign aw_gnt  = aw_req[MemRingWr] ? NumMemPorts'(1) : {aw_rr_gnt, 1'b0};
  assign aw_open = aw_skid_ready && !order_full;
  assign aw_fire = aw_open && (aw_req != '0);

  always_comb begin
    aw_port = '0;
    aw_next = '0;
    for (int p = 0; p < NumMemPorts; p++) begin
      if (aw_gnt[p]) begin
        aw_port      = port_t'(p);
        aw_next.addr = mem_req_i[p].aw_addr;
        aw_next.len  = 8'(mem_req_i[p].aw_len);
      end
    end
    aw_next.id    = id_t'(aw_port);
    aw_next.size  = 3'd4;
    aw_next.burst = 2'b01;
    aw_next.cache = AxCache;
  end

  eu_skid #(
      .data_t(eu_axi_ax_t)
  ) u_aw_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(aw_fire),
      .ready_o(aw_skid_ready),
      .data_i (aw_next),
      .valid_o(aw_out_valid),
      .ready_i(axi_rsp_i.aw_ready),
      .data_o (aw_out)
  );

  // WRITE DATA ORDER
  port_t           w_port;
  logic      [3:0] w_len;
  logic      [3:0] w_beat_q;
  logic            w_sel_valid;
  logic            w_skid_ready;
  logic            w_fire;
  logic            w_last;
  eu_axi_w_t       w_next;
  logic            w_out_valid;
  eu_axi_w_t       w_out;

  eu_fifo #(
      .Width(OrderWidth),
      .Depth(WrOrderDepth)
  ) u_order_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .flush_i(1'b0),
      .push_i (aw_fire),
      .data_i ({aw_port, mem_req_i[aw_port].aw_len}),
      .full_o (order_full),
      .pop_i  (w_fire && w_last),
      .data_o (order_head),
      .empty_o(order_empty),
      .count_o(order_count)
  );

  assign {w_port, w_len} = order_head;

  always_comb begin
    w_sel_valid = 1'b0;
    w_last      = 1'b0;
    w_next      = '0;
    for (int p = 0; p < NumMemPorts; p++) begin
      if (w_port == port_t'(p)) begin
        w_sel_valid = !order_empty && mem_req_i[p].w_valid;
        w_last      = mem_req_i[p].w_last;
        w_next.data = mem_req_i[p].w_data;
        w_next.strb = mem_req_i[p].w_strb;
        w_next.last = mem_req_i[p].w_last;
      end
    end
  end

  assign w_fire = w_sel_valid && w_skid_ready;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= w_last ? 4'd0 : w_beat_q + 4'd1;
    end
  end

  eu_skid #(
      .data_t(eu_axi_w_t)
  ) u_w_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(w_fire),
      .ready_o(w_skid_ready),
      .data_i (w_next),
      .valid_o(w_out_valid),
      .ready_i(axi_rsp_i.w_ready),
      .data_o (w_out)
  );

  // READ ADDRESS
  logic       [NumMemPorts-1:0] ar_req;
  logic       [NumMemPorts-1:0] ar_gnt;
  logic                         ar_fire;
  port_t                        ar_port;
  eu_axi_ax_t                   ar_next;
  logic                         ar_skid_ready;
  logic                         ar_out_valid;
  eu_axi_ax_t                   ar_out;

  always_comb begin
    for (int p = 0; p < NumMemPorts; p++) begin
      ar_req[p] = rst_n && mem_req_i[p].ar_valid && (rd_count_q[p] != Limit);
    end
  end

  eu_rr_arb #(
      .N(NumMemPorts)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (ar_req),
      .gnt_o    (ar_gnt),
      .advance_i(ar_fire)
  );

  assign ar_fire = ar_skid_ready && (ar_req != '0);

  always_comb begin
    ar_port = '0;
    ar_next = '0;
    for (int p = 0; p < NumMemPorts; p++) begin
      if (ar_gnt[p]) begin
        ar_port      = port_t'(p);
        ar_next.addr = mem_req_i[p].ar_addr;
        ar_next.len  = 8'(mem_req_i[p].ar_len);
      end
    end
    ar_next.id    = id_t'(ar_port);
    ar_next.size  = 3'd4;
    ar_next.burst = 2'b01;
    ar_next.cache = AxCache;
  end

  eu_skid #(
      .data_t(eu_axi_ax_t)
  ) u_ar_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(ar_fire),
      .ready_o(ar_skid_ready),
      .data_i (ar_next),
      .valid_o(ar_out_valid),
      .ready_i(axi_rsp_i.ar_ready),
      .data_o (ar_out)
  );

  // WRITE RESPONSE
  logic      b_skid_ready;
  logic      b_out_valid;
  eu_axi_b_t b_out;
  port_t     b_port;
  logic      b_known;
  logic      b_port_ready;
  logic      b_fire;

  // Responses are refused in the reset cycles, where the skid buffers would
  // otherwise show ready, so no transfer is accepted while the core is in reset.
  logic      running_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  eu_skid #(
      .data_t(eu_axi_b_t)
  ) u_b_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(axi_rsp_i.b_valid && running_q),
      .ready_o(b_skid_ready),
      .data_i (axi_rsp_i.b),
      .valid_o(b_out_valid),
      .ready_i(b_port_ready),
      .data_o (b_out)
  );

  assign b_port  = b_out.id[PortWidth-1:0];
  assign b_known = b_out.id < id_t'(NumMemPorts);

  // B OUTPUT STAGE
  // B and R reach their port through one more register with a valid per port, so that a
  // client sees valid and payload straight from flops. A response takes one cycle longer.
  logic [NumMemPorts-1:0] b_valid_q;  // one port at most
  logic [NumMemPorts-1:0] b_taken;
  logic [            1:0] b_resp_q;
  logic                   b_stage_free;

  always_comb begin
    for (int p = 0; p < NumMemPorts; p++) begin
      b_taken[p] = b_valid_q[p] && mem_req_i[p].b_ready;
    end
  end

  assign b_stage_free = (b_valid_q & ~b_taken) == '0;

  // A response with an ID of no port is dropped so that it cannot block the channel.
  assign b_port_ready = !b_known || b_stage_free;
  assign b_fire = b_out_valid && b_known && b_stage_free;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= '0;
    end else if (b_stage_free) begin
      b_valid_q <= b_fire ? NumMemPorts'(1) << b_port : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_fire) begin
      b_resp_q <= b_out.resp;
    end
  end

  // READ DATA
  logic      r_skid_ready;
  logic      r_out_valid;
  eu_axi_r_t r_out;
  port_t     r_port;
  logic      r_known;
  logic      r_port_ready;
  logic      r_fire;

  eu_skid #(
      .data_t(eu_axi_r_t)
  ) u_r_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(axi_rsp_i.r_valid && running_q),
      .ready_o(r_skid_ready),
      .data_i (axi_rsp_i.r),
      .valid_o(r_out_valid),
      .ready_i(r_port_ready),
      .data_o (r_out)
  );

  assign r_port  = r_out.id[PortWidth-1:0];
  assign r_known = r_out.id < id_t'(NumMemPorts);

  // R OUTPUT STAGE
  logic  [NumMemPorts-1:0] r_valid_q;  // one port at most
  logic  [NumMemPorts-1:0] r_taken;
  data_t                   r_data_q;
  logic  [            1:0] r_resp_q;
  logic                    r_last_q;
  logic                    r_stage_free;

  always_comb begin
    for (int p = 0; p < NumMemPorts; p++) begin
      r_taken[p] = r_valid_q[p] && mem_req_i[p].r_ready;
    end
  end

  assign r_stage_free = (r_valid_q & ~r_taken) == '0;
  assign r_port_ready = !r_known || r_stage_free;
  assign r_fire = r_out_valid && r_known && r_stage_free;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= '0;
    end else if (r_stage_free) begin
      r_valid_q <= r_fire ? NumMemPorts'(1) << r_port : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      r_data_q <= r_out.data;
      r_resp_q <= r_out.resp;
      r_last_q <= r_out.last;
    end
  end

  // PORT RESPONSES
  always_comb begin
    for (int p = 0; p < NumMemPorts; p++) begin
      mem_rsp_o[p]          = '0;
      mem_rsp_o[p].aw_ready = aw_gnt[p] && aw_open;
      mem_rsp_o[p].w_ready  = !order_empty && (w_port == port_t'(p)) && w_skid_ready;
      mem_rsp_o[p].ar_ready = ar_gnt[p] && ar_skid_ready;
      mem_rsp_o[p].b_valid  = b_valid_q[p];
      mem_rsp_o[p].b_resp   = b_resp_q;
      mem_rsp_o[p].r_valid  = r_valid_q[p];
      mem_rsp_o[p].r_data   = r_data_q;
      mem_rsp_o[p].r_resp   = r_resp_q;
      mem_rsp_o[p].r_last   = r_last_q;
    end
  end

  // AXI REQUEST
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw_valid = aw_out_valid;
    axi_req_o.aw       = aw_out;
    axi_req_o.w_valid  = w_out_valid;
    axi_req_o.w        = w_out;
    axi_req_o.b_ready  = b_skid_ready && running_q;
    axi_req_o.ar_valid = ar_out_valid;
    axi_req_o.ar       = ar_out;
    axi_req_o.r_ready  = r_skid_ready && running_q;
  end

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wr_count_q <= '0;
      rd_count_q <= '0;
    end else begin
      for (int p = 0; p < NumMemPorts; p++) begin
        case ({
          aw_fire && aw_gnt[p], b_taken[p]
        })
          2'b10:   wr_count_q[p] <= wr_count_q[p] + count_t'(1);
          2'b01:   wr_count_q[p] <= wr_count_q[p] - count_t'(1);
          default: ;
        endcase
        case ({
          ar_fire && ar_gnt[p], r_taken[p] && r_last_q
        })
          2'b10:   rd_count_q[p] <= rd_count_q[p] + count_t'(1);
          2'b01:   rd_count_q[p] <= rd_count_q[p] - count_t'(1);
          default: ;
        endcase
      end
    end
  end

  // ASSERTIONS
  for (genvar p = 0; p < NumMemPorts; p++) begin : g_port_check
    logic [12:0] aw_end;
    logic [12:0] ar_end;
    assign aw_end = 13'(mem_req_i[p].aw_addr[11:0]) + ((13'(mem_req_i[p].aw_len) + 13'd1) << 4);
    assign ar_end = 13'(mem_req_i[p].ar_addr[11:0]) + ((13'(mem_req_i[p].ar_len) + 13'd1) << 4);

    aw_in_page :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        !(mem_req_i[p].aw_valid && mem_rsp_o[p].aw_ready)
        || (mem_req_i[p].aw_addr[3:0] == 4'd0 && aw_end <= 13'h1000))
    else $error("eu_axi_mgr port %0d write burst unaligned or across 4 KB", p);
    ar_in_page :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        !(mem_req_i[p].ar_valid && mem_rsp_o[p].ar_ready)
        || (mem_req_i[p].ar_addr[3:0] == 4'd0 && ar_end <= 13'h1000))
    else $error("eu_axi_mgr port %0d read burst unaligned or across 4 KB", p);
    aw_held :
    assert property (@(posedge clk_i) disable iff (!rst_n) !$past(
        mem_req_i[p].aw_valid && !mem_rsp_o[p].aw_ready
    ) || (mem_req_i[p].aw_valid && mem_req_i[p].aw_addr == $past(
        mem_req_i[p].aw_addr
    ) && mem_req_i[p].aw_len == $past(
        mem_req_i[p].aw_len
    )))
    else $error("eu_axi_mgr port %0d withdrew or changed a write burst", p);
    ar_held :
    assert property (@(posedge clk_i) disable iff (!rst_n) !$past(
        mem_req_i[p].ar_valid && !mem_rsp_o[p].ar_ready
    ) || (mem_req_i[p].ar_valid && mem_req_i[p].ar_addr == $past(
        mem_req_i[p].ar_addr
    ) && mem_req_i[p].ar_len == $past(
        mem_req_i[p].ar_len
    )))
    else $error("eu_axi_mgr port %0d withdrew or changed a read burst", p);
    w_back_to_back :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        !(!order_empty && w_port == port_t'(p)) || mem_req_i[p].w_valid)
    else $error("eu_axi_mgr port %0d W beats not back to back", p);
    w_last_beat :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        !(w_fire && w_port == port_t'(p)) || (w_last == (w_beat_q == w_len)))
    else $error("eu_axi_mgr port %0d w_last on the wrong beat", p);
    r_ready_held :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        rd_count_q[p] == '0 || mem_req_i[p].r_ready)
    else $error("eu_axi_mgr port %0d r_ready low with reads outstanding", p);
    b_ready_held :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        wr_count_q[p] == '0 || mem_req_i[p].b_ready)
    else $error("eu_axi_mgr port %0d b_ready low with writes outstanding", p);
    count_limit :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        wr_count_q[p] <= Limit && rd_count_q[p] <= Limit)
    else $error("eu_axi_mgr port %0d over its outstanding limit", p);
  end

  stage_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      (b_valid_q & (b_valid_q - 1'b1)) == '0 && (r_valid_q & (r_valid_q - 1'b1)) == '0)
  else $error("eu_axi_mgr response stage holds more than one port");
  b_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_n) !b_fire || (wr_count_q[b_port] != '0))
  else $error("eu_axi_mgr write count underflow");
  r_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !(r_fire && r_out.last) || (rd_count_q[r_port] != '0))
  else $error("eu_axi_mgr read count underflow");
  b_id_known :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !axi_rsp_i.b_valid
      || (axi_rsp_i.b.id < id_t'(NumMemPorts) && wr_count_q[axi_rsp_i.b.id[PortWidth-1:0]] != '0))
  else $error("eu_axi_mgr B with ID %0d of no outstanding write", axi_rsp_i.b.id);
  r_id_known :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !axi_rsp_i.r_valid
      || (axi_rsp_i.r.id < id_t'(NumMemPorts) && rd_count_q[axi_rsp_i.r.id[PortWidth-1:0]] != '0))
  else $error("eu_axi_mgr R with ID %0d of no outstanding read", axi_rsp_i.r.id);
  order_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_n) order_count <= ($clog2(
      WrOrderDepth + 1
  ))'(WrOrderDepth))
  else $error("eu_axi_mgr write order FIFO over its depth");
  ring_first :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !aw_req[MemRingWr] || (aw_gnt == NumMemPorts'(1)))
  else $error("eu_axi_mgr ring writer not served first");
  aw_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_n) (aw_gnt & (aw_gnt - 1'b1)) == '0)
  else $error("eu_axi_mgr AW grant not one-hot");
  axi_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$past(
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready
  ) || (axi_req_o.aw_valid && axi_req_o.aw == $past(
      axi_req_o.aw
  )))
  else $error("eu_axi_mgr AW changed while stalled");
  axi_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$past(
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready
  ) || (axi_req_o.ar_valid && axi_req_o.ar == $past(
      axi_req_o.ar
  )))
  else $error("eu_axi_mgr AR changed while stalled");

endmodule
