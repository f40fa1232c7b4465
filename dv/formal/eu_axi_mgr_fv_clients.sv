// Memory port clients that keep the port rule, one burst length per port.
module eu_axi_mgr_fv_clients
  import eu_pkg::*;
#(
    parameter int unsigned LenWidth = 2
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic        [NumMemPorts-1:0]               aw_want_i,
    input  logic        [NumMemPorts-1:0]               ar_want_i,
    input  logic        [NumMemPorts-1:0][LenWidth-1:0] len_i,      // beats minus one, held
    output eu_mem_req_t [NumMemPorts-1:0]               mem_req_o,
    input  eu_mem_rsp_t [NumMemPorts-1:0]               mem_rsp_i
);

  for (genvar p = 0; p < NumMemPorts; p++) begin : g_port
    logic                aw_valid_q;
    logic                ar_valid_q;
    logic [         2:0] pending_q;  // bursts granted with beats left
    logic [LenWidth-1:0] beat_q;
    logic                aw_done;
    logic                w_done;
    logic                last_done;

    assign aw_done   = aw_valid_q && mem_rsp_i[p].aw_ready;
    assign w_done    = mem_req_o[p].w_valid && mem_rsp_i[p].w_ready;
    assign last_done = w_done && mem_req_o[p].w_last;

    // REQUESTS
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aw_valid_q <= 1'b0;
        ar_valid_q <= 1'b0;
      end else begin
        if (aw_done) begin
          aw_valid_q <= 1'b0;
        end else if (aw_want_i[p] && pending_q < 3'd6) begin
          aw_valid_q <= 1'b1;
        end
        if (ar_valid_q && mem_rsp_i[p].ar_ready) begin
          ar_valid_q <= 1'b0;
        end else if (ar_want_i[p]) begin
          ar_valid_q <= 1'b1;
        end
      end
    end

    // WRITE BEATS
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= '0;
        beat_q    <= '0;
      end else begin
        pending_q <= pending_q + 3'(aw_done) - 3'(last_done);
        if (w_done) begin
          beat_q <= last_done ? '0 : beat_q + 1'b1;
        end
      end
    end

    always_comb begin
      mem_req_o[p]          = '0;
      mem_req_o[p].aw_valid = aw_valid_q;
      mem_req_o[p].aw_len   = 4'(len_i[p]);
      mem_req_o[p].w_valid  = (pending_q != '0);
      mem_req_o[p].w_data   = data_t'({4'(p), 4'(beat_q)});
      mem_req_o[p].w_last   = (beat_q == len_i[p]);
      mem_req_o[p].b_ready  = 1'b1;
      mem_req_o[p].ar_valid = ar_valid_q;
      mem_req_o[p].ar_len   = 4'(len_i[p]);
      mem_req_o[p].r_ready  = 1'b1;
    end
  end

endmodule
