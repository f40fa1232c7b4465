// Proof harness of eu_axi_mgr with rule-keeping clients and a free AXI subordinate.
module eu_axi_mgr_fv
  import eu_pkg::*;
#(
    parameter int unsigned                   LenWidth    = 2,
    parameter logic        [NumMemPorts-1:0] ActivePorts = '1  // ports that may raise requests
) (
    input logic                   clk_i,
    input logic [NumMemPorts-1:0] aw_want_i,
    input logic [NumMemPorts-1:0] ar_want_i,
    input logic                   pick_i,
    input logic                   aw_ready_i,
    input logic                   w_ready_i,
    input logic                   ar_ready_i,
    input logic                   b_valid_i,
    input id_t                    b_id_i,
    input logic                   r_valid_i,
    input id_t                    r_id_i,
    input logic                   r_last_i
);

  localparam int unsigned CountWidth = $clog2(EuCfgDefault.MemOutstanding + 2);

  typedef logic [CountWidth-1:0] count_t;

  logic                                        rst_ni = 1'b0;
  logic        [NumMemPorts-1:0][LenWidth-1:0] len;  // free initial value, then held
  eu_mem_req_t [NumMemPorts-1:0]               mem_req;
  eu_mem_rsp_t [NumMemPorts-1:0]               mem_rsp;
  eu_axi_req_t                                 axi_req;
  eu_axi_rsp_t                                 axi_rsp;
  count_t      [NumMemPorts-1:0]               axi_wr_open_q;
  count_t      [NumMemPorts-1:0]               axi_rd_open_q;
  logic                                        b_stalled_q;
  logic                                        r_stalled_q;
  id_t                                         b_id_q;
  id_t                                         r_id_q;
  logic                                        r_last_q;

  always_ff @(posedge clk_i) rst_ni <= 1'b1;

  always_ff @(posedge clk_i) len <= len;

  eu_axi_mgr_fv_clients #(
      .LenWidth(LenWidth)
  ) u_clients (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .aw_want_i(aw_want_i & ActivePorts),
      .ar_want_i(ar_want_i & ActivePorts),
      .len_i    (len),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp)
  );

  eu_axi_mgr dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  eu_axi_mgr_props u_props (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp),
      .pick_i   (pick_i)
  );

  // SUBORDINATE
  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready  = w_ready_i;
    axi_rsp.ar_ready = ar_ready_i;
    axi_rsp.b_valid  = b_valid_i;
    axi_rsp.b.id     = b_id_i;
    axi_rsp.r_valid  = r_valid_i;
    axi_rsp.r.id     = r_id_i;
    axi_rsp.r.last   = r_last_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_wr_open_q <= '0;
      axi_rd_open_q <= '0;
      b_stalled_q   <= 1'b0;
      r_stalled_q   <= 1'b0;
      b_id_q        <= '0;
      r_id_q        <= '0;
      r_last_q      <= 1'b0;
    end else begin
      for (int p = 0; p < NumMemPorts; p++) begin
        axi_wr_open_q[p] <= axi_wr_open_q[p]
            + count_t'(axi_req.aw_valid && aw_ready_i && axi_req.aw.id == id_t'(p))
            - count_t'(b_valid_i && axi_req.b_ready && b_id_i == id_t'(p));
        axi_rd_open_q[p] <= axi_rd_open_q[p]
            + count_t'(axi_req.ar_valid && ar_ready_i && axi_req.ar.id == id_t'(p))
            - count_t'(r_valid_i && axi_req.r_ready && r_last_i && r_id_i == id_t'(p));
      end
      b_stalled_q <= b_valid_i && !axi_req.b_ready;
      r_stalled_q <= r_valid_i && !axi_req.r_ready;
      b_id_q      <= b_id_i;
      r_id_q      <= r_id_i;
      r_last_q    <= r_last_i;
    end
  end

  // Responses carry the ID of an open burst and hold while stalled.
  always_comb begin
    if (rst_ni) begin
      if (b_valid_i) assume (32'(b_id_i) < NumMemPorts && axi_wr_open_q[b_id_i] != '0);
      if (r_valid_i) assume (32'(r_id_i) < NumMemPorts && axi_rd_open_q[r_id_i] != '0);
      if (b_stalled_q) assume (b_valid_i && b_id_i == b_id_q);
      if (r_stalled_q) assume (r_valid_i && r_id_i == r_id_q && r_last_i == r_last_q);
    end
  end

endmodule
