`timescale 1ns / 1ps

module regs_tb;
  import eu_pkg::*;
  `include "gate_common.svh"
  `include "gate_apb.svh"

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;

  eu_mode_t           mode;
  logic               capture_en;
  logic               det_en;
  eu_tbl_wr_t         tbl_wr;
  eu_map_rsp_t        map_rsp_a;
  eu_map_rsp_t        map_rsp_b;
  addr_t              desc_base;
  logic        [15:0] desc_count;
  logic        [15:0] desc_tail;
  logic               desc_clear;
  logic               abort;
  logic               irq;

  eu_regs dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .mode_o          (mode),
      .capture_en_o    (capture_en),
      .det_en_o        (det_en),
      .boundary_i      (1'b0),
      .claims_held_i   (1'b0),
      .bank_use_i      ('0),
      .tbl_wr_o        (tbl_wr),
      .map_req_a_i     ('0),
      .map_rsp_a_o     (map_rsp_a),
      .map_req_b_i     ('0),
      .map_rsp_b_o     (map_rsp_b),
      .desc_base_o     (desc_base),
      .desc_count_o    (desc_count),
      .desc_tail_o     (desc_tail),
      .desc_head_i     (16'd0),
      .desc_clear_o    (desc_clear),
      .abort_o         (abort),
      .health_i        ('0),
      .capture_gaps_i  (32'd0),
      .commit_ptr_i    ('0),
      .job_active_i    (1'b0),
      .job_i           ('0),
      .refine_no_peak_i(1'b0),
      .ring_drop_i     (1'b0),
      .packet_drop_i   (2'd0),
      .irq_events_i    ('0),
      .irq_o           (irq)
  );

  // CHECKS
  // The active set and the descriptor registers have reset values, so they are known as well.
  task automatic check_outputs();
    if (in_reset) begin
      `GATE_RESET(apb_rsp.pready)
      `GATE_RESET(capture_en)
      `GATE_RESET(det_en)
      `GATE_RESET(tbl_wr.valid)
      `GATE_RESET(map_rsp_a.valid)
      `GATE_RESET(map_rsp_b.valid)
      `GATE_RESET(desc_clear)
      `GATE_RESET(abort)
      `GATE_RESET(irq)
    end
    `GATE_KNOWN(apb_rsp.pready)
    `GATE_KNOWN_IF(apb_rsp.pready, apb_rsp.pslverr)
    `GATE_KNOWN_IF(apb_rsp.pready && !apb_req.pwrite, apb_rsp.prdata)
    `GATE_KNOWN(capture_en)
    `GATE_KNOWN(det_en)
    `GATE_KNOWN(tbl_wr.valid)
    `GATE_KNOWN_IF(tbl_wr.valid, tbl_wr)
    `GATE_KNOWN(map_rsp_a.valid)
    `GATE_KNOWN(map_rsp_b.valid)
    `GATE_KNOWN(desc_clear)
    `GATE_KNOWN(abort)
    `GATE_KNOWN(irq)
    if (!in_reset) begin
      `GATE_KNOWN(mode)
      `GATE_KNOWN(desc_base)
      `GATE_KNOWN(desc_count)
      `GATE_KNOWN(desc_tail)
    end
  endtask

  // STIMULUS
  logic [31:0] data;

  initial begin
    apb_req = '0;

    // An access phase is held through the reset, and must not complete.
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b1;
    apb_req.paddr = RegId;
    fork
      reset_sequence(1);
      begin
        wait (released);
        apb_req = '0;
      end
    join

    repeat (64) next_cycle();
    apb_read(RegId, 1, 32'h4555_5258);
    apb_read(RegVersion, 1, 32'h0001_0000);
    apb_read(RegCtrl, 1, 32'h0000_0000);
    `GATE_EQUAL({capture_en, det_en}, 2'b00)
    apb_write(RegCtrl, 32'h0000_0003, 1);
    repeat (2) next_cycle();
    `GATE_EQUAL({capture_en, det_en}, 2'b11)
    apb_read(RegCtrl, 1, 32'h0000_0003);
    repeat (64) next_cycle();
    finish("eu_regs");
  end

endmodule
