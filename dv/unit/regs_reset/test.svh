// Reset in the middle of APB, table and interrupt traffic, then an access in the first cycle after it.
bit running = selected("regs_reset");

// OUTPUTS WHILE IN RESET
int reset_cycles = 0;

always @(posedge clk)
  if (running) begin
    if (!rst_n) begin
      reset_cycles++;
      expect_eq("pready in reset", apb_rsp.pready, 0);
      expect_eq("table write in reset", tbl_wr.valid, 0);
      expect_eq("abort in reset", abort, 0);
      expect_eq("descriptor clear in reset", desc_clear, 0);
      expect_eq("irq in reset", irq, 0);
      expect_eq("capture enable in reset", capture_en, 0);
      expect_eq("map response in reset", map_rsp_a.valid || map_rsp_b.valid, 0);
    end
  end

int tbl_pulses = 0;

always @(posedge clk)
  if (running) begin
    if (rst_n && tbl_wr.valid) tbl_pulses++;
  end

task automatic traffic();
  logic err;
  logic [31:0] data;
  tb_mode_t m;
  int result;
  int rule;
  forever begin
    case ($urandom_range(
        0, 5
    ))
      0: apb_write(EuRegNcoWord + 12'(4 * $urandom_range(0, 25)), $urandom, err);
      1: begin
        apb_write(EuRegTblSel, put(
                  put(
                      0, EuTblSelTableLsb, EuTblSelTableWidth, TblMap
                  ),
                  EuTblSelBankLsb,
                  EuTblSelBankWidth,
                  1
                  ), err);
        repeat ($urandom_range(1, 6)) apb_write(EuRegTblData, $urandom, err);
      end
      2: begin
        m = legal_mode();
        m.nco_word = 64'h3000_0000 + $urandom_range(0, 1000);
        write_mode(m);
        apb_write(EuRegCommit, 32'h1, err);
      end
      3: begin
        @(negedge clk);
        irq_events = irq_vec_t'($urandom);
        map_req_a  = '{valid: 1'b1, bank: 1'b0, index: 13'($urandom)};
        @(negedge clk);
        irq_events = '0;
        map_req_a  = '0;
      end
      4: apb_write(EuRegIrqEnable, $urandom, err);
      default: apb_read(12'(4 * $urandom_range(0, 40)), data, err);
    endcase
  end
endtask

task automatic check_reset_values(input string what);
  logic [31:0] data;
  logic err;
  for (int i = 0; i < EuRegCount; i++) begin
    apb_read(EuRegOffset[i], data, err);
    expect_eq({what, " ", EuRegName[i], " error"}, err, 0);
    if (EuRegAccess[i] == 2'd3) begin
      expect_eq({what, " ", EuRegName[i], " reads zero"}, data, 0);
    end else begin
      expect_eq({what, " ", EuRegName[i], " reset value"}, data, EuRegReset[i]);
    end
  end
endtask

bit hold_write = 1'b0;

// Asserts reset between clock edges and holds a transfer on the bus through it.
task automatic reset_in_traffic(input int run_cycles);
  fork
    traffic();
    repeat (run_cycles) @(posedge clk);
  join_any
  disable fork;
  #2;
  rst_n = 1'b0;
  irq_events = '0;
  map_req_a = '0;
  apb_req.psel = 1'b1;
  apb_req.penable = 1'b0;
  apb_req.pwrite = hold_write;
  hold_write = !hold_write;
  apb_req.paddr = EuRegCtrl;
  apb_req.pwdata = 32'hFFFF_FFFF;
  apb_req.pstrb = 4'hF;
  @(negedge clk);
  apb_req.penable = 1'b1;
  repeat ($urandom_range(2, 6)) @(posedge clk);
  @(negedge clk);
  apb_req = '0;
  @(posedge clk);
  #1 rst_n = 1'b1;
endtask

logic [31:0] data;
logic        err;
int          pulses_before;

initial
  if (running) begin
    read_seed();
    reset_dut();

    for (int round = 0; round < 6; round++) begin
      reset_in_traffic($urandom_range(20, 400));

      // First cycle after reset: setup phase now, access in the next cycle.
      apb_read(EuRegId, data, err);
      expect_eq("ID right after reset", data, EuRegReset[0]);
      expect_eq("ID read error right after reset", err, 0);
      pulses_before = tbl_pulses;
      check_reset_values($sformatf("round %0d", round));
      expect_eq("no table write left over from before reset", tbl_pulses, pulses_before);
      write_ok(EuRegLNom, 32'h0000_4321);
      read_expect("shadow written after reset", EuRegLNom, 32'h0000_4321);
    end

    // Write caught in its wait cycle: nothing reaches the tables.
    write_ok(
        EuRegTblSel, put(
        put(0, EuTblSelTableLsb, EuTblSelTableWidth, TblMap), EuTblSelBankLsb, EuTblSelBankWidth, 1
        ));
    pulses_before = tbl_pulses;
    @(negedge clk);
    apb_req = '{
        psel: 1'b1,
        penable: 1'b0,
        pwrite: 1'b1,
        paddr: EuRegTblData,
        pwdata: 32'h1111_2222,
        pstrb: 4'hF,
        pprot: 3'b000
    };
    @(negedge clk);
    apb_req.penable = 1'b1;
    #2;
    expect_eq("write waits in its first access cycle", apb_rsp.pready, 0);
    rst_n = 1'b0;
    @(negedge clk);
    apb_req = '0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    expect_eq("write cut by reset makes no table write", tbl_pulses, pulses_before);
    read_expect("TBL_SEL reset", EuRegTblSel, 0);

    expect_eq("reset cycles checked", reset_cycles > 10, 1);
    finish();
  end
