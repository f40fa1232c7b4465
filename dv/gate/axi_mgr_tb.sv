`timescale 1ns / 1ps

module axi_mgr_tb;
  import eu_pkg::*;
  `include "gate_common.svh"

  localparam int unsigned WritePort = MemRingWr;
  localparam int unsigned ReadPort = MemOmpRd;
  localparam logic [39:0] WriteAddr = 40'h00_0000_1000;
  localparam logic [39:0] ReadAddr = 40'h00_0000_2000;

  eu_mem_req_t [NumMemPorts-1:0] mem_req;
  eu_mem_rsp_t [NumMemPorts-1:0] mem_rsp;
  eu_axi_req_t                   axi_req;
  eu_axi_rsp_t                   axi_rsp;

  eu_axi_mgr dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  // CLIENT PORTS
  // Icarus takes no variable index into an array of structs, so each port's controls are
  // gathered into vectors here.
  logic [NumMemPorts-1:0] aw_ready, w_ready, ar_ready, b_valid, r_valid;
  logic [NumMemPorts-1:0] b_unknown, r_unknown;  // a response field unknown under its valid

  for (genvar p = 0; p < NumMemPorts; p++) begin : g_port
    eu_mem_rsp_t rsp;
    logic [DataWidth+2:0] r_fields;
    assign rsp = mem_rsp[p];
    assign aw_ready[p] = rsp.aw_ready;
    assign w_ready[p] = rsp.w_ready;
    assign ar_ready[p] = rsp.ar_ready;
    assign b_valid[p] = rsp.b_valid;
    assign r_valid[p] = rsp.r_valid;
    assign b_unknown[p] = rsp.b_valid === 1'b1 && `GATE_UNKNOWN(rsp.b_resp);
    assign r_fields = {rsp.r_data, rsp.r_resp, rsp.r_last};
    assign r_unknown[p] = rsp.r_valid === 1'b1 && `GATE_UNKNOWN(r_fields);
  end

  // CHECKS
  task automatic check_outputs();
    if (in_reset) begin
      `GATE_RESET(aw_ready)
      `GATE_RESET(w_ready)
      `GATE_RESET(ar_ready)
      `GATE_RESET(b_valid)
      `GATE_RESET(r_valid)
      `GATE_RESET(axi_req.aw_valid)
      `GATE_RESET(axi_req.w_valid)
      `GATE_RESET(axi_req.ar_valid)
    end
    `GATE_KNOWN(aw_ready)
    `GATE_KNOWN(w_ready)
    `GATE_KNOWN(ar_ready)
    `GATE_KNOWN(b_valid)
    `GATE_KNOWN(r_valid)
    if ({b_unknown, r_unknown} !== '0) begin
      report(KindUnknown, $sformatf("response under valid, B %b R %b", b_unknown, r_unknown));
    end
    `GATE_KNOWN(axi_req.aw_valid)
    `GATE_KNOWN(axi_req.w_valid)
    `GATE_KNOWN(axi_req.ar_valid)
    `GATE_KNOWN(axi_req.b_ready)
    `GATE_KNOWN(axi_req.r_ready)
    `GATE_KNOWN_IF(axi_req.aw_valid, axi_req.aw)
    `GATE_KNOWN_IF(axi_req.w_valid, axi_req.w)
    `GATE_KNOWN_IF(axi_req.ar_valid, axi_req.ar)
  endtask

  function automatic data_t word_of(input logic [39:0] addr, input int unsigned beat);
    return {4{32'(addr) + 32'(beat) * 32'h0101_0101}};
  endfunction

  // AXI MEMORY
  // Takes every AW, W and AR at once, answers B two cycles after the last W beat and returns
  // read beats back to back. Transactions are answered in order.
  id_t                b_id       [$];
  int unsigned        b_due      [$];
  id_t                aw_id      [$];
  id_t                r_id       [$];
  logic        [39:0] r_addr     [$];
  int unsigned        r_beats    [$];
  int unsigned        r_beat = 0;
  int unsigned aw_count = 0, w_count = 0, ar_count = 0;

  always @(negedge clk) begin
    if (!in_reset) begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        `GATE_EQUAL(axi_req.aw.id, id_t'(WritePort))
        `GATE_EQUAL(axi_req.aw.addr, WriteAddr)
        `GATE_EQUAL(axi_req.aw.len, 8'd1)
        `GATE_EQUAL(axi_req.aw.size, 3'd4)
        `GATE_EQUAL(axi_req.aw.burst, 2'b01)
        `GATE_EQUAL(axi_req.aw.cache, 4'b0011)
        `GATE_EQUAL({axi_req.aw.lock, axi_req.aw.prot, axi_req.aw.qos}, '0)
        aw_id.push_back(axi_req.aw.id);
        aw_count++;
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        `GATE_EQUAL(axi_req.w.data, word_of(WriteAddr, w_count))
        `GATE_EQUAL(axi_req.w.strb, '1)
        `GATE_EQUAL(axi_req.w.last, w_count == 1)
        if (axi_req.w.last && aw_id.size() != 0) begin
          b_id.push_back(aw_id.pop_front());
          b_due.push_back(cycle + 2);
        end
        w_count++;
      end
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        `GATE_EQUAL(axi_req.ar.id, id_t'(ReadPort))
        `GATE_EQUAL(axi_req.ar.addr, ReadAddr)
        `GATE_EQUAL(axi_req.ar.len, 8'd1)
        `GATE_EQUAL(axi_req.ar.size, 3'd4)
        `GATE_EQUAL(axi_req.ar.burst, 2'b01)
        r_id.push_back(axi_req.ar.id);
        r_addr.push_back(axi_req.ar.addr);
        r_beats.push_back(int'(axi_req.ar.len) + 1);
        ar_count++;
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        void'(b_id.pop_front());
        void'(b_due.pop_front());
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        r_beat++;
        if (r_beat == r_beats[0]) begin
          void'(r_id.pop_front());
          void'(r_addr.pop_front());
          void'(r_beats.pop_front());
          r_beat = 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    #(Period / 8);
    axi_rsp.b_valid = !in_reset && b_due.size() != 0 && b_due[0] <= cycle;
    axi_rsp.b.id    = b_id.size() != 0 ? b_id[0] : '0;
    axi_rsp.b.resp  = AxiRespOkay;
    axi_rsp.r_valid = !in_reset && r_id.size() != 0;
    if (r_id.size() != 0) begin
      axi_rsp.r.id   = r_id[0];
      axi_rsp.r.data = word_of(r_addr[0], r_beat);
      axi_rsp.r.resp = AxiRespOkay;
      axi_rsp.r.last = r_beat + 1 == r_beats[0];
    end
  end

  // CLIENTS
  eu_mem_req_t offer, idle;

  task automatic write_burst();
    mem_req[WritePort].aw_valid = 1'b1;
    mem_req[WritePort].aw_addr  = WriteAddr;
    mem_req[WritePort].aw_len   = 4'd1;
    mem_req[WritePort].b_ready  = 1'b1;
    `GATE_WAIT(mem_rsp[WritePort].aw_ready, 100)
    next_cycle();
    mem_req[WritePort].aw_valid = 1'b0;
    for (int beat = 0; beat < 2; beat++) begin
      mem_req[WritePort].w_valid = 1'b1;
      mem_req[WritePort].w_data  = word_of(WriteAddr, beat);
      mem_req[WritePort].w_strb  = '1;
      mem_req[WritePort].w_last  = beat == 1;
      `GATE_WAIT(mem_rsp[WritePort].w_ready, 100)
      next_cycle();
    end
    mem_req[WritePort].w_valid = 1'b0;
    `GATE_WAIT(mem_rsp[WritePort].b_valid, 100)
    `GATE_EQUAL(mem_rsp[WritePort].b_resp, AxiRespOkay)
    next_cycle();
  endtask

  task automatic read_burst();
    mem_req[ReadPort].ar_valid = 1'b1;
    mem_req[ReadPort].ar_addr  = ReadAddr;
    mem_req[ReadPort].ar_len   = 4'd1;
    mem_req[ReadPort].r_ready  = 1'b1;
    `GATE_WAIT(mem_rsp[ReadPort].ar_ready, 100)
    next_cycle();
    mem_req[ReadPort].ar_valid = 1'b0;
    for (int beat = 0; beat < 2; beat++) begin
      `GATE_WAIT(mem_rsp[ReadPort].r_valid, 100)
      `GATE_EQUAL(mem_rsp[ReadPort].r_data, word_of(ReadAddr, beat))
      `GATE_EQUAL(mem_rsp[ReadPort].r_resp, AxiRespOkay)
      `GATE_EQUAL(mem_rsp[ReadPort].r_last, beat == 1)
      next_cycle();
    end
  endtask

  // STIMULUS
  initial begin
    idle = '0;
    idle.b_ready = 1'b1;
    idle.r_ready = 1'b1;
    offer = idle;
    offer.aw_valid = 1'b1;
    offer.w_valid = 1'b1;
    offer.ar_valid = 1'b1;
    axi_rsp = '0;

    // Every client offers a request through the reset, and the memory is ready for all of them.
    mem_req = {NumMemPorts{offer}};
    axi_rsp.aw_ready = 1'b1;
    axi_rsp.w_ready = 1'b1;
    axi_rsp.ar_ready = 1'b1;
    fork
      reset_sequence(1);
      begin
        wait (released);
        mem_req = {NumMemPorts{idle}};
      end
    join

    repeat (64) next_cycle();
    write_burst();
    read_burst();
    repeat (64) @(posedge clk);

    `GATE_EQUAL(aw_count, 1)
    `GATE_EQUAL(w_count, 2)
    `GATE_EQUAL(ar_count, 1)
    finish("eu_axi_mgr");
  end

endmodule
