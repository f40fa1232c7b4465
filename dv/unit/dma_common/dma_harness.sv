// Host, job sequencer and output producers around eu_dma, checked byte by byte in memory.
module dma_harness
  import eu_pkg::*;
();

  localparam int MaxJobs = 16;

  // CASE
  function automatic int plusarg_or(input string name, input int fallback);
    int value;
    return $value$plusargs({name, "=%d"}, value) ? value : fallback;
  endfunction

  bit fetch_error = 1'(plusarg_or("fetch_error", 0));  // fail one descriptor fetch, then clear it
  bit refetch_error = 1'(plusarg_or("refetch_error", 0));  // and fail its first refetch as well
  int num_jobs = plusarg_or("jobs", 10);
  int ring_count = plusarg_or("ring_count", 4);
  int reset_job = plusarg_or("reset_job", -1);  // core reset in the middle of this job
  bit llr_errors = 1'(plusarg_or(
      "llr_errors", 0
  ));  // refuse LLR words in most jobs, not only job 3
  bit withdraw = 1'(plusarg_or("withdraw", 0));  // aborted jobs discard a stalled item

  localparam addr_t RingBase = 40'h00_0010_0000;
  localparam addr_t OutBase = 40'h00_0100_0000;
  localparam int WatchdogCycles = 400000;
  localparam int Slack = 48;  // bytes past each buffer that must stay untouched

  typedef struct {
    addr_t       llr_addr;
    addr_t       cir_addr;
    addr_t       stats_addr;
    addr_t       snap_addr;
    addr_t       scratch_addr;
    logic [31:0] llr_size;
    logic [31:0] cir_size;
    logic [31:0] stats_size;
    logic [31:0] snap_size;
    logic [31:0] scratch_size;
  } host_desc_t;

  // CLOCK, RESET, WATCHDOG
  logic        clk;
  logic        rst_n;
  logic [63:0] cycle;
  int          failures;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 1;
  end

  eu_tb_watchdog #(.DefaultLimit(WatchdogCycles)) u_watchdog (.clk_i(clk));

  // DESIGN AND MEMORY
  logic          [15:0] desc_tail;
  logic          [15:0] desc_head;
  logic                 desc_clear;
  logic                 desc_valid;
  eu_desc_t             desc;
  logic                 desc_take;
  logic                 desc_error;
  logic                 desc_failed;
  eu_job_t              job;
  logic                 job_active;
  eu_llr_beat_t         llr;
  logic                 llr_ready;
  eu_cir_entry_t        cir;
  logic                 cir_ready;
  logic                 stats_valid;
  eu_blk_stats_t        stats;
  logic                 stats_ready;
  logic                 snap_valid;
  logic          [63:0] snap_data;
  logic                 snap_ready;
  logic                 cpl_valid;
  logic                 cpl_ready;
  eu_cpl_t              cpl;
  logic                 cpl_done;
  eu_mem_req_t   [ 1:0] mem_req;
  eu_mem_rsp_t   [ 1:0] mem_rsp;

  eu_dma u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cycle_i      (cycle),
      .desc_base_i  (RingBase),
      .desc_count_i (16'(ring_count)),
      .desc_tail_i  (desc_tail),
      .desc_head_o  (desc_head),
      .desc_clear_i (desc_clear),
      .desc_valid_o (desc_valid),
      .desc_o       (desc),
      .desc_take_i  (desc_take),
      .desc_error_o (desc_error),
      .desc_failed_o(desc_failed),
      .job_i        (job),
      .job_active_i (job_active),
      .llr_i        (llr),
      .llr_ready_o  (llr_ready),
      .cir_i        (cir),
      .cir_ready_o  (cir_ready),
      .stats_valid_i(stats_valid),
      .stats_i      (stats),
      .stats_ready_o(stats_ready),
      .snap_valid_i (snap_valid),
      .snap_data_i  (snap_data),
      .snap_ready_o (snap_ready),
      .cpl_valid_i  (cpl_valid),
      .cpl_ready_o  (cpl_ready),
      .cpl_i        (cpl),
      .cpl_done_o   (cpl_done),
      .rd_req_o     (mem_req[0]),
      .rd_rsp_i     (mem_rsp[0]),
      .wr_req_o     (mem_req[1]),
      .wr_rsp_i     (mem_rsp[1])
  );

`ifdef EU_DMA_THROUGH_MGR
  // The two ports reach memory through eu_axi_mgr, the others stay idle.
  eu_mem_req_t [NumMemPorts-1:0] mgr_req;
  eu_mem_rsp_t [NumMemPorts-1:0] mgr_rsp;
  eu_axi_req_t                   axi_req;
  eu_axi_rsp_t                   axi_rsp;

  always_comb begin
    mgr_req           = '0;
    mgr_req[MemDmaRd] = mem_req[0];
    mgr_req[MemDmaWr] = mem_req[1];
    mem_rsp[0]        = mgr_rsp[MemDmaRd];
    mem_rsp[1]        = mgr_rsp[MemDmaWr];
  end

  eu_axi_mgr u_mgr (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(mgr_req),
      .mem_rsp_o(mgr_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  eu_tb_axi_mem #(
      .MinLatency  (2),
      .MaxLatency  (90),
      .ReadyPercent(70),
      .ValidPercent(60)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );
`else
  // The DMA offers a burst's AW two cycles after taking it, once the first beat has been read
  // from its shared stream buffer, and the port model checks that W then runs back to back.
  eu_tb_mem_port #(
      .NumPorts    (2),
      .MinLatency  (2),
      .MaxLatency  (90),
      .ReadyPercent(70),
      .ValidPercent(60)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp)
  );
