// Reference table writes in and out of order beside correlator passes on the other bank.
module tb;
  import eu_pkg::*;
  import eu_det_pkg::*;

  localparam int unsigned CorePeriod = 3000;
  localparam int unsigned Words = 1 << HistLog2;
  localparam int unsigned MinSideChecks = 2000;

  typedef struct {
    logic       post;
    logic       bank;
    logic       energy;
    frame_idx_t index;
    longint     re;
    longint     im;
  } pass_t;

  typedef struct {
    table_e      table_id;
    logic        bank;
    logic [13:0] addr;
    logic [15:0] data;
  } write_t;

  // CLOCK AND DUT
  logic                          clk;
  logic                          rst_n;
  logic                          hist_we;
  logic           [HistLog2-1:0] hist_addr;
  cplx16_t                       hist_data;
  eu_tbl_wr_t                    tbl_wr;
  eu_ref_rd_req_t                ref_req;
  eu_ref_rd_rsp_t                ref_rsp;
  logic                          start;
  logic                          ready;
  logic                          start_bank;
  logic           [LenWidth-1:0] start_len;
  logic           [HistLog2-1:0] start_newest;
  det_tag_t                      start_tag;
  logic                          res_valid;
  cplx_corr_t                    res;
  det_tag_t                      res_tag;

  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = ~clk;
  end

  eu_tb_watchdog #(.DefaultLimit(2_000_000)) u_watchdog (.clk_i(clk));

  eu_det_corr u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flush_i       (1'b0),
      .hist_we_i     (hist_we),
      .hist_addr_i   (hist_addr),
      .hist_data_i   (hist_data),
      .tbl_wr_i      (tbl_wr),
      .ref_req_i     (ref_req),
      .ref_rsp_o     (ref_rsp),
      .start_i       (start),
      .ready_o       (ready),
      .start_bank_i  (start_bank),
      .start_len_i   (start_len),
      .start_newest_i(start_newest),
      .start_tag_i   (start_tag),
      .res_valid_o   (res_valid),
      .res_o         (res),
      .res_tag_o     (res_tag)
  );

  // MODEL
  // One entry per table, bank and sample index, written as the host writes it.
  logic        [15:0] table_model[    2] [2][Words];
  bit                 written    [    2] [2][Words];
  cplx16_t            history    [Words];

  int unsigned        errors;
  longint             cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic longint correlate(input logic post, input logic bank, input logic energy,
                                       input int unsigned newest, input int unsigned len,
                                       input bit imag);
    longint sum;
    sum = 0;
    for (int unsigned j = 0; j < len; j++) begin
      logic signed [7:0] ref_re;
      logic signed [7:0] ref_im;
      longint x_re;
      longint x_im;
      ref_re = table_model[post][bank][j][7:0];
      ref_im = table_model[post][bank][j][15:8];
      if (energy) begin
        x_re = ref_re;
        x_im = ref_im;
      end else begin
        x_re = history[(newest-len+1+j)%Words].re;
        x_im = history[(newest-len+1+j)%Words].im;
      end
      sum += imag ? x_im * ref_re - x_re * ref_im : x_re * ref_re + x_im * ref_im;
    end
    return sum;
  endfunction

  // TABLE WRITES
  // The plan keeps to the stream that the merge takes without stalling. It follows the merge's
  // line in the three states Clean, Load and Wait, and a write to another word that would find
  // the line in Wait is held back one cycle.
  typedef enum int {
    PlanClean,
    PlanLoad,
    PlanWait
  } plan_state_e;

  write_t      plan                [$];
  longint      plan_gap            [$];
  int unsigned writes_beside_reads;
  int unsigned writes_total;
  int unsigned writes_held;
  bit          writer_busy;

  function automatic bit reference_write(input write_t w);
    return (w.table_id == TblPreamble || w.table_id == TblPostamble) && w.addr < 14'(Words);
  endfunction

  function automatic int unsigned word_of(input write_t w);
    return {(w.table_id == TblPostamble), w.bank, w.addr[HistLog2-1:3]};
  endfunction

  function automatic plan_state_e plan_idle(input plan_state_e state);
    return (state == PlanWait) ? PlanLoad : PlanClean;
  endfunction

  task automatic run_plan();
    plan_state_e state;
    longint      line;
    writer_busy = 1'b1;
    state       = PlanClean;
    line        = -1;
    while (plan.size() != 0) begin
      write_t w;
      longint gap;
      w   = plan.pop_front();
      gap = plan_gap.pop_front();
      repeat (gap) begin
        @(negedge clk);
        tbl_wr = '0;
        state  = plan_idle(state);
      end
      if (reference_write(w)) begin
        bit hit;
        hit = longint'(word_of(w)) == line;
        if (state == PlanWait && !hit) begin
          @(negedge clk);
          tbl_wr = '0;
          state  = PlanLoad;
          writes_held++;
        end
        case (state)
          PlanClean: state = hit ? PlanClean : PlanLoad;
          PlanLoad:  state = hit ? PlanClean : PlanWait;
          default:   state = PlanLoad;
        endcase
        line = longint'(word_of(w));
      end else begin
        state = plan_idle(state);
      end
      @(negedge clk);
      tbl_wr.valid    = 1'b1;
      tbl_wr.table_id = w.table_id;
      tbl_wr.bank     = w.bank;
      tbl_wr.addr     = w.addr;
      tbl_wr.data     = {16'($urandom), w.data};
    end
    @(negedge clk);
    tbl_wr      = '0;
    writer_busy = 1'b0;
  endtask

  // Plans: 0 in order and back to back, 1 every word in random order, 2 rows in random order
  // with their lanes shuffled, 3 a random quarter of the words in random order.
  task automatic make_plan(input int unsigned kind, input logic bank);
    write_t      order[            $];
    int unsigned rows [2 * Words / 8];
    foreach (rows[r]) rows[r] = r;
    if (kind == 2) rows.shuffle();
    foreach (rows[r]) begin
      int unsigned lanes[8];
      for (int lane = 0; lane < 8; lane++) lanes[lane] = lane;
      if (kind == 2) lanes.shuffle();
      for (int lane = 0; lane < 8; lane++) begin
        write_t w;
        w.table_id = (rows[r] >= Words / 8) ? TblPostamble : TblPreamble;
        w.bank     = bank;
        w.addr     = 14'(8 * (rows[r] % (Words / 8)) + lanes[lane]);
        w.data     = 16'($urandom);
        if (kind != 3 || ($urandom % 4) == 0) order.push_back(w);
      end
    end
    if (kind == 1 || kind == 3) order.shuffle();
    foreach (order[i]) begin
      plan.push_back(order[i]);
      plan_gap.push_back(kind == 0 ? 0 : longint'($urandom % 4 == 0 ? 0 : $urandom % 3));
      // Writes that the reference banks must ignore: past the table end, and other tables.
      if (kind != 0 && ($urandom % 64) == 0) begin
        write_t stray;
        stray      = order[i];
        stray.addr = 14'(Words + $urandom % Words);
        plan.push_back(stray);
        plan_gap.push_back(1);
        stray          = order[i];
        stray.table_id = ($urandom % 2) ? TblRsProto : TblMap;
        plan.push_back(stray);
        plan_gap.push_back(0);
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && tbl_wr.valid && (tbl_wr.table_id == TblPreamble
        || tbl_wr.table_id == TblPostamble) && tbl_wr.addr < 14'(Words)) begin
      writes_total++;
      if (u_dut.issue_read && u_dut.bank_q != tbl_wr.bank) writes_beside_reads++;
    end
  end

  // REFERENCE READ PORT
  logic        [16:0] side_expect  [$];  // bit 16 set for a word the host never wrote
  bit                 side_taken;
  int unsigned        side_checked;
  bit                 side_random;
  bit                 side_sweep;

  always @(posedge clk) begin
    if (!rst_n) begin
      side_expect.delete();
    end else begin
      if (ref_rsp.valid) begin
        if (side_expect.size() == 0) begin
          $display("ERROR: reference read data with no read outstanding");
          errors++;
        end else begin
          if (!side_expect[0][16] && {ref_rsp.im, ref_rsp.re} != side_expect[0][15:0]) begin
            $display("ERROR: cycle %0d reference read returned %h, model holds %h", cycle, {
                     ref_rsp.im, ref_rsp.re}, side_expect[0][15:0]);
            errors++;
          end
          if (!side_expect[0][16]) side_checked++;
          void'(side_expect.pop_front());
        end
      end
      if (ref_req.valid && ref_rsp.ready) begin
        side_expect.push_back({
                              !written[ref_req.post][ref_req.bank][ref_req.addr],
                              table_model[ref_req.post][ref_req.bank][ref_req.addr]
                              });
        side_taken = 1'b1;
      end
      // The model takes a write after the reads of its cycle, which see the word before it.
      if (tbl_wr.valid && (tbl_wr.table_id == TblPreamble || tbl_wr.table_id == TblPostamble)
          && tbl_wr.addr < 14'(Words)) begin
        table_model[tbl_wr.table_id==TblPostamble][tbl_wr.bank][tbl_wr.addr] = tbl_wr.data[15:0];
        written[tbl_wr.table_id==TblPostamble][tbl_wr.bank][tbl_wr.addr] = 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n || side_sweep) begin
    end else if (side_random) begin
      ref_req.valid <= ($urandom % 2) == 0;
      ref_req.post  <= 1'($urandom);
      ref_req.bank  <= 1'($urandom);
      ref_req.addr  <= 12'($urandom);
    end else begin
      ref_req <= '0;
    end
  end

  // CORRELATOR PASSES
  pass_t       pass_expect    [$];
  pass_t       pass_offered;
  bit          pass_taken;
  int unsigned passes_checked;
  bit          passes_on;
  logic        pass_bank;

  // A pass is offered at a falling edge and counts as taken at the next rising edge with ready.
  task automatic run_passes();
    @(negedge clk);
    while (passes_on) begin
      pass_t       p;
      int unsigned len;
      int unsigned newest;
      len              = ($urandom % 4 == 0) ? Words : 1 + $urandom % Words;
      newest           = $urandom % Words;
      p.post           = 1'($urandom);
      p.bank           = pass_bank;
      p.energy         = ($urandom % 8) == 0;
      p.index          = frame_idx_t'({$urandom, $urandom});
      p.re             = correlate(p.post, p.bank, p.energy, newest, len, 1'b0);
      p.im             = correlate(p.post, p.bank, p.energy, newest, len, 1'b1);
      pass_offered     = p;
      pass_taken       = 1'b0;
      start            = 1'b1;
      start_bank       = p.bank;
      start_len        = LenWidth'(len);
      start_newest     = HistLog2'(newest);
      start_tag        = '0;
      start_tag.index  = p.index;
      start_tag.post   = p.post;
      start_tag.energy = p.energy;
      start_tag.last   = 1'b1;
      do @(negedge clk); while (!pass_taken);
    end
    start = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && start && ready) begin
      pass_expect.push_back(pass_offered);
      pass_taken = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      if (pass_expect.size() == 0) begin
        $display("ERROR: correlation result with no pass outstanding");
        errors++;
      end else begin
        pass_t p;
        p = pass_expect.pop_front();
        if (res_tag.index != p.index || longint'(res.re) != p.re || longint'(res.im) != p.im) begin
          $display("ERROR: cycle %0d pass on table %0d bank %0d gave (%0d, %0d), model (%0d, %0d)",
                   cycle, p.post, p.bank, res.re, res.im, p.re, p.im);
          errors++;
        end
        passes_checked++;
      end
    end
  end

  // PHASES
  task automatic phase(input string name, input int unsigned kind, input logic write_bank);
    int unsigned checked_before;
    int unsigned beside_before;
    int unsigned total_before;
    checked_before = passes_checked;
    beside_before  = writes_beside_reads;
    total_before   = writes_total;
    make_plan(kind, write_bank);
    pass_bank = !write_bank;
    passes_on = 1'b1;
    fork
      run_passes();
    join_none
    repeat (20) @(posedge clk);
    run_plan();
    passes_on = 1'b0;
    wait (!start && pass_expect.size() == 0);
    repeat (10) @(posedge clk);
    $display("%s: %0d writes to bank %0d, %0d of them while bank %0d was read, %0d passes", name,
             writes_total - total_before, write_bank, writes_beside_reads - beside_before,
             !write_bank, passes_checked - checked_before);
    // Nearly every write must land while the correlator reads the other bank.
    if ((writes_beside_reads - beside_before) * 10 < (writes_total - total_before) * 9) begin
      $display("ERROR: %s wrote mostly while the correlator was idle", name);
      errors++;
    end
  endtask

  initial begin
    int seed;
    errors              = 0;
    side_checked        = 0;
    passes_checked      = 0;
    writes_total        = 0;
    writes_beside_reads = 0;
    writes_held         = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n        = 1'b0;
    hist_we      = 1'b0;
    hist_addr    = '0;
    hist_data    = '0;
    tbl_wr       = '0;
    ref_req      = '0;
    start        = 1'b0;
    start_bank   = 1'b0;
    start_len    = '0;
    start_newest = '0;
    start_tag    = '0;
    side_random  = 1'b0;
    side_sweep   = 1'b0;
    passes_on    = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // history
    for (int unsigned n = 0; n < Words; n++) begin
      cplx16_t x;
      x.re = 16'($urandom);
      x.im = 16'($urandom);
      history[n] = x;
      @(negedge clk);
      hist_we   = 1'b1;
      hist_addr = HistLog2'(n);
      hist_data = x;
    end
    @(negedge clk);
    hist_we = 1'b0;

    // bank 0 in order, nothing else running
    make_plan(0, 1'b0);
    run_plan();
    side_random = 1'b1;

    phase("bank 1 in random order", 1, 1'b1);
    phase("bank 0 rows shuffled", 2, 1'b0);
    phase("bank 1 random subset", 3, 1'b1);
    phase("bank 0 in order", 0, 1'b0);
    phase("bank 0 random subset", 3, 1'b0);

    // every word of both tables and banks through the read port
    side_random = 1'b0;
    repeat (4) @(posedge clk);
    wait (side_expect.size() == 0);
    side_sweep = 1'b1;
    @(negedge clk);
    for (int unsigned i = 0; i < 4 * Words; i++) begin
      ref_req.valid = 1'b1;
      ref_req.post  = 1'(i / (2 * Words));
      ref_req.bank  = 1'(i / Words);
      ref_req.addr  = 12'(i);
      side_taken    = 1'b0;
      do @(negedge clk); while (!side_taken);
    end
    ref_req = '0;
    repeat (5) @(posedge clk);

    $display("%0d passes, %0d reference reads checked, %0d table writes, %0d held a cycle",
             passes_checked, side_checked, writes_total, writes_held);
    if (side_expect.size() != 0 || pass_expect.size() != 0) begin
      $display("ERROR: %0d reads and %0d passes without an answer", side_expect.size(),
               pass_expect.size());
      errors++;
    end
    if (side_checked < 4 * Words + MinSideChecks) begin
      $display("ERROR: only %0d reference reads checked", side_checked);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
