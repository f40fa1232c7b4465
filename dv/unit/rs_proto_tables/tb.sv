// Prototype table writes in and out of order beside reads of the other bank.
module tb;
  import eu_pkg::*;

  localparam int unsigned CorePeriod = 3000;
  localparam int unsigned ProtoDepth = EuCfgDefault.RsPhases * EuCfgDefault.RsTaps;
  localparam int unsigned AddrWidth = $clog2(ProtoDepth);

  typedef struct {
    table_e      table_id;
    logic        bank;
    logic [13:0] addr;
    logic [17:0] data;
  } write_t;

  typedef enum int {
    PlanClean,
    PlanLoad,
    PlanWait
  } plan_state_e;

  // CLOCK AND DUT
  logic                       clk;
  logic                       rst_n;
  eu_tbl_wr_t                 tbl_wr;
  logic                       read_en;
  logic                       read_bank;
  logic       [AddrWidth-1:0] read_addr;
  logic       [         17:0] read_data;

  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = ~clk;
  end

  eu_tb_watchdog #(.DefaultLimit(1_000_000)) u_watchdog (.clk_i(clk));

  eu_rs_proto u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tbl_wr_i   (tbl_wr),
      .read_en_i  (read_en),
      .read_bank_i(read_bank),
      .read_addr_i(read_addr),
      .read_data_o(read_data)
  );

  // MODEL
  logic        [17:0] table_model         [2][ProtoDepth];
  bit                 written             [2][ProtoDepth];
  int unsigned        errors;
  int unsigned        reads_checked;
  int unsigned        writes_beside_reads;
  int unsigned        writes_total;
  int unsigned        writes_held;
  longint             cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit prototype_write(input write_t w);
    return w.table_id == TblRsProto && w.addr < 14'(ProtoDepth);
  endfunction

  always @(posedge clk) begin
    if (rst_n && tbl_wr.valid && tbl_wr.table_id == TblRsProto && tbl_wr.addr < 14'(ProtoDepth))
        begin
      table_model[tbl_wr.bank][tbl_wr.addr] = tbl_wr.data[17:0];
      written[tbl_wr.bank][tbl_wr.addr]     = 1'b1;
      writes_total++;
      if (read_en && read_bank != tbl_wr.bank) writes_beside_reads++;
    end
  end

  // READS
  // A read set up at one falling edge is checked at the next, while the bank that is read takes
  // no write. A sweep reads every word of one bank in order.
  bit          reads_on;
  logic        reading_bank;
  bit          sweeping;
  logic        sweep_bank;
  int unsigned sweep_next;

  always @(negedge clk) begin
    if (read_en) begin
      if (!written[read_bank][read_addr]) begin
        $display("ERROR: the bench read an unwritten prototype word");
        errors++;
      end else if (read_data != table_model[read_bank][read_addr]) begin
        $display("ERROR: cycle %0d bank %0d word %0d read %h, model holds %h", cycle, read_bank,
                 read_addr, read_data, table_model[read_bank][read_addr]);
        errors++;
      end
      reads_checked++;
    end
    if (sweeping && sweep_next < ProtoDepth) begin
      read_en    = 1'b1;
      read_bank  = sweep_bank;
      read_addr  = AddrWidth'(sweep_next);
      sweep_next = sweep_next + 1;
    end else begin
      read_en   = reads_on && ($urandom % 8) != 0;
      read_bank = reading_bank;
      read_addr = AddrWidth'($urandom % ProtoDepth);
    end
  end

  // TABLE WRITES
  // The plan follows the merge's line as det_tables does, and holds back a write to another
  // word that would find the line waiting for its read.
  write_t plan    [$];
  longint plan_gap[$];

  task automatic run_plan();
    plan_state_e state;
    longint      line;
    state = PlanClean;
    line  = -1;
    while (plan.size() != 0) begin
      write_t w;
      longint gap;
      w   = plan.pop_front();
      gap = plan_gap.pop_front();
      repeat (gap) begin
        @(negedge clk);
        tbl_wr = '0;
        state  = (state == PlanWait) ? PlanLoad : PlanClean;
      end
      if (prototype_write(w)) begin
        bit hit;
        hit = longint'({w.bank, w.addr[13:1]}) == line;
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
        line = longint'({w.bank, w.addr[13:1]});
      end else begin
        state = (state == PlanWait) ? PlanLoad : PlanClean;
      end
      @(negedge clk);
      tbl_wr.valid    = 1'b1;
      tbl_wr.table_id = w.table_id;
      tbl_wr.bank     = w.bank;
      tbl_wr.addr     = w.addr;
      tbl_wr.data     = {14'($urandom), w.data};
    end
    @(negedge clk);
    tbl_wr = '0;
  endtask

  // Plans: 0 in order and back to back, 1 every entry in random order, 2 words in random order
  // with the two halves in either order, 3 a random quarter of the entries in random order,
  // 4 pairs of random words A and B written as A, B, B, A, so that the second word of a pair
  // meets the merge's line while it waits for its read.
  task automatic make_plan(input int unsigned kind, input logic bank);
    write_t      order[           $];
    int unsigned words[ProtoDepth/2];
    foreach (words[i]) words[i] = i;
    if (kind == 2 || kind == 4) words.shuffle();
    foreach (words[i]) begin
      bit swap;
      swap = kind == 2 && ($urandom % 2) == 1;
      for (int half = 0; half < 2; half++) begin
        write_t w;
        w.table_id = TblRsProto;
        w.bank     = bank;
        w.addr     = 14'(2 * words[i] + (swap ? 1 - half : half));
        w.data     = 18'($urandom);
        if (kind != 3 || ($urandom % 4) == 0) order.push_back(w);
      end
    end
    if (kind == 1 || kind == 3) begin
      order.shuffle();
    end else if (kind == 4) begin
      for (int unsigned i = 0; i + 3 < order.size(); i += 4) begin
        write_t pair[4];
        pair = '{order[i], order[i+2], order[i+3], order[i+1]};
        for (int unsigned j = 0; j < 4; j++) order[i+j] = pair[j];
      end
    end
    foreach (order[i]) begin
      plan.push_back(order[i]);
      plan_gap.push_back(
          kind == 0 || kind == 4 ? 0 : longint'($urandom % 4 == 0 ? 0 : $urandom % 3));
      // Writes that the banks must ignore: past the table end, and other tables.
      if (kind != 0 && ($urandom % 64) == 0) begin
        write_t stray;
        stray      = order[i];
        stray.addr = 14'(ProtoDepth + $urandom % (16384 - ProtoDepth));
        plan.push_back(stray);
        plan_gap.push_back(1);
        stray          = order[i];
        stray.table_id = ($urandom % 2) ? TblPreamble : TblDdcFir;
        plan.push_back(stray);
        plan_gap.push_back(0);
      end
    end
  endtask

  task automatic sweep(input logic bank);
    reads_on   = 1'b0;
    sweep_bank = bank;
    sweep_next = 0;
    sweeping   = 1'b1;
    wait (sweep_next == ProtoDepth);
    repeat (2) @(negedge clk);
    sweeping = 1'b0;
  endtask

  task automatic phase(input string name, input int unsigned kind, input logic write_bank);
    int unsigned total_before;
    int unsigned beside_before;
    total_before  = writes_total;
    beside_before = writes_beside_reads;
    make_plan(kind, write_bank);
    reading_bank = !write_bank;
    reads_on     = 1'b1;
    repeat (4) @(negedge clk);
    run_plan();
    repeat (4) @(negedge clk);
    sweep(write_bank);
    $display("%s: %0d writes to bank %0d, %0d of them beside reads of bank %0d", name,
             writes_total - total_before, write_bank, writes_beside_reads - beside_before,
             !write_bank);
    if ((writes_beside_reads - beside_before) * 10 < (writes_total - total_before) * 8) begin
      $display("ERROR: %s wrote mostly while the other bank was idle", name);
      errors++;
    end
  endtask

  initial begin
    int seed;
    errors              = 0;
    reads_checked       = 0;
    writes_total        = 0;
    writes_beside_reads = 0;
    writes_held         = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n        = 1'b0;
    tbl_wr       = '0;
    reads_on     = 1'b0;
    reading_bank = 1'b0;
    sweeping     = 1'b0;
    read_en      = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // bank 0 in order, nothing read
    make_plan(0, 1'b0);
    run_plan();

    phase("bank 1 in order", 0, 1'b1);
    phase("bank 0 in random order", 1, 1'b0);
    phase("bank 1 words shuffled", 2, 1'b1);
    phase("bank 0 random subset", 3, 1'b0);
    phase("bank 1 random subset", 3, 1'b1);
    phase("bank 0 word pairs interleaved", 4, 1'b0);
    sweep(1'b0);

    $display("%0d reads checked, %0d table writes, %0d held a cycle", reads_checked, writes_total,
             writes_held);
    if (reads_checked < 8 * ProtoDepth) begin
      $display("ERROR: only %0d reads checked", reads_checked);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