`endif

  // HELPERS
  function automatic logic [7:0] pattern(input addr_t addr);
    return 8'(addr * 7) ^ 8'(addr >> 8) ^ 8'h5a;
  endfunction

  function automatic addr_t desc_addr(input int index);
    return RingBase + addr_t'(index) * 128;
  endfunction

  task automatic fill_pattern(input addr_t addr, input int count);
    for (int i = 0; i < count; i++) u_mem.write_byte(addr + addr_t'(i), pattern(addr + addr_t'(i)));
  endtask

  function automatic logic [63:0] read_le(input addr_t addr, input int bytes);
    logic [63:0] value = '0;
    for (int i = 0; i < bytes; i++) value[8*i+:8] = u_mem.read_byte(addr + addr_t'(i));
    return value;
  endfunction

  task automatic write_le(input addr_t addr, input logic [63:0] value, input int bytes);
    for (int i = 0; i < bytes; i++) u_mem.write_byte(addr + addr_t'(i), value[8*i+:8]);
  endtask

  task automatic fail(input string what);
    $display("ERROR: %s (cycle %0d)", what, cycle);
    failures++;
  endtask

  // JOBS
  host_desc_t jobs[MaxJobs];
  byte unsigned llr_bytes[MaxJobs][$];
  int llr_beat_counts[MaxJobs][$];
  logic [63:0] snap_words[MaxJobs][$];
  eu_blk_stats_t stats_records[MaxJobs][$];
  eu_cir_entry_t cir_records[MaxJobs][$];
  logic [2:0] job_enables[MaxJobs];
  eu_cpl_t job_cpl[MaxJobs];
  addr_t err_low[MaxJobs][$];  // write error ranges in the LLR buffer
  addr_t err_high[MaxJobs][$];
  logic [1:0] err_resp[MaxJobs][$];

  task automatic make_job(input int k);
    host_desc_t    d;
    int            total;
    int            count;
    int            entries;
    bit            aborted;
    addr_t         region;
    data_t         word;
    eu_cir_entry_t entry;
    eu_blk_stats_t record;

    region         = OutBase + addr_t'(k) * 40'h10000;
    d.llr_addr     = region + addr_t'(($urandom % 16) * 16);
    d.cir_addr     = region + 40'h4000 + addr_t'(($urandom % 16) * 16);
    d.stats_addr   = region + 40'h8000 + addr_t'(($urandom % 16) * 16);
    d.snap_addr    = region + 40'hc000 + addr_t'(($urandom % 16) * 16);
    d.scratch_addr = 40'h20_0000_0000 + addr_t'(k) * 40'h100000;
    d.scratch_size = $urandom;

    // Job 1 keeps its whole LLR stream under withdraw, because it is the job that overflows.
    aborted        = (k != 3) && !(withdraw && k == 1) && (($urandom % (withdraw ? 2 : 5)) == 0);

    // LLRs, mostly whole words, with a short word now and then
    total          = (k == 3) ? 1000 + ($urandom % 2000) : 200 + ($urandom % 3000);
    llr_bytes[k].delete();
    llr_beat_counts[k].delete();
    while (total > 0) begin
      count = (($urandom % 4) == 0) ? 1 + ($urandom % 16) : 16;
      if (count > total) count = total;
      llr_beat_counts[k].push_back(count);
      for (int i = 0; i < count; i++) llr_bytes[k].push_back(byte'($urandom));
      total -= count;
    end

    // An aborted job stops its LLR stream early, without a last beat.
    if (aborted) begin
      count = llr_beat_counts[k].size() / 2;
      while (llr_beat_counts[k].size() > count) begin
        total = llr_beat_counts[k].pop_back();
        repeat (total) void'(llr_bytes[k].pop_back());
      end
    end
    if (k == 1 || (k != 3 && ($urandom % 4) == 0))
      d.llr_size = 32'(llr_bytes[k].size() / 2 + ($urandom % 40));
    else d.llr_size = 32'(llr_bytes[k].size() + ($urandom % 64));

    // CIR entries
    entries = $urandom % 40;
    cir_records[k].delete();
    for (int i = 0; i < entries; i++) begin
      entry.valid   = 1'b1;
      entry.ch      = 3'($urandom);
      entry.delay   = 14'($urandom);
      entry.gain_re = $urandom;
      entry.gain_im = $urandom;
      entry.last    = (i == entries - 1);
      cir_records[k].push_back(entry);
    end
    d.cir_size = (($urandom % 4) == 0) ? 32'($urandom % 300) : 32'(entries * 16 + ($urandom % 20));

    // statistics
    entries = $urandom % 12;
    stats_records[k].delete();
    for (int i = 0; i < entries; i++) begin
      record = eu_blk_stats_t'($bits(eu_blk_stats_t)'({$urandom, $urandom, $urandom, $urandom,
                                                       $urandom, $urandom, $urandom, $urandom}));
      stats_records[k].push_back(record);
    end
    d.stats_size = (($urandom % 4) == 0) ? 32'($urandom % 400)
                                         : 32'(entries * 64 + ($urandom % 60));

    // snapshot
    entries = $urandom % 70;
    snap_words[k].delete();
    for (int i = 0; i < entries; i++) snap_words[k].push_back({$urandom, $urandom});
    d.snap_size = (($urandom % 4) == 0) ? 32'($urandom % 300) : 32'(entries * 8 + ($urandom % 20));

    jobs[k] = d;
    job_enables[k] = (($urandom % 5) == 0) ? 3'($urandom) : 3'b111;

    job_cpl[k] = '0;
    job_cpl[k].tag = job_tag_t'(k);
    job_cpl[k].status = aborted ? StatusAborted : StatusOk;
    job_cpl[k].ratio = {4'd1, $urandom};
    job_cpl[k].t_pre = {$urandom, $urandom};
    job_cpl[k].t_post = {$urandom, $urandom};
    job_cpl[k].blocks = 16'($urandom);
    job_cpl[k].post_cycle = {$urandom, $urandom};
    job_cpl[k].chan_mask = 8'($urandom);

    // Job 3 sees SLVERR on one 256-byte chunk of its LLR buffer.
    err_low[k].delete();
    err_high[k].delete();
    err_resp[k].delete();
    if (!fetch_error && k == 3 && d.llr_size > 600) begin
      region = (d.llr_addr + 40'h100) & ~addr_t'(40'hff);
      err_low[k].push_back(region);
      err_high[k].push_back(region + 40'hff);
      err_resp[k].push_back(AxiRespSlvErr);
      job_cpl[k].status = StatusOk;
    end

    // With llr_errors most other jobs also lose one word in the middle of their LLRs, and some
    // a second one anywhere in the buffer.
    total = (llr_bytes[k].size() < int'(d.llr_size)) ? llr_bytes[k].size() : int'(d.llr_size);
    if (llr_errors && k != 3 && total >= 600 && ($urandom % 4) != 0) begin
      count = 1 + int'(($urandom % 3) == 0);
      for (int i = 0; i < count; i++) begin
        if (i == 0) region = d.llr_addr + addr_t'(16 * (16 + $urandom % ((total - 512) / 16)));
        else region = d.llr_addr + addr_t'(16 * ($urandom % (total / 16)));
        err_low[k].push_back(region);
        err_high[k].push_back(region + 40'hf);
        err_resp[k].push_back((($urandom % 2) == 0) ? AxiRespSlvErr : AxiRespDecErr);
      end
    end

    fill_pattern(d.llr_addr, int'(d.llr_size) + Slack);
    fill_pattern(d.cir_addr, int'(d.cir_size) + Slack);
    fill_pattern(d.stats_addr, int'(d.stats_size) + Slack);
    fill_pattern(d.snap_addr, int'(d.snap_size) + Slack);
  endtask

  int ring_index[MaxJobs];

  task automatic post_desc(input int k, input int index);
    addr_t a;
    ring_index[k] = index;
    a = desc_addr(index);
    write_le(a + 40'h00, 64'(jobs[k].llr_addr), 8);
    write_le(a + 40'h08, 64'(jobs[k].cir_addr), 8);
    write_le(a + 40'h10, 64'(jobs[k].stats_addr), 8);
    write_le(a + 40'h18, 64'(jobs[k].snap_addr), 8);
    write_le(a + 40'h20, 64'(jobs[k].scratch_addr), 8);
    write_le(a + 40'h28, 64'(jobs[k].llr_size), 4);
    write_le(a + 40'h2c, 64'(jobs[k].cir_size), 4);
    write_le(a + 40'h30, 64'(jobs[k].stats_size), 4);
    write_le(a + 40'h34, 64'(jobs[k].snap_size), 4);
    write_le(a + 40'h38, 64'(jobs[k].scratch_size), 4);
    write_le(a + 40'h3c, 64'hdead_beef, 4);
    fill_pattern(a + 40'h40, 64);
  endtask

  // MEMORY TRAFFIC MONITOR
  int           out_in_flight;
  int           wb_in_flight;
  int           wb_b_count;
  logic  [63:0] wb_b_cycle;
  logic  [63:0] wb_aw_cycle;
  logic  [63:0] last_out_b_cycle;
  int           fetch_in_flight;
  int           fetches_started;
  int           fetches_done;
  int           fetches_failed;
  int           wb_failed = 0;
  int           failed_pulses = 0;
  bit           failed_last = 1'b0;
  bit           fetch_bad;
  int           takes;
  int           done_count;
  int           llr_offered_cycles;
  int           llr_taken;
  bit           resp_kind          [      $];  // 1 for a write-back
  addr_t        resp_addr          [      $];
  int           resp_beats         [      $];

  // LLR bursts of each job in B order, with their responses
  addr_t        llr_log_addr       [MaxJobs]                        [$];
  int           llr_log_beats      [MaxJobs]                        [$];
  logic  [ 1:0] llr_log_resp       [MaxJobs]                        [$];

  task automatic log_llr_response(input addr_t addr, input int beats, input logic [1:0] resp);
    for (int j = 0; j < num_jobs; j++) begin
      if (addr >= jobs[j].llr_addr && addr < jobs[j].llr_addr + addr_t'(jobs[j].llr_size + Slack))
      begin
        llr_log_addr[j].push_back(addr);
        llr_log_beats[j].push_back(beats);
        llr_log_resp[j].push_back(resp);
      end
    end
  endtask

  function automatic bit in_ring(input addr_t addr);
    return addr >= RingBase && addr < RingBase + addr_t'(ring_count) * 128;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_in_flight   = 0;
      wb_in_flight    = 0;
      fetch_in_flight = 0;
      fetch_bad       = 1'b0;
      fetches_started = takes + fetches_failed;
      wb_b_count      = done_count;
      resp_kind.delete();
      resp_addr.delete();
      resp_beats.delete();
    end else begin
      if (mem_req[1].aw_valid && mem_rsp[1].aw_ready) begin
        resp_addr.push_back(mem_req[1].aw_addr);
        resp_beats.push_back(int'(mem_req[1].aw_len) + 1);
        if (in_ring(mem_req[1].aw_addr)) begin
          if (mem_req[1].aw_addr[6:0] != 7'h40 || mem_req[1].aw_len != 4'd3)
            fail("write-back burst not at offset 0x40 or not four beats");
          if (out_in_flight != 0) fail("write-back issued with output writes outstanding");
          wb_in_flight++;
          wb_aw_cycle = cycle;
          resp_kind.push_back(1'b1);
        end else begin
          if (wb_in_flight != 0) fail("output write issued while a write-back is outstanding");
          out_in_flight++;
          resp_kind.push_back(1'b0);
        end
      end
      if (mem_rsp[1].b_valid && mem_req[1].b_ready) begin
        if (resp_kind.size() == 0) begin
          fail("B with nothing outstanding");
        end else if (resp_kind.pop_front()) begin
          void'(resp_addr.pop_front());
          void'(resp_beats.pop_front());
          wb_in_flight--;
          wb_b_count++;
          wb_b_cycle = cycle;
          if (mem_rsp[1].b_resp != AxiRespOkay) wb_failed++;
        end else begin
          log_llr_response(resp_addr.pop_front(), resp_beats.pop_front(), mem_rsp[1].b_resp);
          out_in_flight--;
          last_out_b_cycle = cycle;
        end
      end
      if (mem_req[0].ar_valid && mem_rsp[0].ar_ready) begin
        fetch_in_flight++;
        fetches_started++;
        if (mem_req[0].ar_len != 4'd3 || !in_ring(mem_req[0].ar_addr))
          fail("descriptor fetch not four beats inside the ring");
      end
      if (mem_rsp[0].r_valid && mem_req[0].r_ready) begin
        if (mem_rsp[0].r_resp != AxiRespOkay) fetch_bad = 1'b1;
        if (mem_rsp[0].r_last) begin
          fetch_in_flight--;
          fetches_done++;
          if (fetch_bad) fetches_failed++;
          fetch_bad = 1'b0;
        end
      end
      if (desc_take) takes++;
      if (llr.valid) llr_offered_cycles++;
      if (llr.valid && llr_ready) llr_taken++;
      if (cpl_done) begin
        done_count++;
        if (wb_b_count != done_count) fail("cpl_done_o without its own write-back response");
        if (!(wb_b_cycle < cycle)) fail("cpl_done_o not after the write-back response");
        if (out_in_flight != 0 || wb_in_flight != 0) fail("cpl_done_o with writes outstanding");
      end
      if (fetches_started - fetches_failed - takes > 2)
        fail("more than two descriptors fetched ahead");
      // one failure pulse per refused fetch or write-back, in the cycle desc_error_o rises
      if (desc_failed) begin
        failed_pulses++;
        if (failed_last) fail("desc_failed_o high for more than one cycle");
        if (!desc_error) fail("desc_failed_o without desc_error_o");
      end
      failed_last = desc_failed;
    end
  end

  // OUTPUT PRODUCERS
  // With withdraw set, a producer of an aborted job offers its items back to back and drops the
  // first one that eu_dma stalls, and every item after it, as the combiner and eu_omp_cir discard
  // what is not yet taken when the abort comes. The dropped items leave the expected memory image.
  int withdrawn[4];

  function automatic bit withdraws(input int k);
    return withdraw && job_cpl[k].status == StatusAborted;
  endfunction

  task automatic drive_llr(input int k);
    int pos = 0;
    int n;
    for (int b = 0; b < llr_beat_counts[k].size(); b++) begin
      @(negedge clk);
      while (($urandom % 4) == 0) @(negedge clk);
      n = llr_beat_counts[k][b];
      llr.valid = 1'b1;
      llr.data = '0;
      for (int i = 0; i < n; i++) llr.data[8*i+:8] = llr_bytes[k][pos+i];
      llr.count = 5'(n);
      llr.last  = (b == llr_beat_counts[k].size() - 1) && job_cpl[k].status != StatusAborted;
      @(posedge clk);
      if (!llr_ready && withdraws(k)) begin
        @(negedge clk);
        llr = '0;
        while (llr_bytes[k].size() > pos) void'(llr_bytes[k].pop_back());
        while (llr_beat_counts[k].size() > b) void'(llr_beat_counts[k].pop_back());
        withdrawn[0]++;
        break;
      end
      pos += n;
      while (!llr_ready) @(posedge clk);
      @(negedge clk);
      llr = '0;
    end
  endtask

  task automatic drive_cir(input int k);
    for (int i = 0; i < cir_records[k].size(); i++) begin
      @(negedge clk);
      if (!withdraws(k)) repeat ($urandom % 20) @(negedge clk);
      cir = cir_records[k][i];
      @(posedge clk);
      if (!cir_ready && withdraws(k)) begin
        @(negedge clk);
        cir = '0;
        while (cir_records[k].size() > i) void'(cir_records[k].pop_back());
        withdrawn[1]++;
        break;
      end
      while (!cir_ready) @(posedge clk);
      @(negedge clk);
      cir = '0;
    end
  endtask

  task automatic drive_stats(input int k);
    for (int i = 0; i < stats_records[k].size(); i++) begin
      @(negedge clk);
      if (!withdraws(k)) repeat ($urandom % 60) @(negedge clk);
      stats       = stats_records[k][i];
      stats_valid = 1'b1;
      @(posedge clk);
      if (!stats_ready && withdraws(k)) begin
        @(negedge clk);
        stats_valid = 1'b0;
        while (stats_records[k].size() > i) void'(stats_records[k].pop_back());
        withdrawn[2]++;
        break;
      end
      while (!stats_ready) @(posedge clk);
      @(negedge clk);
      stats_valid = 1'b0;
    end
  endtask

  task automatic drive_snap(input int k);
    for (int i = 0; i < snap_words[k].size(); i++) begin
      @(negedge clk);
      if (!withdraws(k)) repeat ($urandom % 8) @(negedge clk);
      snap_data  = snap_words[k][i];
      snap_valid = 1'b1;
      @(posedge clk);
      if (!snap_ready && withdraws(k)) begin
        @(negedge clk);
        snap_valid = 1'b0;
        while (snap_words[k].size() > i) void'(snap_words[k].pop_back());
        withdrawn[3]++;
        break;
      end
      while (!snap_ready) @(posedge clk);
      @(negedge clk);
      snap_valid = 1'b0;
    end
  endtask

  // EXPECTED MEMORY
  task automatic check_bytes(input string what, input addr_t addr, input byte unsigned want[$]);
    int bad = 0;
    logic [7:0] got;
    for (int i = 0; i < want.size(); i++) begin
      got = u_mem.read_byte(addr + addr_t'(i));
      if (got != want[i]) begin
        if (bad < 4)
          $display(
              "ERROR: %s byte %0d at %h is %h, expected %h",
              what,
              i,
              addr + addr_t'(i),
              got,
              want[i]
          );
        bad++;
      end
    end
    if (bad != 0) fail($sformatf("%s: %0d bytes wrong", what, bad));
  endtask

  task automatic check_job(input int k);
    host_desc_t          d;
    byte unsigned        want          [$];
    int                  kept;
    int                  records;
    logic         [ 7:0] flags;
    logic         [ 3:0] status;
    logic         [63:0] value;
    logic         [63:0] done_cycle;
    addr_t               a;
    bit                  out_error;
    int                  llr_total;
    int                  llr_in_memory;
    int                  offset;
    bit                  refused;
    int                  cir_kept;
    int                  stats_kept;
    int                  snap_kept;

    d = jobs[k];
    flags = '0;
    out_error = 1'b0;

    // LLRs, cut at the buffer size
    llr_total = llr_bytes[k].size();
    kept = (llr_total < int'(d.llr_size)) ? llr_total : int'(d.llr_size);
    if (llr_total > int'(d.llr_size)) flags[4] = 1'b1;

    // LLR bursts in B order must tile the buffer from its start. The bytes of a refused burst
    // keep their old contents, and the count in memory stops at the first refused burst.
    llr_in_memory = 0;
    offset = 0;
    refused = 1'b0;
    foreach (llr_log_addr[k][i]) begin
      if (llr_log_addr[k][i] != d.llr_addr + addr_t'(offset))
        fail($sformatf(
             "job %0d LLR burst %0d at %h, expected %h",
             k,
             i,
             llr_log_addr[k][i],
             d.llr_addr + addr_t'(offset)
             ));
      offset += 16 * llr_log_beats[k][i];
      if (llr_log_resp[k][i] != AxiRespOkay) begin
        out_error = 1'b1;
        refused   = 1'b1;
      end else if (!refused) begin
        llr_in_memory = (offset < kept) ? offset : kept;
      end
    end
    if (offset < kept)
      fail($sformatf("job %0d LLR bursts cover %0d of %0d bytes", k, offset, kept));
    if (llr_in_memory < kept) llr_cut_jobs++;
    if (err_low[k].size() != 0)
      $display(
          "job %0d: %0d of %0d LLR bytes ahead of the first refused burst", k, llr_in_memory, kept
      );

    want.delete();
    for (int i = 0; i < int'(d.llr_size) + Slack; i++) begin
      a = d.llr_addr + addr_t'(i);
      if (i < kept && !in_refused_llr_burst(k, a)) want.push_back(llr_bytes[k][i]);
      else want.push_back(pattern(a));
    end
    check_bytes($sformatf("job %0d LLR", k), d.llr_addr, want);
    if (flags[4]) overflow_jobs++;
    if (out_error) error_jobs++;
    if (job_cpl[k].status == StatusAborted) aborted_jobs++;

    // CIR entries, whole records only
    cir_kept = 0;
    if (job_enables[k][0]) begin
      records  = int'(d.cir_size) / 16;
      cir_kept = (cir_records[k].size() < records) ? cir_records[k].size() : records;
      if (cir_records[k].size() > records) flags[5] = 1'b1;
    end
    want.delete();
    for (int i = 0; i < int'(d.cir_size) + Slack; i++) begin
      a = d.cir_addr + addr_t'(i);
      if (i / 16 < cir_kept) want.push_back(cir_byte(cir_records[k][i/16], i % 16));
      else want.push_back(pattern(a));
    end
    check_bytes($sformatf("job %0d CIR", k), d.cir_addr, want);

    // statistics records
    stats_kept = 0;
    if (job_enables[k][1]) begin
      records = int'(d.stats_size) / 64;
      stats_kept = (stats_records[k].size() < records) ? stats_records[k].size() : records;
      if (stats_records[k].size() > records) flags[6] = 1'b1;
    end
    want.delete();
    for (int i = 0; i < int'(d.stats_size) + Slack; i++) begin
      a = d.stats_addr + addr_t'(i);
      if (i / 64 < stats_kept) want.push_back(stats_byte(stats_records[k][i/64], i % 64));
      else want.push_back(pattern(a));
    end
    check_bytes($sformatf("job %0d statistics", k), d.stats_addr, want);

    // snapshot words
    snap_kept = 0;
    if (job_enables[k][2]) begin
      records   = int'(d.snap_size) / 8;
      snap_kept = (snap_words[k].size() < records) ? snap_words[k].size() : records;
      if (snap_words[k].size() > records) flags[7] = 1'b1;
    end
    want.delete();
    for (int i = 0; i < int'(d.snap_size) + Slack; i++) begin
      a = d.snap_addr + addr_t'(i);
      if (i / 8 < snap_kept) want.push_back(snap_words[k][i/8][8*(i%8)+:8]);
      else want.push_back(pattern(a));
    end
    check_bytes($sformatf("job %0d snapshot", k), d.snap_addr, want);

    // completion record
    a = desc_addr(ring_index[k]) + 40'h40;
    status = (job_cpl[k].status == StatusOk && out_error) ? StatusAxiError : job_cpl[k].status;
    value = read_le(a, 1);
    if (value[3:0] != status)
      fail($sformatf("job %0d status %0d, expected %0d", k, value[3:0], status));
    if (value[7:4] != flags[7:4])
      fail($sformatf("job %0d flags %b, expected %b", k, value[7:4], flags[7:4]));
    if (read_le(a + 1, 1) != 64'(job_cpl[k].chan_mask)) fail($sformatf("job %0d channel mask", k));
    if (read_le(a + 2, 2) != 64'(job_cpl[k].blocks)) fail($sformatf("job %0d blocks", k));
    if (read_le(a + 4, 4) != 64'(snap_kept * 8)) fail($sformatf("job %0d snapshot bytes", k));
    if (read_le(a + 8, 8) != 64'(job_cpl[k].ratio)) fail($sformatf("job %0d ratio", k));
    if (read_le(a + 16, 8) != 64'(job_cpl[k].t_pre)) fail($sformatf("job %0d t_pre", k));
    if (read_le(a + 24, 8) != 64'(job_cpl[k].t_post)) fail($sformatf("job %0d t_post", k));
    if (read_le(a + 32, 4) != 64'(llr_total)) fail($sformatf("job %0d LLR count", k));
    value = read_le(a + 36, 4);
    if (value != 64'(llr_in_memory))
      fail($sformatf("job %0d LLR bytes %0d, expected %0d", k, value, llr_in_memory));
    if (read_le(a + 40, 4) != 64'(cir_kept * 16)) fail($sformatf("job %0d CIR bytes", k));
    if (read_le(a + 44, 4) != 64'(stats_kept * 64)) fail($sformatf("job %0d statistics bytes", k));
    if (read_le(a + 48, 8) != job_cpl[k].post_cycle) fail($sformatf("job %0d post cycle", k));
    done_cycle = read_le(a + 56, 8);
    if (done_cycle > wb_aw_cycle || done_cycle < last_out_b_cycle)
      fail($sformatf(
           "job %0d completion cycle %0d outside [%0d, %0d]",
           k,
           done_cycle,
           last_out_b_cycle,
           wb_aw_cycle
           ));
    if (read_le(desc_addr(ring_index[k]) + 40'h3c, 4) != 64'hdead_beef)
      fail($sformatf("job %0d host half of the descriptor overwritten", k));
  endtask

  function automatic bit in_refused_llr_burst(input int k, input addr_t a);
    foreach (llr_log_addr[k][i]) begin
      if (llr_log_resp[k][i] != AxiRespOkay && a >= llr_log_addr[k][i]
          && a < llr_log_addr[k][i] + addr_t'(16 * llr_log_beats[k][i]))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [7:0] cir_byte(input eu_cir_entry_t e, input int i);
    logic [127:0] rec = '0;
    rec[31:0]  = e.gain_re;
    rec[63:32] = e.gain_im;
    rec[79:64] = 16'(e.delay);
    rec[87:80] = 8'(e.ch);
    rec[88]    = e.last;
    return rec[8*i+:8];
  endfunction

  function automatic logic [7:0] stats_byte(input eu_blk_stats_t s, input int i);
    logic [511:0] rec = '0;
    rec[15:0]  = s.blk;
    rec[23:16] = s.cfo_index;
    rec[24]    = s.map_mismatch;
    rec[47:32] = s.cfo_offset;
    rec[95:64] = s.post_snr;
    for (int c = 0; c < NumCh; c++) begin
      rec[128+8*c+:8]   = 8'(s.paths[c]);
      rec[256+16*c+:16] = s.noise[c];
    end
    return rec[8*i+:8];
  endfunction

  // HOST: posts descriptors, often while a fetch is in flight
  int posted;
  int overflow_jobs;
  int error_jobs;
  int llr_cut_jobs;
  int aborted_jobs;
  int tail_during_fetch;
  int prefetch_seen;
  bit error_phase_done;

  task automatic host();
    int room;
    int add;

    // first descriptor alone, the second posted while the first is being read
    if (posted == 0) begin
      post_desc(0, 0);
      posted = 1;
      @(negedge clk);
      desc_tail = 16'd1;
      while (fetch_in_flight == 0) @(posedge clk);
      repeat ($urandom % 3) @(posedge clk);
      post_desc(1, 1);
      posted = 2;
      @(negedge clk);
      if (fetch_in_flight != 0) tail_during_fetch++;
      desc_tail = 16'd2;
    end

    while (posted < num_jobs) begin
      if (($urandom % 2) == 0) begin
        repeat (1 + ($urandom % 40)) @(posedge clk);
        while (fetch_in_flight == 0 && ($urandom % 400) != 0) @(posedge clk);
      end else begin
        repeat (1 + ($urandom % 400)) @(posedge clk);
      end
      room = ring_count - 1 - ((int'(desc_tail) - int'(desc_head) + ring_count) % ring_count);
      if (room == 0) continue;
      add = 1 + ($urandom % room);
      if (add > num_jobs - posted) add = num_jobs - posted;
      for (int i = 0; i < add; i++) begin
        post_desc(posted, (int'(desc_tail) + i) % ring_count);
        posted++;
      end
      @(negedge clk);
      if (fetch_in_flight != 0) tail_during_fetch++;
      desc_tail = 16'((int'(desc_tail) + add) % ring_count);
    end
  endtask

  // JOB SEQUENCER
  int next_job;
  int jobs_checked;
  bit reset_done;

  // Core reset while the job's output writes are in flight.
  task automatic reset_trigger();
    if (reset_job < 0) begin
      forever @(posedge clk);
    end
    while (!(next_job == reset_job && job_active)) @(posedge clk);
    while (out_in_flight == 0 && !cpl_valid) @(posedge clk);
    repeat ($urandom % 8) @(posedge clk);
    @(negedge clk);
    $display("core reset in job %0d with %0d output bursts in flight", next_job, out_in_flight);
    rst_n = 1'b0;
    reset_done = 1'b1;
  endtask

  task automatic sequencer();
    for (int k = next_job; k < num_jobs; k++) begin
      next_job = k;
      while (!desc_valid) @(posedge clk);
      repeat ($urandom % 30) @(posedge clk);
      if (desc.index != 16'(ring_index[k]))
        fail($sformatf("job %0d got descriptor %0d", k, desc.index));
      if (desc.llr_addr != jobs[k].llr_addr || desc.llr_size != jobs[k].llr_size
          || desc.cir_addr != jobs[k].cir_addr || desc.cir_size != jobs[k].cir_size
          || desc.stats_addr != jobs[k].stats_addr || desc.stats_size != jobs[k].stats_size
          || desc.snap_addr != jobs[k].snap_addr || desc.snap_size != jobs[k].snap_size
          || desc.scratch_addr != jobs[k].scratch_addr
          || desc.scratch_size != jobs[k].scratch_size)
        fail($sformatf("job %0d descriptor fields differ from the ring", k));
      foreach (err_low[k][i]) u_mem.add_error_range(err_low[k][i], err_high[k][i], err_resp[k][i]);
      @(negedge clk);
      desc_take             = 1'b1;
      job                   = '0;
      job.mode.cir_enable   = job_enables[k][0];
      job.mode.stats_enable = job_enables[k][1];
      job.mode.snap_enable  = job_enables[k][2];
      job_active            = 1'b1;
      @(negedge clk);
      desc_take = 1'b0;

      fork
        drive_llr(k);
        drive_cir(k);
        drive_stats(k);
        drive_snap(k);
      join

      repeat ($urandom % 10) @(negedge clk);
      cpl       = job_cpl[k];
      cpl_valid = 1'b1;
      do @(posedge clk); while (!cpl_ready);
      @(negedge clk);
      cpl_valid  = 1'b0;
      job_active = 1'b0;
      while (!cpl_done) @(posedge clk);
      if (desc_head != 16'((ring_index[k] + 1) % ring_count))
        fail($sformatf("head %0d after job %0d", desc_head, k));
      @(negedge clk);
      if (desc_valid) prefetch_seen++;
      check_job(k);
      jobs_checked++;
      if (err_low[k].size() != 0) u_mem.clear_error_ranges();
      $display("job %0d done at cycle %0d", k, cycle);
      if (fetch_error && k == 1) fetch_error_phase();
    end
  endtask

  // A descriptor read that fails halts fetching until desc_clear_i.
  task automatic fetch_error_phase();
    int started;
    for (int attempt = 0; attempt <= int'(refetch_error); attempt++) begin
      while (!desc_error) @(posedge clk);
      started = fetches_started;
      if (desc_valid) fail("descriptor presented after a failed fetch");
      repeat (500) begin
        @(posedge clk);
        if (!desc_error) fail("desc_error_o dropped before desc_clear_i");
      end
      if (fetches_started != started) fail("fetches issued while desc_error_o was set");
      if (failed_pulses != attempt + 1)
        fail($sformatf("%0d failure pulses after %0d failed fetches", failed_pulses, attempt + 1));
      if (attempt < int'(refetch_error)) begin
        @(negedge clk);
        desc_clear = 1'b1;
        @(negedge clk);
        desc_clear = 1'b0;
      end
    end
    u_mem.clear_error_ranges();
    @(negedge clk);
    desc_clear = 1'b1;
    @(negedge clk);
    desc_clear = 1'b0;
    @(posedge clk);
    if (desc_error) fail("desc_error_o still set after desc_clear_i");
    error_phase_done = 1'b1;
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    failures    = 0;
    posted      = 0;
    rst_n       = 1'b0;
    desc_tail   = '0;
    desc_clear  = 1'b0;
    desc_take   = 1'b0;
    job         = '0;
    job_active  = 1'b0;
    llr         = '0;
    cir         = '0;
    stats       = '0;
    stats_valid = 1'b0;
    snap_data   = '0;
    snap_valid  = 1'b0;
    cpl         = '0;
    cpl_valid   = 1'b0;
    if (num_jobs < 1 || num_jobs > MaxJobs || ring_count < 2 || reset_job >= num_jobs)
      $fatal(
          1,
          "case out of range: %0d jobs, ring of %0d, reset job %0d",
          num_jobs,
          ring_count,
          reset_job
      );
    for (int k = 0; k < num_jobs; k++) make_job(k);
    if (fetch_error)
      u_mem.add_error_range(desc_addr(2 % ring_count) + 40'h20, desc_addr(2 % ring_count) + 40'h2f,
                            AxiRespSlvErr);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    next_job = 0;
    fork
      begin
        fork
          host();
          sequencer();
        join
      end
      reset_trigger();
    join_any
    disable fork;

    // After a core reset in mid-job the ring starts again at index 0, and the first
    // descriptor is already posted in the first cycle after the reset.
    if (reset_done) begin
      if (err_low[reset_job].size() != 0) u_mem.clear_error_ranges();
      desc_take   = 1'b0;
      job_active  = 1'b0;
      llr         = '0;
      cir         = '0;
      stats_valid = 1'b0;
      snap_valid  = 1'b0;
      cpl_valid   = 1'b0;
      desc_tail   = '0;
      next_job    = reset_job + 1;
      posted      = reset_job + 1;
      post_desc(posted, 0);
      posted++;
      repeat (3) @(posedge clk);
      @(negedge clk);
      rst_n     = 1'b1;
      desc_tail = 16'd1;
      for (int i = 0; i < 4 && !mem_req[0].ar_valid; i++) @(posedge clk);
      if (!mem_req[0].ar_valid) fail("no descriptor read right after the reset");
      fork
        host();
        sequencer();
      join
    end

    repeat (50) @(posedge clk);
    $display("%0d jobs, %0d fetches, %0d tail updates during a fetch, %0d prefetched at completion",
             done_count, fetches_done, tail_during_fetch, prefetch_seen);
    if (jobs_checked != num_jobs - (reset_job >= 0 ? 1 : 0)) fail("not every job completed");
    if (reset_job >= 0 && !reset_done) fail("the reset was never applied");
    if (!fetch_error && tail_during_fetch == 0) fail("no tail update landed during a fetch");
    if (!fetch_error && prefetch_seen == 0) fail("no descriptor was prefetched while a job ran");
    if (overflow_jobs == 0) fail("no job overflowed its LLR buffer");
    if (!fetch_error && error_jobs == 0) fail("no job saw an output write error");
    if (!fetch_error && llr_cut_jobs == 0) fail("no LLR count stopped at a refused burst");
    $display("LLR beats taken in %0d of %0d offered cycles", llr_taken, llr_offered_cycles);
    $display("%0d jobs overflowed LLRs, %0d saw a write error, %0d aborted", overflow_jobs,
             error_jobs, aborted_jobs);
    $display("%0d jobs with an LLR count cut at a refused burst", llr_cut_jobs);
    if (withdraw) begin
      $display("items dropped while stalled: %0d LLR, %0d CIR, %0d statistics, %0d snapshot",
               withdrawn[0], withdrawn[1], withdrawn[2], withdrawn[3]);
      if (withdrawn[0] == 0 || withdrawn[1] == 0 || withdrawn[2] == 0)
        fail("no LLR beat, CIR entry or statistics record dropped while stalled");
    end
    if (fetch_error && !error_phase_done) fail("fetch error phase did not run");
    if (fetch_error && fetches_failed != 1 + int'(refetch_error))
      fail($sformatf("%0d descriptor fetches refused", fetches_failed));
    if (failed_pulses != fetches_failed + wb_failed)
      fail($sformatf(
           "%0d failure pulses for %0d refused fetches and %0d refused write-backs",
           failed_pulses,
           fetches_failed,
           wb_failed
           ));
    $display("%0d failure pulses, %0d refused fetches, %0d refused write-backs", failed_pulses,
             fetches_failed, wb_failed);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d failures", failures);
    $finish;
  end

endmodule
