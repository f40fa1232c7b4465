// Write port of the estimator, frequency response bursts and the info beat.
module eu_omp_wr #(
    parameter eu_pkg::eu_cfg_t Cfg       = eu_pkg::EuCfgDefault,
    parameter type             mem_req_t = eu_pkg::eu_mem_req_t,
    parameter type             mem_rsp_t = eu_pkg::eu_mem_rsp_t,
    parameter int unsigned     Depth     = 16                     // groups of eight bins
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    abort_i,
    input  logic                                    start_i,        // new channel
    input  eu_pkg::addr_t                           h_base_i,
    input  logic                                    h_valid_i,
    input  eu_pkg::cplx16_t [eu_omp_pkg::Lanes-1:0] h_i,
    output logic                                    h_pop_o,
    output logic                                    h_idle_o,
    input  logic                                    info_valid_i,
    input  eu_pkg::addr_t                           info_addr_i,
    input  eu_pkg::data_t                           info_i,
    output logic                                    info_done_o,
    output logic                                    idle_o,         // every B response in
    input  logic                                    error_clear_i,
    output logic                                    error_o,
    output mem_req_t                                wr_req_o,
    input  mem_rsp_t                                wr_rsp_i
);

  import eu_pkg::*;

  localparam int unsigned GroupWidth = $bits(cplx16_t) * eu_omp_pkg::Lanes;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned BurstGroups = 8;

  // GROUP BUFFER
  logic                  fifo_full;
  logic                  fifo_empty;
  logic                  fifo_pop;
  logic [GroupWidth-1:0] fifo_data;
  logic [CountWidth-1:0] fifo_count;

  eu_omp_hbuf #(
      .Width(GroupWidth),
      .Depth(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (h_valid_i),
      .data_i (h_i),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .data_o (fifo_data),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  // BURST STATE
  logic [CountWidth-1:0] owed_q;  // groups behind accepted AW bursts
  logic                  half_q;  // second beat of the head group
  logic [           9:0] burst_q;
  logic [           2:0] outstanding_q;
  logic                  info_aw_q;  // info AW accepted, W beat owed
  logic                  info_pending;
  logic                  h_aw;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;

  logic                  h_hold_q;  // AW raised and not yet taken

  assign h_aw = h_hold_q ||
                (!abort_i && (fifo_count - owed_q >= CountWidth'(BurstGroups)) &&
                 (outstanding_q < 3'(Cfg.MemOutstanding)) && !info_aw_q);
  assign info_pending = info_valid_i && !info_aw_q && (owed_q == '0) && fifo_empty &&
                        (outstanding_q < 3'(Cfg.MemOutstanding)) && !info_done_o;

  always_comb begin
    wr_req_o          = '0;
    wr_req_o.b_ready  = 1'b1;
    wr_req_o.r_ready  = 1'b1;
    wr_req_o.aw_valid = h_aw || info_pending;
    wr_req_o.aw_addr  = h_aw ? h_base_i + addr_t'({burst_q, 8'd0}) : info_addr_i;
    wr_req_o.aw_len   = h_aw ? 4'd15 : 4'd0;
    wr_req_o.w_valid  = (owed_q != '0) || info_aw_q;
    wr_req_o.w_strb   = '1;
    if (owed_q != '0) begin
      wr_req_o.w_data = half_q ? fifo_data[GroupWidth-1:GroupWidth/2] : fifo_data[GroupWidth/2-1:0];
      wr_req_o.w_last = half_q && (owed_q[2:0] == 3'd1);
    end else begin
      wr_req_o.w_data = info_i;
      wr_req_o.w_last = 1'b1;
    end
  end

  assign aw_fire = wr_req_o.aw_valid && wr_rsp_i.aw_ready;
  assign w_fire = wr_req_o.w_valid && wr_rsp_i.w_ready;
  assign b_fire = wr_rsp_i.b_valid;
  assign fifo_pop = (w_fire && owed_q != '0 && half_q) ||
                    (abort_i && owed_q == '0 && !h_hold_q && !fifo_empty);
  assign h_pop_o = fifo_pop;
  assign h_idle_o = fifo_empty && (owed_q == '0);
  assign idle_o = (outstanding_q == '0) && !info_aw_q && (owed_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q        <= '0;
      h_hold_q      <= 1'b0;
      half_q        <= 1'b0;
      burst_q       <= '0;
      outstanding_q <= '0;
      info_aw_q     <= 1'b0;
      info_done_o   <= 1'b0;
      error_o       <= 1'b0;
    end else begin
      info_done_o <= 1'b0;
      h_hold_q    <= h_aw && !wr_rsp_i.aw_ready;
      outstanding_q <= outstanding_q + 3'(aw_fire) - 3'(b_fire);
      if (start_i) burst_q <= '0;
      if (aw_fire && h_aw) begin
        burst_q <= burst_q + 1'b1;
      end
      if (aw_fire && !h_aw) info_aw_q <= 1'b1;
      if (w_fire && owed_q == '0) begin
        info_aw_q   <= 1'b0;
        info_done_o <= 1'b1;
      end
      if (w_fire && owed_q != '0) half_q <= !half_q;
      owed_q <= owed_q + ((aw_fire && h_aw) ? CountWidth'(BurstGroups) : '0) -
                CountWidth'(w_fire && owed_q != '0 && half_q);
      if (error_clear_i) begin
        error_o <= 1'b0;
      end else if (b_fire && wr_rsp_i.b_resp != 2'b00) begin
        error_o <= 1'b1;
      end
    end
  end

  // ASSERTIONS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !h_valid_i || (!fifo_full))
  else $error("frequency response buffer overflow");

  a_w_data_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (owed_q == '0) || !fifo_empty)
  else $error("W beat owed while the head group is not visible");

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wr_rsp_i.b_valid) ||
      (outstanding_q != '0))
  else $error("B response without a write burst");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      wr_req_o.aw_valid && !wr_rsp_i.aw_ready
  ) || wr_req_o.aw_valid)
  else $error("AW dropped before it was taken");

endmodule
