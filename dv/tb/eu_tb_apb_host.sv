// APB4 host model with register and table access tasks.
module eu_tb_apb_host #(
    parameter type apb_req_t = eu_pkg::eu_apb_req_t,
    parameter type apb_rsp_t = eu_pkg::eu_apb_rsp_t,
    parameter int unsigned WaitLimit = 256  // cycles an access may wait for PREADY
) (
    input  logic     clk_i,
    output apb_req_t apb_req_o,
    input  apb_rsp_t apb_rsp_i
);
  /* verilator lint_off UNUSEDPARAM */
  `include "eu_reg_map.svh"
  /* verilator lint_on UNUSEDPARAM */

  int unsigned errors;
  int unsigned accesses;
  bit          verbose;

  initial begin
    apb_req_o = '0;
    errors    = 0;
    accesses  = 0;
    verbose   = $test$plusargs("apb_verbose");
  end

  // ONE TRANSFER
  // The request changes a skew after a rising edge and PREADY is sampled on the falling
  // edge. Nonblocking writes at the edge were tried first, but Verilator reordered them
  // between two transfers in a row, so a back-to-back transfer lost its setup phase.
  localparam realtime Skew = 100ps;

  task automatic transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic slverr);
    apb_req_t    request;
    int unsigned waited = 0;
    request        = '0;
    request.psel   = 1'b1;
    request.pwrite = write;
    request.paddr  = addr;
    request.pwdata = write ? wdata : '0;
    request.pstrb  = write ? 4'hf : 4'h0;
    #(Skew);
    apb_req_o = request;

    @(posedge clk_i);
    #(Skew);
    request.penable = 1'b1;
    apb_req_o = request;

    forever begin
      @(negedge clk_i);
      if (apb_rsp_i.pready) break;
      waited++;
      if (waited > WaitLimit) begin
        $error("apb: no PREADY after %0d cycles at 0x%03h", WaitLimit, addr);
        errors++;
        break;
      end
    end
    rdata  = apb_rsp_i.prdata;
    slverr = apb_rsp_i.pslverr;
    @(posedge clk_i);
    #(Skew);
    apb_req_o = '0;
    accesses++;
    if (verbose) begin
      $display("%t apb %s 0x%03h %08h%s", $time, write ? "W" : "R", addr, write ? wdata : rdata,
               slverr ? " SLVERR" : "");
    end
  endtask

  // Starts on the very next rising edge, for accesses right after a reset.
  task automatic begin_at_edge();
    @(posedge clk_i);
  endtask

  // REGISTER ACCESS
  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    transfer(1'b0, addr, '0, data, slverr);
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic slverr;
    write(addr, data, slverr);
    if (slverr) begin
      $error("apb: write 0x%08h to 0x%03h took PSLVERR", data, addr);
      errors++;
    end
  endtask

  task automatic read_ok(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    read(addr, data, slverr);
    if (slverr) begin
      $error("apb: read of 0x%03h took PSLVERR", addr);
      errors++;
    end
  endtask

  task automatic write_expect_error(input logic [11:0] addr, input logic [31:0] data);
    logic slverr;
    write(addr, data, slverr);
    if (!slverr) begin
      $error("apb: write 0x%08h to 0x%03h completed without the expected PSLVERR", data, addr);
      errors++;
    end
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = '1);
    logic [31:0] data;
    read_ok(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      $error("apb: 0x%03h read %08h, expected %08h under mask %08h", addr, data, expected, mask);
      errors++;
    end
  endtask

  // Reads until (value & mask) == expected, at most polls times.
  task automatic poll(input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] expected,
                      input int unsigned polls, output logic [31:0] data, output bit matched);
    matched = 1'b0;
    for (int unsigned i = 0; i < polls; i++) begin
      read_ok(addr, data);
      if ((data & mask) == (expected & mask)) begin
        matched = 1'b1;
        return;
      end
      repeat (16) @(posedge clk_i);
    end
  endtask

  // TABLES
  task automatic table_write(input logic [2:0] table_id, input logic bank, input logic [13:0] index,
                             input logic [31:0] data, output logic slverr);
    logic [31:0] sel;
    sel = '0;
    sel[EuTblSelTableLsb+:EuTblSelTableWidth] = table_id;
    sel[EuTblSelBankLsb+:EuTblSelBankWidth] = bank;
    sel[EuTblSelIndexLsb+:EuTblSelIndexWidth] = index;
    write_ok(EuRegTblSel, sel);
    write(EuRegTblData, data, slverr);
  endtask

  task automatic table_load(input logic [2:0] table_id, input logic bank,
                            input logic [31:0] words[$]);
    logic slverr;
    foreach (words[i]) begin
      table_write(table_id, bank, 14'(i), words[i], slverr);
      if (slverr) begin
        $error("apb: table %0d bank %0d word %0d took PSLVERR", table_id, bank, i);
        errors++;
      end
    end
  endtask

  // COMMIT
  // Writes COMMIT and waits for a result other than busy. Returns the COMMIT_STATUS word.
  task automatic commit(output logic [31:0] status);
    logic [2:0] result;
    write_ok(EuRegCommit, 32'h1 << EuCommitGoLsb);
    for (int i = 0; i < 64; i++) begin
      read_ok(EuRegCommitStatus, status);
      result = status[EuCommitStatusResultLsb+:EuCommitStatusResultWidth];
      if (result != EuCommitBusy && result != EuCommitNone) return;
      repeat (4) @(posedge clk_i);
    end
    $error("apb: commit still busy, COMMIT_STATUS %08h", status);
    errors++;
  endtask

endmodule
