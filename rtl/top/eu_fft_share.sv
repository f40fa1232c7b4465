// Port A of the shared FFT, lent to the refinement pass while it runs.
module eu_fft_share #(
    parameter type fft_req_t = eu_pkg::eu_fft_req_t,
    parameter type fft_rsp_t = eu_pkg::eu_fft_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     refine_busy_i,
    input  fft_req_t cfo_req_i,
    output fft_rsp_t cfo_rsp_o,
    input  fft_req_t refine_req_i,
    output fft_rsp_t refine_rsp_o,
    input  fft_req_t omp_req_i,      // port B, checked only
    output fft_req_t fft_req_o,
    input  fft_rsp_t fft_rsp_i
);

  // PORT A SELECT
  // The pass runs only between jobs, when eu_cfo and eu_omp have no transform in flight,
  // so port A follows busy with no handover state.
  always_comb begin
    fft_req_o    = refine_busy_i ? refine_req_i : cfo_req_i;
    cfo_rsp_o    = fft_rsp_i;
    refine_rsp_o = fft_rsp_i;
    if (refine_busy_i) begin
      cfo_rsp_o.cmd_ready = 1'b0;
      cfo_rsp_o.in_ready  = 1'b0;
      cfo_rsp_o.out_valid = 1'b0;
    end else begin
      refine_rsp_o.cmd_ready = 1'b0;
      refine_rsp_o.in_ready  = 1'b0;
      refine_rsp_o.out_valid = 1'b0;
    end
  end

  // ASSERTIONS
  // Port A belongs to the pass while it runs, and eu_omp stays off the engine
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refine_busy_i |-> !cfo_req_i.cmd_valid && !cfo_req_i.in_valid && !omp_req_i.cmd_valid)
  else $error("%m: transform request from eu_cfo or eu_omp during the refinement pass");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !refine_busy_i |-> !refine_req_i.cmd_valid && !refine_req_i.in_valid)
  else $error("%m: transform request from the refinement pass while it is idle");

endmodule
