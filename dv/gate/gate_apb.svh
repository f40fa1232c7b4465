// APB4 host of the gate-level benches, included after gate_common.svh.

eu_apb_req_t apb_req;
eu_apb_rsp_t apb_rsp;

// One transfer, its wait states counted from the first access cycle and held to a range. A read
// checks the data when an expected value is given.
task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            input int unsigned min_waits, input int unsigned max_waits,
                            input logic check_data, input logic [31:0] expected);
  int unsigned waited;
  apb_req.psel    = 1'b1;
  apb_req.penable = 1'b0;
  apb_req.pwrite  = write;
  apb_req.paddr   = addr;
  apb_req.pwdata  = wdata;
  apb_req.pstrb   = 4'hF;
  apb_req.pprot   = 3'd0;
  next_cycle();
  apb_req.penable = 1'b1;
  waited = 0;
  @(negedge clk);
  while (apb_rsp.pready !== 1'b1 && waited < 16) begin
    @(negedge clk);
    waited++;
  end
  if (apb_rsp.pready !== 1'b1) report(KindResult, $sformatf("APB transfer at %h never ends", addr));
  else if (waited < min_waits || waited > max_waits) begin
    report(KindResult, $sformatf("APB transfer at %h with %0d wait states", addr, waited));
  end
  `GATE_EQUAL(apb_rsp.pslverr, 1'b0)
  if (check_data && !write) `GATE_EQUAL(apb_rsp.prdata, expected)
  next_cycle();
  apb_req.psel    = 1'b0;
  apb_req.penable = 1'b0;
endtask

task automatic apb_read(input logic [11:0] addr, input int unsigned waits,
                        input logic [31:0] expected);
  apb_transfer(1'b0, addr, 32'd0, waits, waits, 1'b1, expected);
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                         input int unsigned waits);
  apb_transfer(1'b1, addr, data, waits, waits, 1'b0, 32'd0);
endtask
