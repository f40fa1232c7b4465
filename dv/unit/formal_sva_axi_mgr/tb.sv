// The eu_axi_mgr proof properties in simulation, with rule-keeping clients and a memory model.
module tb;
  import eu_pkg::*;

  localparam int unsigned LenWidth = 2;

  logic                                        clk = 1'b0;
  logic                                        rst_n = 1'b0;
  logic        [NumMemPorts-1:0]               aw_want;
  logic        [NumMemPorts-1:0]               ar_want;
  logic        [NumMemPorts-1:0][LenWidth-1:0] len;
  logic                                        pick;
  eu_mem_req_t [NumMemPorts-1:0]               mem_req;
  eu_mem_rsp_t [NumMemPorts-1:0]               mem_rsp;
  eu_axi_req_t                                 axi_req;
  eu_axi_rsp_t                                 axi_rsp;
  int                                          seed = 1;
  int                                          followed = 0;
  int                                          full_ports = 0;
  int                                          ring_waits = 0;
  int                                          write_pct = 30;
  int                                          read_pct = 30;

  always #5 clk = !clk;

  eu_tb_watchdog #(.DefaultLimit(250_000)) u_watchdog (.clk_i(clk));

  eu_axi_mgr_fv_clients #(
      .LenWidth(LenWidth)
  ) u_clients (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .aw_want_i(aw_want),
      .ar_want_i(ar_want),
      .len_i    (len),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp)
  );

  eu_axi_mgr dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  eu_axi_mgr_props u_props (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp),
      .pick_i   (pick)
  );

  // Long latencies let ports reach their limit of bursts in flight.
  eu_tb_axi_mem #(
      .MinLatency  (4),
      .MaxLatency  (60),
      .ReadyPercent(70),
      .ValidPercent(75)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  // STIMULUS
  initial begin
    aw_want = '0;
    ar_want = '0;
    pick    = 1'b0;
    for (int p = 0; p < NumMemPorts; p++) len[p] = LenWidth'($urandom);
  end

  always @(negedge clk) begin
    if ($urandom_range(299) == 0) begin
      write_pct = $urandom_range(5, 90);
      read_pct  = $urandom_range(5, 90);
    end
    for (int p = 0; p < NumMemPorts; p++) begin
      aw_want[p] = ($urandom_range(99) < write_pct);
      ar_want[p] = ($urandom_range(99) < read_pct);
    end
    pick = ($urandom_range(3) == 0);
  end

  // EXERCISE COUNTS
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_props.follow_q && u_props.follow_ahead_q == '0 && u_props.any_last)
        followed <= followed + 1;
      if (u_props.wr_open_q[$urandom_range(NumMemPorts-1)] == 3'(EuCfgDefault.MemOutstanding)) begin
        full_ports <= full_ports + 1;
      end
      if (u_props.ring_blocked[1] && mem_req[1].aw_valid) ring_waits <= ring_waits + 1;
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (30_000) @(posedge clk);

    // Reset under traffic, with new burst lengths
    @(negedge clk);
    rst_n = 1'b0;
    for (int p = 0; p < NumMemPorts; p++) len[p] = LenWidth'($urandom);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (30_000) @(posedge clk);

    $display("followed bursts %0d, cycles at the write limit %0d, ring priority waits %0d",
             followed, full_ports, ring_waits);
    if (followed < 1000 || full_ports < 100 || ring_waits < 100) begin
      $display("TEST FAILED: the manager was not exercised enough");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
