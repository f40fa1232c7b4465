// Shared memory-based FFT engine with two client ports and three buffers.
module eu_fft #(
    parameter eu_pkg::eu_cfg_t Cfg = eu_pkg::EuCfgDefault,
    parameter type fft_req_t = eu_pkg::eu_fft_req_t,
    parameter type fft_rsp_t = eu_pkg::eu_fft_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  fft_req_t a_req_i,
    output fft_rsp_t a_rsp_o,
    input  fft_req_t b_req_i,
    output fft_rsp_t b_rsp_o
);

  import eu_pkg::cplx18_t;

  // RESET RELEASE
  logic rst_n;

  eu_rst_sync #(
      .Stages(1)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned AddrWidth = Cfg.FftMaxLog2;
  localparam int unsigned RowWidth = AddrWidth - 2;
  localparam int unsigned BankDepth = 1 << RowWidth;
  localparam int unsigned CountWidth = AddrWidth + 1;
  localparam int unsigned NumBuffers = 3;
  localparam int unsigned Lanes = 4;
  localparam int unsigned WordWidth = 2 * eu_pkg::FftDataWidth;
  localparam int unsigned OutDepth = 4;

  typedef logic [1:0] buf_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [3:0] log2n_t;

  function automatic logic [1:0] bank_of(logic [AddrWidth-1:0] address);
    logic even_bits;
    logic odd_bits;
    even_bits = 1'b0;
    odd_bits  = address[0];
    for (int bit_index = 0; bit_index < AddrWidth; bit_index++) begin
      if (bit_index % 2 == 0) begin
        even_bits ^= address[bit_index];
      end else begin
        odd_bits ^= address[bit_index];
      end
    end
    return {odd_bits, even_bits};
  endfunction

  function automatic logic [18:0] magnitude(cplx18_t value);
    logic [17:0] abs_re;
    logic [17:0] abs_im;
    abs_re = value.re[17] ? 18'(-value.re) : 18'(value.re);
    abs_im = value.im[17] ? 18'(-value.im) : 18'(value.im);
    if (abs_re > abs_im) begin
      return 19'(abs_re) + 19'(abs_im >> 1);
    end
    return 19'(abs_im) + 19'(abs_re >> 1);
  endfunction

  function automatic logic [3:0] clamp_log2n(logic [3:0] log2n);
    if (32'(log2n) < Cfg.FftMinLog2) begin
      return 4'(Cfg.FftMinLog2);
    end else if (32'(log2n) > Cfg.FftMaxLog2) begin
      return 4'(Cfg.FftMaxLog2);
    end
    return log2n;
  endfunction

  // STAGE STATE
  logic                        load_active_q;
  logic                        load_client_q;  // 0 for client A
  logic                        load_inverse_q;
  logic        [          3:0] load_log2n_q;
  buf_t                        load_buf_q;
  count_t                      load_count_q;
  logic        [         18:0] load_max_q;

  logic                        lw_valid_q;
  buf_t                        lw_buf_q;
  logic        [AddrWidth-1:0] lw_addr_q;
  cplx18_t                     lw_data_q;
  logic                        lm_valid_q;  // magnitude of the last loaded point
  logic        [         18:0] lm_value_q;

  logic                        comp_active_q;
  logic                        comp_done_q;
  logic                        comp_client_q;
  logic        [          3:0] comp_log2n_q;
  buf_t                        comp_src_q;
  buf_t                        comp_scratch_q;
  buf_t                        comp_result_q;
  logic signed [          6:0] comp_exp_q;

  logic                        unl_active_q;
  logic                        unl_client_q;
  logic        [          3:0] unl_log2n_q;
  buf_t                        unl_buf_q;
  logic signed [          6:0] unl_exp_q;
  count_t                      unl_issued_q;
  logic                        unl_inflight_q;
  buf_t                        unl_rd_buf_q;
  logic        [          1:0] unl_rd_bank_q;
  logic                        unl_rd_last_q;

  // CLIENT PORT REGISTERS
  logic        [          1:0] port_cmd_valid;
  log2n_t      [          1:0] port_cmd_log2n;
  logic        [          1:0] port_cmd_inverse;
  logic        [          1:0] port_cmd_take;
  logic        [          1:0] port_in_valid;
  cplx18_t     [          1:0] port_in_data;
  logic        [          1:0] port_in_take;
  logic        [          1:0] port_out_valid;
  logic        [          1:0] port_out_ready;
  logic        [          1:0] port_out_held;
  cplx18_t                     out_word;
  logic                        out_last;

  eu_fft_port #(
      .fft_req_t(fft_req_t),
      .fft_rsp_t(fft_rsp_t)
  ) u_port_a (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .req_i        (a_req_i),
      .rsp_o        (a_rsp_o),
      .cmd_valid_o  (port_cmd_valid[0]),
      .cmd_log2n_o  (port_cmd_log2n[0]),
      .cmd_inverse_o(port_cmd_inverse[0]),
      .cmd_take_i   (port_cmd_take[0]),
      .in_valid_o   (port_in_valid[0]),
      .in_data_o    (port_in_data[0]),
      .in_take_i    (port_in_take[0]),
      .out_valid_i  (port_out_valid[0]),
      .out_ready_o  (port_out_ready[0]),
      .out_data_i   (out_word),
      .out_last_i   (out_last),
      .out_exp_i    (unl_exp_q),
      .out_held_o   (port_out_held[0])
  );

  eu_fft_port #(
      .fft_req_t(fft_req_t),
      .fft_rsp_t(fft_rsp_t)
  ) u_port_b (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .req_i        (b_req_i),
      .rsp_o        (b_rsp_o),
      .cmd_valid_o  (port_cmd_valid[1]),
      .cmd_log2n_o  (port_cmd_log2n[1]),
      .cmd_inverse_o(port_cmd_inverse[1]),
      .cmd_take_i   (port_cmd_take[1]),
      .in_valid_o   (port_in_valid[1]),
      .in_data_o    (port_in_data[1]),
      .in_take_i    (port_in_take[1]),
      .out_valid_i  (port_out_valid[1]),
      .out_ready_o  (port_out_ready[1]),
      .out_data_i   (out_word),
      .out_last_i   (out_last),
      .out_exp_i    (unl_exp_q),
      .out_held_o   (port_out_held[1])
  );

  // ARBITRATION
  // run_q holds every command off until the first clock edge after reset.
  logic       run_q;
  logic [1:0] cmd_request;
  logic [1:0] cmd_grant;
  logic       load_free;
  logic       cmd_accept;
  logic [3:0] cmd_log2n;
  logic       cmd_inverse;

  assign cmd_request   = port_cmd_valid;
  assign load_free     = run_q && !load_active_q;
  assign cmd_accept    = load_free && (cmd_request != '0);
  assign cmd_log2n     = cmd_grant[1] ? port_cmd_log2n[1] : port_cmd_log2n[0];
  assign cmd_inverse   = cmd_grant[1] ? port_cmd_inverse[1] : port_cmd_inverse[0];
  assign port_cmd_take = cmd_accept ? cmd_grant : 2'b00;

  eu_rr_arb #(
      .N(2)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (cmd_request),
      .gnt_o    (cmd_grant),
      .advance_i(load_free)
  );

  // Load into a buffer that compute does not hold, preferring one that is not unloading.
  logic [NumBuffers-1:0] held_by_compute;
  logic [NumBuffers-1:0] held_by_unload;
  buf_t                  load_target;

  always_comb begin
    load_target = '0;
    for (int b = NumBuffers - 1; b >= 0; b--) begin
      held_by_compute[b] = comp_active_q
                           && (buf_t'(b) == comp_src_q || buf_t'(b) == comp_scratch_q);
      held_by_unload[b] = unl_active_q && buf_t'(b) == unl_buf_q;
    end
    for (int b = NumBuffers - 1; b >= 0; b--) begin
      if (!held_by_compute[b]) begin
        load_target = buf_t'(b);
      end
    end
    for (int b = NumBuffers - 1; b >= 0; b--) begin
      if (!held_by_compute[b] && !held_by_unload[b]) begin
        load_target = buf_t'(b);
      end
    end
  end

  // LOAD
  // A load that shares its buffer with an unload stays behind the unload's read pointer.
  count_t  load_size;
  logic    load_open;
  logic    load_accept;
  logic    in_valid;
  cplx18_t in_data;
  logic    loaded;

  assign load_size = count_t'(1) << load_log2n_q;
  assign in_valid = port_in_valid[load_client_q];
  assign in_data = port_in_data[load_client_q];
  assign port_in_take = {load_accept && load_client_q, load_accept && !load_client_q};
  assign load_open   = load_active_q && (load_count_q != load_size)
                       && !(unl_active_q && unl_buf_q == load_buf_q
                            && load_count_q >= unl_issued_q);
  assign load_accept = load_open && in_valid;
  assign loaded = load_active_q && (load_count_q == load_size) && !lw_valid_q && !lm_valid_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lw_valid_q <= 1'b0;
      lm_valid_q <= 1'b0;
    end else begin
      lw_valid_q <= load_accept;
      lm_valid_q <= lw_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_accept) begin
      lw_buf_q  <= load_buf_q;
      lw_addr_q <= load_count_q[AddrWidth-1:0];
      lw_data_q <= in_data;
    end
    if (lw_valid_q) begin
      lm_value_q <= magnitude(lw_data_q);
    end
  end

  // COMPUTE
  logic start_compute;
  buf_t scratch_pick;

  always_comb begin
    scratch_pick = '0;
    for (int b = NumBuffers - 1; b >= 0; b--) begin
      if (buf_t'(b) != load_buf_q && !(unl_active_q && buf_t'(b) == unl_buf_q)) begin
        scratch_pick = buf_t'(b);
      end
    end
  end

  assign start_compute = loaded && !comp_active_q;

  logic                                  agu_valid;
  logic                                  agu_rd_scratch;
  logic        [Lanes-1:0][RowWidth-1:0] agu_rd_row;
  logic        [Lanes-1:0][         1:0] agu_rd_bank;
  logic                                  agu_wr_scratch;
  logic        [Lanes-1:0][RowWidth-1:0] agu_wr_row;
  logic        [Lanes-1:0][         1:0] agu_wr_lane;
  logic signed [      4:0]               agu_shift;
  logic                                  agu_radix2;
  logic                                  agu_inverse;
  logic        [Lanes-2:0][        12:0] agu_tw_exp;
  logic                                  agu_max_clear;
  logic                                  agu_done;
  logic                                  agu_result_scratch;
  logic signed [      6:0]               agu_exp;
  logic        [     18:0]               pass_max;
  logic                                  pipe_busy;

  eu_fft_agu #(
      .AddrWidth(AddrWidth)
  ) u_agu (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .start_i         (start_compute),
      .log2n_i         (load_log2n_q),
      .inverse_i       (load_inverse_q),
      .load_max_i      (load_max_q),
      .pass_max_i      (pass_max),
      .pipe_busy_i     (pipe_busy),
      .max_clear_o     (agu_max_clear),
      .done_o          (agu_done),
      .result_scratch_o(agu_result_scratch),
      .exp_o           (agu_exp),
      .valid_o         (agu_valid),
      .rd_scratch_o    (agu_rd_scratch),
      .rd_row_o        (agu_rd_row),
      .rd_bank_o       (agu_rd_bank),
      .wr_scratch_o    (agu_wr_scratch),
      .wr_row_o        (agu_wr_row),
      .wr_lane_o       (agu_wr_lane),
      .shift_o         (agu_shift),
      .radix2_o        (agu_radix2),
      .inverse_o       (agu_inverse),
      .tw_exp_o        (agu_tw_exp)
  );

  cplx18_t [Lanes-1:0]               compute_rdata;
  logic                              bfly_wr_valid;
  logic                              bfly_wr_scratch;
  logic    [Lanes-1:0][RowWidth-1:0] bfly_wr_row;
  cplx18_t [Lanes-1:0]               bfly_wr_data;

  eu_fft_bfly #(
      .RowWidth(RowWidth)
  ) u_bfly (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .valid_i     (agu_valid),
      .rd_bank_i   (agu_rd_bank),
      .wr_row_i    (agu_wr_row),
      .wr_lane_i   (agu_wr_lane),
      .wr_scratch_i(agu_wr_scratch),
      .shift_i     (agu_shift),
      .radix2_i    (agu_radix2),
      .inverse_i   (agu_inverse),
      .tw_exp_i    (agu_tw_exp),
      .bank_rdata_i(compute_rdata),
      .wr_valid_o  (bfly_wr_valid),
      .wr_scratch_o(bfly_wr_scratch),
      .wr_row_o    (bfly_wr_row),
      .wr_data_o   (bfly_wr_data),
      .max_clear_i (agu_max_clear),
      .max_o       (pass_max),
      .busy_o      (pipe_busy)
  );

  // UNLOAD
  count_t                          unl_size;
  logic   [         AddrWidth-1:0] unl_addr;
  logic                            unl_issue;
  logic                            unl_start;
  logic                            out_push;
  logic                            out_pop;
  logic                            out_full;
  logic                            out_empty;
  logic   [$clog2(OutDepth+1)-1:0] out_count;
  logic   [           WordWidth:0] out_wdata;
  logic   [           WordWidth:0] out_rdata;
  logic                            out_ready;

  assign unl_size = count_t'(1) << unl_log2n_q;
  assign unl_addr = unl_issued_q[AddrWidth-1:0];
  // The unload read yields its bank to a load write already in flight.
  assign unl_issue = unl_active_q && (unl_issued_q != unl_size)
                     && (32'(out_count) + 32'(unl_inflight_q) < OutDepth)
                     && !(lw_valid_q && lw_buf_q == unl_buf_q
                          && bank_of(
      lw_addr_q
  ) == bank_of(
      unl_addr
  ));
  // A new unload waits until the other client's output slice has drained, so only one port
  // shows out_valid at a time.
  assign unl_start = comp_done_q && !unl_active_q && !port_out_held[!comp_client_q];

  // BUFFER MEMORIES
  logic [NumBuffers-1:0][Lanes-1:0]                ram_ce;
  logic [NumBuffers-1:0][Lanes-1:0]                ram_we;
  logic [NumBuffers-1:0][Lanes-1:0][ RowWidth-1:0] ram_addr;
  logic [NumBuffers-1:0][Lanes-1:0][WordWidth-1:0] ram_wdata;
  logic [NumBuffers-1:0][Lanes-1:0][WordWidth-1:0] ram_rdata;
  logic [NumBuffers-1:0][Lanes-1:0][          3:0] ram_users;  // compute rd, wr, load, unload
  buf_t                                            compute_rd_buf;
  buf_t                                            compute_wr_buf;
  buf_t                                            compute_rd_buf_q;

  assign compute_rd_buf = agu_rd_scratch ? comp_scratch_q : comp_src_q;
  assign compute_wr_buf = bfly_wr_scratch ? comp_scratch_q : comp_src_q;

  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      for (int j = 0; j < Lanes; j++) begin
        logic compute_read;
        logic compute_write;
        logic load_write;
        logic unload_read;
        compute_read  = agu_valid && compute_rd_buf == buf_t'(b);
        compute_write = bfly_wr_valid && compute_wr_buf == buf_t'(b);
        load_write    = lw_valid_q && lw_buf_q == buf_t'(b) && bank_of(lw_addr_q) == 2'(j);
        unload_read   = unl_issue && unl_buf_q == buf_t'(b) && bank_of(unl_addr) == 2'(j);
        ram_users[b][j] = {compute_read, compute_write, load_write, unload_read};
        ram_ce[b][j]    = compute_read || compute_write || load_write || unload_read;
        ram_we[b][j]    = compute_write || load_write;
        ram_wdata[b][j] = compute_write ? bfly_wr_data[j] : lw_data_q;
        if (compute_write) begin
          ram_addr[b][j] = bfly_wr_row[j];
        end else if (compute_read) begin
          ram_addr[b][j] = agu_rd_row[j];
        end else if (load_write) begin
          ram_addr[b][j] = lw_addr_q[AddrWidth-1:2];
        end else begin
          ram_addr[b][j] = unl_addr[AddrWidth-1:2];
        end
      end
    end
  end

  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
    for (genvar j = 0; j < Lanes; j++) begin : g_bank
      eu_ram_sp #(
          .Depth(BankDepth),
          .Width(WordWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .ce_i   (ram_ce[b][j]),
          .we_i   (ram_we[b][j]),
          .addr_i (ram_addr[b][j]),
          .wdata_i(ram_wdata[b][j]),
          .rdata_o(ram_rdata[b][j])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (agu_valid) begin
      compute_rd_buf_q <= compute_rd_buf;
    end
  end

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      compute_rdata[j] = ram_rdata[compute_rd_buf_q][j];
    end
  end

  // OUTPUT QUEUE
  assign out_push = unl_inflight_q;
  assign out_wdata = {unl_rd_last_q, ram_rdata[unl_rd_buf_q][unl_rd_bank_q]};
  assign out_word = out_rdata[WordWidth-1:0];
  assign out_last = out_rdata[WordWidth];
  assign out_ready = port_out_ready[unl_client_q];
  assign out_pop = unl_active_q && !out_empty && out_ready;
  assign port_out_valid = {
    unl_active_q && !out_empty && unl_client_q, unl_active_q && !out_empty && !unl_client_q
  };

  eu_fifo #(
      .Width(WordWidth + 1),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .flush_i(1'b0),
      .push_i (out_push),
      .data_i (out_wdata),
      .full_o (out_full),
      .pop_i  (out_pop),
      .data_o (out_rdata),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  // STAGE CONTROL
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      run_q          <= 1'b0;
      load_active_q  <= 1'b0;
      load_client_q  <= 1'b0;
      load_inverse_q <= 1'b0;
      load_log2n_q   <= 4'(Cfg.FftMinLog2);
      load_buf_q     <= '0;
      load_count_q   <= '0;
      load_max_q     <= '0;
      comp_active_q  <= 1'b0;
      comp_done_q    <= 1'b0;
      comp_client_q  <= 1'b0;
      comp_log2n_q   <= 4'(Cfg.FftMinLog2);
      comp_src_q     <= '0;
      comp_scratch_q <= '0;
      comp_result_q  <= '0;
      comp_exp_q     <= '0;
      unl_active_q   <= 1'b0;
      unl_client_q   <= 1'b0;
      unl_log2n_q    <= 4'(Cfg.FftMinLog2);
      unl_buf_q      <= '0;
      unl_exp_q      <= '0;
      unl_issued_q   <= '0;
      unl_inflight_q <= 1'b0;
      unl_rd_buf_q   <= '0;
      unl_rd_bank_q  <= '0;
      unl_rd_last_q  <= 1'b0;
    end else begin
      run_q <= 1'b1;

      // load
      if (cmd_accept) begin
        load_active_q  <= 1'b1;
        load_client_q  <= cmd_grant[1];
        load_inverse_q <= cmd_inverse;
        load_log2n_q   <= clamp_log2n(cmd_log2n);
        load_buf_q     <= load_target;
        load_count_q   <= '0;
        load_max_q     <= '0;
      end else begin
        if (load_accept) begin
          load_count_q <= load_count_q + 1'b1;
        end
        if (lm_valid_q && lm_value_q > load_max_q) begin
          load_max_q <= lm_value_q;
        end
        if (start_compute) begin
          load_active_q <= 1'b0;
        end
      end

      // compute
      if (start_compute) begin
        comp_active_q  <= 1'b1;
        comp_done_q    <= 1'b0;
        comp_client_q  <= load_client_q;
        comp_log2n_q   <= load_log2n_q;
        comp_src_q     <= load_buf_q;
        comp_scratch_q <= scratch_pick;
      end else if (agu_done) begin
        comp_done_q   <= 1'b1;
        comp_result_q <= agu_result_scratch ? comp_scratch_q : comp_src_q;
        comp_exp_q    <= agu_exp;
      end else if (unl_start) begin
        comp_active_q <= 1'b0;
        comp_done_q   <= 1'b0;
      end

      // unload
      unl_inflight_q <= unl_issue;
      if (unl_issue) begin
        unl_issued_q  <= unl_issued_q + 1'b1;
        unl_rd_buf_q  <= unl_buf_q;
        unl_rd_bank_q <= bank_of(unl_addr);
        unl_rd_last_q <= (unl_issued_q + 1'b1 == unl_size);
      end
      if (unl_start) begin
        unl_active_q <= 1'b1;
        unl_client_q <= comp_client_q;
        unl_log2n_q  <= comp_log2n_q;
        unl_buf_q    <= comp_result_q;
        unl_exp_q    <= comp_exp_q;
        unl_issued_q <= '0;
      end else if (out_pop && out_last) begin
        unl_active_q <= 1'b0;
      end
    end
  end

  // ASSERTIONS
  for (genvar b = 0; b < NumBuffers; b++) begin : g_port_check
    for (genvar j = 0; j < Lanes; j++) begin : g_bank_check
      one_user_per_bank :
      assert property (@(posedge clk_i) disable iff (!rst_n)
          (ram_users[b][j] & (ram_users[b][j] - 4'd1)) == 4'd0)
      else $error("eu_fft two users on buffer %0d bank %0d", b, j);
    end
  end

  compute_buffers_differ :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !comp_active_q || comp_src_q != comp_scratch_q)
  else $error("eu_fft compute reads and writes one buffer");
  compute_not_unloading :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !((agu_valid || bfly_wr_valid) && unl_active_q && unl_issued_q != unl_size)
      || (unl_buf_q != comp_src_q && unl_buf_q != comp_scratch_q))
  else $error("eu_fft compute touches a buffer with results still to read");
  load_not_in_compute :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !(lw_valid_q && comp_active_q)
      || (lw_buf_q != comp_src_q && lw_buf_q != comp_scratch_q))
  else $error("eu_fft load writes a buffer that compute holds");
  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(out_push && out_full && !out_pop))
  else $error("eu_fft output queue overflow");
  out_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$past(
      a_rsp_o.out_valid && !a_req_i.out_ready
  ) || a_rsp_o.out_valid)
  else $error("eu_fft withdrew out_valid on client A");
  out_held_b :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$past(
      b_rsp_o.out_valid && !b_req_i.out_ready
  ) || b_rsp_o.out_valid)
  else $error("eu_fft withdrew out_valid on client B");
  log2n_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !cmd_accept || (32'(cmd_log2n) >= Cfg.FftMinLog2 && 32'(cmd_log2n) <= Cfg.FftMaxLog2))
  else $error("eu_fft command size outside the supported range");
  one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(a_rsp_o.cmd_ready && b_rsp_o.cmd_ready))
  else $error("eu_fft granted both clients");

endmodule
