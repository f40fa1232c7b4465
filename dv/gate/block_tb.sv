`timescale 1ns / 1ps

module block_tb;
  import eu_pkg::*;
  `include "gate_common.svh"
  `include "gate_apb.svh"

  localparam realtime BclkPeriod = 3 * Period;  // as in the top-level tests
  localparam int unsigned ExitEdges = 3;  // two synchronizer flops and each unit's own
  localparam int unsigned EarlyWaits = 3;  // wait states of a transfer started before the exit
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;

  logic        tdm_bclk = 1'b0;
  logic        tdm_rst_n = 1'b1;
  logic        tdm_fsync = 1'b0;
  eu_axi_req_t axi_req;
  eu_axi_rsp_t axi_rsp;
  logic        irq;
  int unsigned capture_cycles = 8000;

  eu_uam_rx dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tdm_bclk_i (tdm_bclk),
      .tdm_rst_ni (tdm_rst_n),
      .tdm_fsync_i(tdm_fsync),
      .tdm_data_i (4'd0),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .axi_req_o  (axi_req),
      .axi_rsp_i  (axi_rsp),
      .irq_o      (irq)
  );

  // TDM LINES
  // Idle frames of 64 bit clocks, the sync high with the MSB of slot 0.
  int unsigned bit_count = 0;

  always #(BclkPeriod / 2) tdm_bclk = ~tdm_bclk;

  always @(negedge tdm_bclk) begin
    tdm_fsync <= bit_count == 0;
    bit_count <= (bit_count + 1) % 64;
  end

  // CHECKS
  task automatic check_outputs();
    if (in_reset) begin
      `GATE_RESET(apb_rsp.pready)
      `GATE_RESET(axi_req.aw_valid)
      `GATE_RESET(axi_req.w_valid)
      `GATE_RESET(axi_req.ar_valid)
    end
    `GATE_KNOWN(irq)
    `GATE_KNOWN(apb_rsp.pready)
    `GATE_KNOWN_IF(apb_rsp.pready, apb_rsp.pslverr)
    `GATE_KNOWN_IF(apb_rsp.pready && !apb_req.pwrite, apb_rsp.prdata)
    `GATE_KNOWN(axi_req.aw_valid)
    `GATE_KNOWN(axi_req.w_valid)
    `GATE_KNOWN(axi_req.ar_valid)
    `GATE_KNOWN(axi_req.b_ready)
    `GATE_KNOWN(axi_req.r_ready)
    `GATE_KNOWN_IF(axi_req.aw_valid, axi_req.aw)
    `GATE_KNOWN_IF(axi_req.w_valid, axi_req.w)
    `GATE_KNOWN_IF(axi_req.ar_valid, axi_req.ar)
  endtask

  // AXI MEMORY
  // Always ready, answers every burst in order and returns zero data. Each burst is held to
  // the rules of the interface specification.
  id_t         aw_id              [$];
  int unsigned aw_beats           [$];
  int unsigned w_beat = 0;
  id_t         b_id               [$];
  int unsigned b_due              [$];
  id_t         r_id               [$];
  int unsigned r_beats            [$];
  int unsigned r_beat = 0;
  int unsigned bursts_written = 0;

  task automatic check_burst(input eu_axi_ax_t ax);
    `GATE_EQUAL(ax.size, 3'd4)
    `GATE_EQUAL(ax.burst, 2'b01)
    `GATE_EQUAL(ax.cache, 4'b0011)
    `GATE_EQUAL({ax.lock, ax.prot, ax.qos}, '0)
    if (ax.len > 8'd15) report(KindResult, $sformatf("burst of %0d beats", ax.len + 1));
    if (ax.addr[3:0] != 4'd0) report(KindResult, $sformatf("unaligned burst at %h", ax.addr));
    if ({1'b0, ax.addr[11:4]} + {1'b0, ax.len} > 9'd255) begin
      report(KindResult, $sformatf("burst at %h crosses 4 KB", ax.addr));
    end
  endtask

  always @(negedge clk) begin
    if (!in_reset) begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        check_burst(axi_req.aw);
        aw_id.push_back(axi_req.aw.id);
        aw_beats.push_back(int'(axi_req.aw.len) + 1);
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (aw_beats.size() == 0) report(KindResult, "W beat ahead of its AW");
        else begin
          w_beat++;
          `GATE_EQUAL(axi_req.w.last, w_beat == aw_beats[0])
          if (w_beat == aw_beats[0]) begin
            b_id.push_back(aw_id.pop_front());
            b_due.push_back(cycle + 2);
            void'(aw_beats.pop_front());
            w_beat = 0;
            bursts_written++;
          end
        end
      end
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        check_burst(axi_req.ar);
        r_id.push_back(axi_req.ar.id);
        r_beats.push_back(int'(axi_req.ar.len) + 1);
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        void'(b_id.pop_front());
        void'(b_due.pop_front());
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        r_beat++;
        if (r_beat == r_beats[0]) begin
          void'(r_id.pop_front());
          void'(r_beats.pop_front());
          r_beat = 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    #(Period / 8);
    axi_rsp.aw_ready = !in_reset;
    axi_rsp.w_ready  = !in_reset;
    axi_rsp.ar_ready = !in_reset;
    axi_rsp.b_valid  = !in_reset && b_due.size() != 0 && b_due[0] <= cycle;
    axi_rsp.b.id     = b_id.size() != 0 ? b_id[0] : '0;
    axi_rsp.b.resp   = AxiRespOkay;
    axi_rsp.r_valid  = !in_reset && r_id.size() != 0;
    axi_rsp.r.id     = r_id.size() != 0 ? r_id[0] : '0;
    axi_rsp.r.data   = '0;
    axi_rsp.r.resp   = AxiRespOkay;
    axi_rsp.r.last   = r_id.size() != 0 && r_beat + 1 == r_beats[0];
  end

  // STIMULUS
  initial begin
    void'($value$plusargs("capture_cycles=%d", capture_cycles));
    apb_req = '0;
    axi_rsp = '0;

    // An access phase is held through the reset, and must not complete. The first transfer
    // starts in the first cycle after the release, before the block leaves reset.
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b1;
    apb_req.paddr = RegId;
    fork
      begin
        #(Period / 8);
        if (!no_reset) tdm_rst_n = 1'b0;
        wait (released);
        tdm_rst_n = 1'b1;
      end
      reset_sequence(ExitEdges);
      begin
        wait (released);
        apb_req = '0;
        next_cycle();
        apb_transfer(1'b0, RegId, 32'd0, 0, EarlyWaits, 1'b1, 32'h4555_5258);
      end
    join

    repeat (64) next_cycle();
    apb_read(RegVersion, 1, 32'h0001_0000);
    apb_read(RegCtrl, 1, 32'h0000_0000);

    // Capture of idle frames, which the ring writer sends to memory in bursts of eight frames.
    apb_write(RegCtrl, 32'h0000_0001, 1);
    repeat (capture_cycles) next_cycle();
    if (bursts_written == 0) report(KindResult, "no ring burst written");
    $display("gate: %0d bursts written", bursts_written);
    finish("eu_uam_rx");
  end

endmodule
