// Job record stage of the estimator, with the sizes and scratch addresses it derives per block.
module eu_omp_job #(
    parameter  eu_pkg::eu_cfg_t Cfg      = eu_pkg::EuCfgDefault,
    localparam int unsigned     Contexts = eu_omp_pkg::Contexts
) (
    input logic clk_i,
    input logic rst_ni,
    input logic load_i,
    input eu_pkg::eu_job_t job_i,
    input logic slot_i,
    input logic [Contexts-1:0][2:0] ch_i,
    output logic ready_o,
    output eu_pkg::eu_mode_t mode_o,
    output logic [11:0] pilots_o,
    output logic [8:0] pilot_words_o,  // ceil(P / 8)
    output logic [3:0] fft_log2_o,
    output logic [3:0] phase_log2_o,
    output logic [eu_omp_pkg::AtomWidth-1:0] atom_limit_o,
    output eu_pkg::eu_float_t eta_pilots_o,  // eta P in mantissa units
    output eu_pkg::addr_t [Contexts-1:0] pilot_base_o,
    output eu_pkg::addr_t [Contexts-1:0] h_base_o,
    output eu_pkg::addr_t [Contexts-1:0] info_rd_addr_o,
    output eu_pkg::addr_t [Contexts-1:0] info_wr_addr_o
);

  import eu_pkg::*;
  import eu_omp_pkg::*;

  localparam int unsigned ReadyWait = 2;  // stages behind the record

  typedef logic [AtomWidth-1:0] atom_t;

  // RECORD
  // The record is constant while its job runs, so it is taken with every
  // command and nothing downstream sees the input port.
  eu_mode_t mode_q;
  addr_t    scratch_base_q;
  logic     slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q         <= '0;
      scratch_base_q <= '0;
      slot_q         <= 1'b0;
    end else if (load_i) begin
      mode_q         <= job_i.mode;
      scratch_base_q <= job_i.scratch_base;
      slot_q         <= slot_i;
    end
  end

  assign mode_o = mode_q;

  // SIZES
  logic [ 1:0] wait_q;
  logic [31:0] rs_stride_q;
  logic [31:0] y_stride_q;
  logic [31:0] pilot_stride_q;
  logic [27:0] eta_product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q         <= '0;
      ready_o        <= 1'b0;
      rs_stride_q    <= '0;
      y_stride_q     <= '0;
      pilot_stride_q <= '0;
      eta_product_q  <= '0;
      pilot_words_o  <= '0;
      phase_log2_o   <= '0;
      fft_log2_o     <= '0;
      atom_limit_o   <= '0;
    end else begin
      if (load_i) begin
        wait_q  <= 2'(ReadyWait);
        ready_o <= 1'b0;
      end else if (wait_q != '0) begin
        wait_q  <= wait_q - 1'b1;
        ready_o <= (wait_q == 2'd1);
      end
      rs_stride_q    <= eu_rs_stride(mode_q);
      y_stride_q     <= eu_y_stride(mode_q);
      pilot_stride_q <= eu_pilot_stride(mode_q);
      eta_product_q  <= 28'(mode_q.omp_eta) * 28'(mode_q.pilot_count);
      pilot_words_o  <= 9'((13'(mode_q.pilot_count) + 13'd7) >> 3);
      phase_log2_o   <= 4'(mode_q.omp_o_log2) + mode_q.n_log2;
      fft_log2_o     <= 4'(mode_q.omp_o_log2) + mode_q.n_log2 - mode_q.pilot_dp_log2;
      atom_limit_o   <= atom_t'(mode_q.lg) << mode_q.omp_o_log2;
    end
  end

  assign pilots_o = mode_q.pilot_count;

  // BLOCK OFFSETS
  // Offsets as eu_off_pilot, eu_off_h and eu_off_info give them for channel 0.
  logic [31:0] pilot_offset_q;
  logic [31:0] h_offset_q;
  logic [31:0] info_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_offset_q <= '0;
      h_offset_q     <= '0;
      info_offset_q  <= '0;
      eta_pilots_o   <= FloatZero;
    end else begin
      pilot_offset_q <= ScratchInfoBytes + ((rs_stride_q + y_stride_q) << 4) +
          (slot_q ? pilot_stride_q << 3 : '0);
      h_offset_q <= ScratchInfoBytes + ((rs_stride_q + y_stride_q + pilot_stride_q) << 4) +
          (slot_q ? y_stride_q << 3 : '0);
      info_offset_q <= eu_off_info(slot_q);
      eta_pilots_o <= int_to_float(SumWidth'(eta_product_q), -10'sd8);
    end
  end

  // CONTEXT ADDRESSES
  // A context's channel changes at its claim, and the loader raises its first
  // AR two cycles later, so one register stage fits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pilot_base_o   <= '0;
      h_base_o       <= '0;
      info_rd_addr_o <= '0;
      info_wr_addr_o <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        pilot_base_o[c] <= scratch_base_q +
            addr_t'(32'(pilot_offset_q + pilot_stride_q * 32'(ch_i[c])));
        h_base_o[c] <= scratch_base_q + addr_t'(32'(h_offset_q + y_stride_q * 32'(ch_i[c])));
        info_rd_addr_o[c] <= scratch_base_q + addr_t'(info_offset_q) + addr_t'({ch_i[c], 4'd0});
        info_wr_addr_o[c] <= scratch_base_q + addr_t'(info_offset_q) +
            addr_t'({1'b1, ch_i[c], 4'd0});
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ready_after_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |=> !ready_o)
  else $error("job stage ready in the cycle after a new record");

  a_wait_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= 2'(ReadyWait))
  else $error("job stage wait count out of range");

  a_ready_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i ##1 !load_i [* ReadyWait] |=> ready_o)
  else $error("job stage not ready after its stages");
`endif

endmodule
