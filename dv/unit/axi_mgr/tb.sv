// Random clients on every memory port of eu_axi_mgr, each checking its own region.
package axi_mgr_tb_pkg;
  typedef struct packed {
    int w_beats;
    int r_beats;
    int bursts;
    int error_resps;
    int errors;
    int wr_max;
    int rd_max;
    int busy;
    int first_issued;
    int region_bad;
    int region_words;
  } client_stats_t;
endpackage

// One client keeps the port rule and compares every read with its shadow of the region.
module axi_mgr_client
  import eu_pkg::*;
#(
    parameter int unsigned Port       = 0,
    parameter int unsigned WritePct   = 30,
    parameter int unsigned ReadPct    = 30,
    parameter int unsigned MaxPending = 6    // bursts the client tries to keep in flight
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          run_i,
    input  logic                          check_i,  // compare the region with the memory
    input  logic                          hot_i,    // keep issuing back to back
    output eu_mem_req_t                   req_o,
    input  eu_mem_rsp_t                   rsp_i,
    output axi_mgr_tb_pkg::client_stats_t stats_o
);

  localparam addr_t RegionBase = 40'h00_8000_0000 + addr_t'(Port) * 40'h4000;
  localparam int RegionWords = 1024;
  localparam addr_t ErrorLow = RegionBase + 40'h3c00;
  localparam addr_t ErrorHigh = RegionBase + 40'h3fff;
  localparam logic [1:0] ErrorResp = (Port % 2 == 0) ? AxiRespSlvErr : AxiRespDecErr;

  typedef struct {
    addr_t      addr;
    int         len;
    data_t      data[16];
    strb_t      strb[16];
    logic [1:0] resp;
  } burst_t;

  // SHADOW OF THE REGION
  data_t  shadow                                   [int];
  int     wr_busy                                  [int];
  int     rd_busy                                  [int];

  // IN FLIGHT
  burst_t aw_burst;
  burst_t ar_burst;
  burst_t b_expect                                 [$];
  burst_t r_expect                                 [$];
  data_t  w_data                                   [$];
  strb_t  w_strb                                   [$];
  logic   w_lastq                                  [$];
  int     r_beat;
  bit     hot;  // issuing back to back for a while

  // RESULTS
  int     region_bad;
  int     region_words;
  int     wr_out;
  int     rd_out;
  int     wr_out_max;
  int     rd_out_max;
  int     w_beats_sent;
  int     r_beats_seen;
  int     bursts_done;
  int     errors_seen;
  int     errors;
  int     first_cycle_issued;

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int word_of(input addr_t addr);
    return int'((addr - RegionBase) >> 4);
  endfunction

  function automatic logic [1:0] resp_of(input addr_t addr, input int len);
    addr_t last = addr + addr_t'((len + 1) * 16) - 1;
    return (addr <= ErrorHigh && last >= ErrorLow) ? ErrorResp : AxiRespOkay;
  endfunction

  function automatic void pick_burst(output burst_t burst);
    int word = $urandom % RegionWords;
    int to_page = 256 - (word % 256);
    int len_max = (to_page < 16) ? to_page - 1 : 15;
    burst.len  = (chance(30)) ? len_max : ($urandom % (len_max + 1));
    burst.addr = RegionBase + addr_t'(word) * 16;
    burst.resp = resp_of(burst.addr, burst.len);
  endfunction

  function automatic bit overlaps(input burst_t burst, input bit with_writes);
    int word;
    for (int i = 0; i <= burst.len; i++) begin
      word = word_of(burst.addr) + i;
      if (rd_busy.exists(word) && rd_busy[word] > 0) return 1'b1;
      if (with_writes && wr_busy.exists(word) && wr_busy[word] > 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic preload();
    data_t word;
    for (int i = 0; i < RegionWords; i++) begin
      word = {$urandom, $urandom, $urandom, $urandom};
      shadow[i] = word;
      tb.u_mem.write_word(RegionBase + addr_t'(i) * 16, word);
    end
    tb.u_mem.add_error_range(ErrorLow, ErrorHigh, ErrorResp);
  endtask

  initial preload();

  always @(posedge check_i) begin
    region_bad   = check_region();
    region_words = shadow.size();
  end

  always_comb begin
    stats_o.w_beats      = w_beats_sent;
    stats_o.r_beats      = r_beats_seen;
    stats_o.bursts       = bursts_done;
    stats_o.error_resps  = errors_seen;
    stats_o.errors       = errors;
    stats_o.wr_max       = wr_out_max;
    stats_o.rd_max       = rd_out_max;
    stats_o.busy         = wr_out + rd_out;
    stats_o.first_issued = first_cycle_issued;
    stats_o.region_bad   = region_bad;
    stats_o.region_words = region_words;
  end

  // CLIENT ENGINE
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // A write cut off by the reset may have landed in part, so its words are taken as found.
      foreach (wr_busy[word]) begin
        if (wr_busy[word] > 0) shadow[word] = tb.u_mem.read_word(RegionBase + addr_t'(word) * 16);
      end
      wr_busy.delete();
      rd_busy.delete();
      b_expect.delete();
      r_expect.delete();
      w_data.delete();
      w_strb.delete();
      w_lastq.delete();
      r_beat = 0;
      wr_out = 0;
      rd_out = 0;
      req_o <= '0;
    end else begin
      burst_t burst;
      int     word;
      bit     aw_offer;

      hot = hot_i || (hot ? !chance(3) : (($urandom % 1000) < 3));

      // write address accepted
      if (req_o.aw_valid && rsp_i.aw_ready) begin
        for (int i = 0; i <= aw_burst.len; i++) begin
          word = word_of(aw_burst.addr) + i;
          w_data.push_back(aw_burst.data[i]);
          w_strb.push_back(aw_burst.strb[i]);
          w_lastq.push_back(i == aw_burst.len);
          wr_busy[word] = wr_busy.exists(word) ? wr_busy[word] + 1 : 1;
          if (aw_burst.resp == AxiRespOkay) begin
            for (int b = 0; b < 16; b++) begin
              if (aw_burst.strb[i][b]) shadow[word][8*b+:8] = aw_burst.data[i][8*b+:8];
            end
          end
        end
        b_expect.push_back(aw_burst);
        wr_out++;
        if (wr_out > wr_out_max) wr_out_max = wr_out;
      end

      // write beat accepted
      if (req_o.w_valid && rsp_i.w_ready) begin
        void'(w_data.pop_front());
        void'(w_strb.pop_front());
        void'(w_lastq.pop_front());
        w_beats_sent++;
      end

      // read address accepted
      if (req_o.ar_valid && rsp_i.ar_ready) begin
        for (int i = 0; i <= ar_burst.len; i++) begin
          word = word_of(ar_burst.addr) + i;
          ar_burst.data[i] = (ar_burst.resp == AxiRespOkay) ? shadow[word] : '0;
          rd_busy[word] = rd_busy.exists(word) ? rd_busy[word] + 1 : 1;
        end
        r_expect.push_back(ar_burst);
        rd_out++;
        if (rd_out > rd_out_max) rd_out_max = rd_out;
      end

      // write response
      if (rsp_i.b_valid && req_o.b_ready) begin
        if (b_expect.size() == 0) begin
          $error("port %0d: B with no write outstanding", Port);
          errors++;
        end else begin
          burst = b_expect.pop_front();
          if (rsp_i.b_resp != burst.resp) begin
            $error("port %0d: B resp %0d, expected %0d at %h", Port, rsp_i.b_resp, burst.resp,
                   burst.addr);
            errors++;
          end
          if (burst.resp != AxiRespOkay) errors_seen++;
          for (int i = 0; i <= burst.len; i++) wr_busy[word_of(burst.addr)+i]--;
          wr_out--;
          bursts_done++;
        end
      end

      // read data
      if (rsp_i.r_valid && req_o.r_ready) begin
        r_beats_seen++;
        if (r_expect.size() == 0) begin
          $error("port %0d: R beat with no read outstanding", Port);
          errors++;
        end else begin
          if (rsp_i.r_data != r_expect[0].data[r_beat] || rsp_i.r_resp != r_expect[0].resp
              || rsp_i.r_last != (r_beat == r_expect[0].len)) begin
            $error("port %0d: R beat %0d at %h: data %h resp %0d last %0b, expected %h resp %0d",
                   Port, r_beat, r_expect[0].addr, rsp_i.r_data, rsp_i.r_resp, rsp_i.r_last,
                   r_expect[0].data[r_beat], r_expect[0].resp);
            errors++;
          end
          if (r_beat == r_expect[0].len) begin
            burst = r_expect.pop_front();
            if (burst.resp != AxiRespOkay) errors_seen++;
            for (int i = 0; i <= burst.len; i++) rd_busy[word_of(burst.addr)+i]--;
            r_beat = 0;
            rd_out--;
            bursts_done++;
          end else begin
            r_beat++;
          end
        end
      end

      // new write burst, offered only with every beat in hand
      aw_offer = req_o.aw_valid && !rsp_i.aw_ready;
      if (!aw_offer) begin
        req_o.aw_valid <= 1'b0;
        if (run_i && wr_out < MaxPending && chance(hot ? 90 : WritePct)) begin
          pick_burst(burst);
          if (!overlaps(
                  burst, 1'b0
              ) && !(req_o.ar_valid && overlaps_offered(
                  burst, ar_burst
              ))) begin
            for (int i = 0; i <= burst.len; i++) begin
              burst.data[i] = {$urandom, $urandom, $urandom, $urandom};
              burst.strb[i] = chance(70) ? '1 : strb_t'($urandom);
            end
            aw_burst = burst;
            aw_offer = 1'b1;
            req_o.aw_valid <= 1'b1;
            req_o.aw_addr  <= burst.addr;
            req_o.aw_len   <= 4'(burst.len);
          end
        end
      end

      // new read burst, never over a word with a write in flight
      if (!(req_o.ar_valid && !rsp_i.ar_ready)) begin
        req_o.ar_valid <= 1'b0;
        if (run_i && rd_out < MaxPending && chance(hot ? 90 : ReadPct)) begin
          pick_burst(burst);
          if (!overlaps(burst, 1'b1) && !(aw_offer && overlaps_offered(burst, aw_burst))) begin
            ar_burst = burst;
            req_o.ar_valid <= 1'b1;
            req_o.ar_addr  <= burst.addr;
            req_o.ar_len   <= 4'(burst.len);
          end
        end
      end

      // W beats back to back from the queue
      req_o.w_valid <= w_data.size() > 0;
      if (w_data.size() > 0) begin
        req_o.w_data <= w_data[0];
        req_o.w_strb <= w_strb[0];
        req_o.w_last <= w_lastq[0];
      end
      req_o.b_ready <= (wr_out > 0) || chance(50);
      req_o.r_ready <= (rd_out > 0) || chance(50);
    end
  end

  // A burst still offered on AW or AR is not yet in the busy maps.
  function automatic bit overlaps_offered(input burst_t burst, input burst_t offered);
    addr_t last = burst.addr + addr_t'((burst.len + 1) * 16) - 1;
    addr_t offered_last = offered.addr + addr_t'((offered.len + 1) * 16) - 1;
    return burst.addr <= offered_last && last >= offered.addr;
  endfunction

  // Offer a burst in the first cycle after reset.
  task automatic issue_at_reset_release();
    burst_t burst;
    pick_burst(burst);
    burst.len  = 3;
    burst.addr = RegionBase + 40'h100;
    burst.resp = AxiRespOkay;
    for (int i = 0; i <= burst.len; i++) begin
      burst.data[i] = {$urandom, $urandom, $urandom, $urandom};
      burst.strb[i] = '1;
    end
    aw_burst = burst;
    req_o.aw_valid = 1'b1;
    req_o.aw_addr = burst.addr;
    req_o.aw_len = 4'(burst.len);
    burst.addr = RegionBase + 40'h800;
    ar_burst = burst;
    req_o.ar_valid = 1'b1;
    req_o.ar_addr = burst.addr;
    req_o.ar_len = 4'(burst.len);
    first_cycle_issued++;
  endtask

  function automatic int check_region();
    int bad = 0;
    data_t got;
    foreach (shadow[word]) begin
      got = tb.u_mem.read_word(RegionBase + addr_t'(word) * 16);
      if (got != shadow[word]) begin
        if (bad < 4)
          $display(
              "ERROR: port %0d: word %h is %h, expected %h",
              Port,
              RegionBase + addr_t'(word) * 16,
              got,
              shadow[word]
          );
        bad++;
      end
    end
    return bad;
  endfunction

endmodule

module tb;
  import eu_pkg::*;
  import axi_mgr_tb_pkg::*;

  localparam int unsigned TrafficCycles = 20000;
  localparam int unsigned ThroughputCycles = 2000;
  localparam int unsigned LimitCycles = 3000;

  logic clk;
  logic rst_n;
  logic run;
  logic check;
  logic hot;
  int seed;
  int cycles;
  int failures;

  eu_mem_req_t [NumMemPorts-1:0] mem_req;
  eu_mem_rsp_t [NumMemPorts-1:0] mem_rsp;
  eu_axi_req_t axi_req;
  eu_axi_rsp_t axi_rsp;
  client_stats_t stats[NumMemPorts];

  // CLOCK AND WATCHDOG
  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycles++;

  eu_tb_watchdog #(.DefaultLimit(120_000)) u_watchdog (.clk_i(clk));

  // DESIGN AND MEMORY
  eu_axi_mgr u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  // Long latencies let every port reach its limit of bursts in flight.
  eu_tb_axi_mem #(
      .MinLatency  (30),
      .MaxLatency  (200),
      .ReadyPercent(75),
      .ValidPercent(75)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  // CLIENTS
  for (genvar p = 0; p < NumMemPorts; p++) begin : g_client
    axi_mgr_client #(
        .Port    (p),
        .WritePct((p == 0) ? 4 : 1),
        .ReadPct (1)
    ) u_client (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .run_i  (run),
        .check_i(check),
        .hot_i  (hot),
        .req_o  (mem_req[p]),
        .rsp_i  (mem_rsp[p]),
        .stats_o(stats[p])
    );
  end

  function automatic int outstanding_limit();
    return int'(EuCfgDefault.MemOutstanding);
  endfunction

  // RING WRITER PRIORITY
  int ring_wins;
  int ring_violations;
  int ring_outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_outstanding = 0;
    end else begin
      logic ring_eligible;
      logic other_granted;
      ring_eligible = mem_req[MemRingWr].aw_valid && ring_outstanding < outstanding_limit();
      if (mem_req[MemRingWr].aw_valid && mem_rsp[MemRingWr].aw_ready) ring_outstanding++;
      if (mem_rsp[MemRingWr].b_valid && mem_req[MemRingWr].b_ready) ring_outstanding--;
      other_granted = 1'b0;
      for (int p = 1; p < NumMemPorts; p++) begin
        if (mem_req[p].aw_valid && mem_rsp[p].aw_ready) other_granted = 1'b1;
      end
      if (ring_eligible && other_granted) ring_violations++;
      if (mem_req[MemRingWr].aw_valid && mem_rsp[MemRingWr].aw_ready) begin
        for (int p = 1; p < NumMemPorts; p++) begin
          if (mem_req[p].aw_valid) begin
            ring_wins++;
            break;
          end
        end
      end
    end
  end

  // RESPONSE LATENCY
  // B and R pass the manager's skid buffer and then a register per port, so a response
  // reaches its port two cycles after its AXI handshake at the earliest.
  localparam int unsigned ResponseLatency = 2;

  int now;
  int r_taken_at[$];
  int b_taken_at[$];
  int r_latency_min;
  int b_latency_min;
  int latency_errors;

  initial begin
    now = 0;
    r_latency_min = -1;
    b_latency_min = -1;
    latency_errors = 0;
  end

  function automatic void check_latency(input int taken_at, inout int latency_min);
    int latency;
    latency = now - taken_at;
    if (latency < int'(ResponseLatency)) latency_errors++;
    if (latency_min < 0 || latency < latency_min) latency_min = latency;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_taken_at.delete();
      b_taken_at.delete();
    end else begin
      now++;
      for (int p = 0; p < NumMemPorts; p++) begin
        if (mem_rsp[p].r_valid && mem_req[p].r_ready && r_taken_at.size() > 0)
          check_latency(r_taken_at.pop_front(), r_latency_min);
        if (mem_rsp[p].b_valid && mem_req[p].b_ready && b_taken_at.size() > 0)
          check_latency(b_taken_at.pop_front(), b_latency_min);
      end
      if (axi_rsp.r_valid && axi_req.r_ready) r_taken_at.push_back(now);
      if (axi_rsp.b_valid && axi_req.b_ready) b_taken_at.push_back(now);
    end
  end

  // TOTALS
  function automatic int sum_w_beats();
    int sum = 0;
    foreach (stats[p]) sum += stats[p].w_beats;
    return sum;
  endfunction

  function automatic int sum_r_beats();
    int sum = 0;
    foreach (stats[p]) sum += stats[p].r_beats;
    return sum;
  endfunction

  function automatic bit all_idle();
    bit idle = 1'b1;
    foreach (stats[p]) idle &= stats[p].busy == 0;
    return idle && !axi_req.aw_valid && !axi_req.ar_valid && !axi_req.w_valid
           && u_mem.total_outstanding() == 0;
  endfunction

  task automatic fail(input string what);
    $display("ERROR: %s", what);
    failures++;
  endtask

  // STIMULUS AND CHECKS
  initial begin
    int w_beats_base;
    int r_beats_base;
    int mem_w_base;
    int mem_r_base;
    int reset_at;
    int w_beats_window;
    int r_beats_window;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    failures = 0;
    run = 1'b0;
    check = 1'b0;
    hot = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    run   <= 1'b1;

    // traffic, then a core reset in mid-traffic
    reset_at = TrafficCycles / 4 + ($urandom % 1000);
    repeat (reset_at) @(posedge clk);
    if (u_mem.total_outstanding() == 0) fail("no traffic in flight at the reset");
    @(negedge clk);
    $display("core reset at cycle %0d with %0d bursts in flight", cycles,
             u_mem.total_outstanding());
    rst_n = 1'b0;
    run   = 1'b0;
    repeat (3) @(posedge clk);

    // access in the first cycle after reset
    // The unit leaves reset on the first edge after rst_ni rises (specification, Clocks and
    // resets), and its ready outputs mean nothing before that edge, so the access follows it.
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    g_client[3].u_client.issue_at_reset_release();
    g_client[0].u_client.issue_at_reset_release();
    w_beats_base = sum_w_beats();
    r_beats_base = sum_r_beats();
    mem_w_base   = u_mem.wr_beats;
    mem_r_base   = u_mem.rd_beats;
    @(posedge clk);
    if (!(mem_req[3].aw_valid && mem_req[3].ar_valid)) fail("first-cycle access not presented");
    run <= 1'b1;
    repeat (TrafficCycles) @(posedge clk);

    // Every port at its limit: with twelve ports the random traffic alone does not always fill
    // each one, so all clients issue back to back against a memory that answers late.
    u_mem.set_timing(300, 400, 100, 100);
    hot <= 1'b1;
    repeat (LimitCycles) @(posedge clk);

    // throughput with every port busy and a memory that never waits
    u_mem.set_timing(1, 4, 100, 100);
    hot <= 1'b1;
    repeat (200) @(posedge clk);
    w_beats_window = u_mem.wr_beats;
    r_beats_window = u_mem.rd_beats;
    repeat (ThroughputCycles) @(posedge clk);
    $display("throughput: %0d W beats and %0d R beats in %0d cycles",
             u_mem.wr_beats - w_beats_window, u_mem.rd_beats - r_beats_window, ThroughputCycles);
    hot <= 1'b0;

    // drain
    run <= 1'b0;
    repeat (20) @(posedge clk);
    while (!all_idle()) @(posedge clk);
    repeat (5) @(posedge clk);

    // beat accounting after the reset
    if (sum_w_beats() - w_beats_base != u_mem.wr_beats - mem_w_base)
      fail($sformatf(
           "W beats: clients sent %0d, memory took %0d",
           sum_w_beats() - w_beats_base,
           u_mem.wr_beats - mem_w_base
           ));
    if (sum_r_beats() - r_beats_base != u_mem.rd_beats - mem_r_base)
      fail($sformatf(
           "R beats: memory sent %0d, clients took %0d",
           u_mem.rd_beats - mem_r_base,
           sum_r_beats() - r_beats_base
           ));

    // memory image
    check = 1'b1;
    repeat (2) @(posedge clk);

    // per-port results
    foreach (stats[p]) begin
      $display("port %0d: %0d bursts, %0d error responses, max in flight %0d writes %0d reads", p,
               stats[p].bursts, stats[p].error_resps, stats[p].wr_max, stats[p].rd_max);
      failures += stats[p].errors;
      if (stats[p].wr_max != outstanding_limit() || stats[p].rd_max != outstanding_limit())
        fail($sformatf(
             "port %0d: in-flight maximum %0d/%0d, expected exactly %0d",
             p,
             stats[p].wr_max,
             stats[p].rd_max,
             outstanding_limit()
             ));
      if (stats[p].error_resps == 0) fail($sformatf("port %0d saw no error response", p));
      if (stats[p].region_words != 1024) fail($sformatf("port %0d: region not compared", p));
      if (stats[p].region_bad != 0)
        fail($sformatf("port %0d: %0d words wrong in memory", p, stats[p].region_bad));
    end

    $display("ring writer won %0d contended grants, %0d priority violations", ring_wins,
             ring_violations);
    if (ring_violations != 0 || ring_wins == 0) fail("ring writer priority not observed");
    if (stats[3].first_issued != 1 || stats[0].first_issued != 1)
      fail("first-cycle accesses not issued");

    $display("response latency: R %0d, B %0d cycles at the least", r_latency_min, b_latency_min);
    if (latency_errors != 0 || r_latency_min != int'(ResponseLatency)
        || b_latency_min != int'(ResponseLatency))
      fail($sformatf("%0d responses faster than %0d cycles", latency_errors, ResponseLatency));

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d failures", failures);
    $finish;
  end

endmodule
