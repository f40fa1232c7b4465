// Scratch base addresses of every channel's window, spectrum and pilot array for one block.
module eu_cfo_addr (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_i,
    input  eu_pkg::eu_mode_t                     mode_i,
    input  eu_pkg::addr_t                        scratch_base_i,
    input  logic                                 slot_i,
    output logic                                 ready_o,
    output eu_pkg::addr_t    [eu_pkg::NumCh-1:0] rs_base_o,
    output eu_pkg::addr_t    [eu_pkg::NumCh-1:0] y_base_o,
    output eu_pkg::addr_t    [eu_pkg::NumCh-1:0] pilot_base_o
);

  import eu_pkg::*;

  // The layout functions chain several adders, so the table is built over a
  // few cycles at the start of each block, one adder level per cycle.
  logic  [3:0] step_q;
  addr_t       rs_stride_q;
  addr_t       y_stride_q;
  addr_t       pilot_stride_q;
  addr_t       y_region_q;
  addr_t       pilot_region_q;
  logic        busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      step_q <= '0;
    end else if (busy_q) begin
      step_q <= step_q + 1'b1;
      if (step_q == 4'd11) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign ready_o = !busy_q && !start_i;

  always_ff @(posedge clk_i) begin
    if (busy_q) begin
      unique case (step_q)
        4'd0: begin
          rs_stride_q    <= addr_t'(eu_rs_stride(mode_i));
          y_stride_q     <= addr_t'(eu_y_stride(mode_i));
          pilot_stride_q <= addr_t'(eu_pilot_stride(mode_i));
        end
        4'd1: begin
          rs_base_o[0] <= scratch_base_i + addr_t'(ScratchInfoBytes)
                          + (slot_i ? rs_stride_q << 3 : '0);
          y_region_q <= scratch_base_i + addr_t'(ScratchInfoBytes) + (rs_stride_q << 4);
        end
        4'd2: begin
          y_base_o[0]    <= y_region_q + (slot_i ? y_stride_q << 3 : '0);
          pilot_region_q <= y_region_q + (y_stride_q << 4);
        end
        4'd3: begin
          pilot_base_o[0] <= pilot_region_q + (slot_i ? pilot_stride_q << 3 : '0);
        end
        default: begin
          for (int ch = 1; ch < NumCh; ch++) begin
            if (32'(step_q) == ch + 3) begin
              rs_base_o[ch]    <= rs_base_o[ch-1] + rs_stride_q;
              y_base_o[ch]     <= y_base_o[ch-1] + y_stride_q;
              pilot_base_o[ch] <= pilot_base_o[ch-1] + pilot_stride_q;
            end
          end
        end
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_layout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      busy_q
  ) |-> rs_base_o[NumCh-1] == scratch_base_i + addr_t'(eu_off_rs(
      mode_i, slot_i, 3'(NumCh - 1)
  )) && y_base_o[NumCh-1] == scratch_base_i + addr_t'(eu_off_y(
      mode_i, slot_i, 3'(NumCh - 1)
  )) && pilot_base_o[NumCh-1] == scratch_base_i + addr_t'(eu_off_pilot(
      mode_i, slot_i, 3'(NumCh - 1)
  )))
  else $error("eu_cfo_addr: base table disagrees with the scratch layout");
`endif

endmodule
