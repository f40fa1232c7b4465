// Eight-lane complex correlator over the sample history and reference banks.
module eu_det_corr
  import eu_pkg::*;
  import eu_det_pkg::*;
#(
    parameter eu_cfg_t Cfg       = EuCfgDefault,
    parameter type     ref_req_t = eu_ref_rd_req_t,
    parameter type     ref_rsp_t = eu_ref_rd_rsp_t
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,         // drops every pass in flight
    // history write
    input  logic                      hist_we_i,
    input  logic       [HistLog2-1:0] hist_addr_i,
    input  cplx16_t                   hist_data_i,
    // reference tables and the refinement pass's read port
    input  eu_tbl_wr_t                tbl_wr_i,
    input  ref_req_t                  ref_req_i,
    output ref_rsp_t                  ref_rsp_o,
    // pass request
    input  logic                      start_i,
    output logic                      ready_o,
    input  logic                      start_bank_i,
    input  logic       [LenWidth-1:0] start_len_i,     // 0 sends the tag alone
    input  logic       [HistLog2-1:0] start_newest_i,  // history address of the newest sample
    input  det_tag_t                  start_tag_i,
    // result
    output logic                      res_valid_o,
    output cplx_corr_t                res_o,
    output det_tag_t                  res_tag_o
);

  localparam int unsigned GroupWidth = RowLog2 + 1;
  localparam int unsigned ProdWidth = SampleWidth + 8;
  localparam int unsigned SumWidth = ProdWidth + 1;
  localparam int unsigned AccWidth = SumWidth + RowLog2;

  typedef logic signed [7:0] ref_t;
  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [AccWidth-1:0] acc_t;

  if (Cfg.RefMaxLog2 != HistLog2) begin : g_size_check
    $error("eu_det_corr is built for references of 2^%0d samples", HistLog2);
  end

  // PASS STATE
  logic                      busy_q;
  logic     [GroupWidth-1:0] group_q;
  logic     [GroupWidth-1:0] last_group_q;
  logic     [  LenWidth-1:0] len_q;
  logic     [  HistLog2-1:0] oldest_q;
  logic                      post_q;
  logic                      bank_q;
  logic                      energy_q;
  logic                      token_q;
  det_tag_t                  tag_q;
  logic                      issue_last;

  logic     [  LenWidth-1:0] start_groups;

  assign issue_last   = busy_q && (group_q == last_group_q);
  assign ready_o      = !busy_q || issue_last;
  assign start_groups = (start_len_i + LenWidth'(7)) >> 3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      group_q      <= '0;
      last_group_q <= '0;
      len_q        <= '0;
      oldest_q     <= '0;
      post_q       <= 1'b0;
      bank_q       <= 1'b0;
      energy_q     <= 1'b0;
      token_q      <= 1'b0;
      tag_q        <= '0;
    end else if (flush_i) begin
      busy_q <= 1'b0;
    end else if (start_i && ready_o) begin
      busy_q       <= 1'b1;
      group_q      <= '0;
      last_group_q <= (start_len_i == '0) ? '0 : GroupWidth'(start_groups - 1'b1);
      len_q        <= start_len_i;
      oldest_q     <= start_newest_i - HistLog2'(start_len_i) + 1'b1;
      post_q       <= start_tag_i.post;
      bank_q       <= start_bank_i;
      energy_q     <= start_tag_i.energy;
      token_q      <= (start_len_i == '0);
      tag_q        <= start_tag_i;
    end else if (issue_last) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      group_q <= group_q + 1'b1;
    end
  end

  // ISSUE
  logic [RowLog2-1:0] group_row;
  logic [  Lanes-1:0] lane_on;
  logic               issue_read;

  assign group_row  = oldest_q[HistLog2-1:3] + group_q[RowLog2-1:0];
  assign issue_read = busy_q && !token_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_on[lane] = !token_q && ((LenWidth'(group_q) << 3) + LenWidth'(lane) < len_q);
    end
  end

  // HISTORY BANKS
  // Even rows sit in bank 0 and odd rows in bank 1. A group takes the tail of row A and the head
  // of row A + 1, so the first group reads both banks and every later one reads only its row B,
  // row A being the previous group's row B. The other bank is free in that cycle for the write
  // of a completed row.
  localparam int unsigned BankLog2 = RowLog2 - 1;
  localparam int unsigned RowBits = Lanes * SampleWidth * 2;

  typedef logic [Lanes-1:0][2*SampleWidth-1:0] hist_row_t;

  logic      [RowLog2-1:0] row_a;
  logic      [RowLog2-1:0] row_b;
  logic                    hist_read;
  logic      [        1:0] bank_read;
  logic      [        1:0] bank_write;
  hist_row_t [        1:0] bank_rdata;

  assign row_a     = group_row;
  assign row_b     = group_row + 1'b1;
  assign hist_read = issue_read && !energy_q;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_read[bank] = hist_read && (group_q == '0 || row_b[0] == 1'(bank));
    end
  end

  // ROW UNDER FILL
  // Samples of the row being filled stay in fill_data_q, and the row is written whole once its
  // last lane is in. Until then the bank keeps the previous lap, which a full-length window still
  // reads in the lanes not yet filled.
  hist_row_t               fill_data_q;
  logic      [RowLog2-1:0] fill_row_q;
  logic      [        2:0] fill_lane_q;
  logic                    write_pending_q;
  logic                    write_go;
  logic                    fill_open;

  assign write_go  = write_pending_q && !bank_read[fill_row_q[0]];
  assign fill_open = (fill_lane_q != 3'd7) || write_pending_q;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_write[bank] = write_go && (fill_row_q[0] == 1'(bank));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_row_q      <= '0;
      fill_lane_q     <= 3'd7;
      write_pending_q <= 1'b0;
    end else begin
      if (write_go) begin
        write_pending_q <= 1'b0;
      end
      if (hist_we_i) begin
        fill_row_q  <= hist_addr_i[HistLog2-1:3];
        fill_lane_q <= hist_addr_i[2:0];
        if (hist_addr_i[2:0] == 3'd7) begin
          write_pending_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hist_we_i) begin
      fill_data_q[hist_addr_i[2:0]] <= hist_data_i;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_hist
    logic [BankLog2-1:0] addr;

    assign addr = bank_write[bank] ? fill_row_q[RowLog2-1:1]
                : (row_a[0] == 1'(bank)) ? row_a[RowLog2-1:1] : row_b[RowLog2-1:1];

    eu_ram_sp #(
        .Depth(1 << BankLog2),
        .Width(RowBits)
    ) u_hist (
        .clk_i  (clk_i),
        .ce_i   (bank_read[bank] || bank_write[bank]),
        .we_i   (bank_write[bank]),
        .addr_i (addr),
        .wdata_i(fill_data_q),
        .rdata_o(bank_rdata[bank])
    );
  end

  // Lanes of the row under fill that a read must take from fill_data_q
  logic [Lanes-1:0] fill_mask_a;
  logic [Lanes-1:0] fill_mask_b;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      fill_mask_a[lane] = fill_open && row_a == fill_row_q && 3'(lane) <= fill_lane_q;
      fill_mask_b[lane] = fill_open && row_b == fill_row_q && 3'(lane) <= fill_lane_q;
    end
  end

  // REFERENCE BANKS
  logic [1:0][1:0][Lanes-1:0][15:0] ref_rdata;

  eu_det_ref #(
      .Cfg      (Cfg),
      .ref_req_t(ref_req_t),
      .ref_rsp_t(ref_rsp_t)
  ) u_ref (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tbl_wr_i   (tbl_wr_i),
      .corr_read_i(issue_read),
      .corr_post_i(post_q),
      .corr_bank_i(bank_q),
      .corr_row_i (group_q[RowLog2-1:0]),
      .rdata_o    (ref_rdata),
      .ref_req_i  (ref_req_i),
      .ref_rsp_o  (ref_rsp_o)
  );

  // PIPELINE FLAGS
  // Stage 1 has the RAM data, 2 the lane operands, 3 the products,
  // 4 the complex sums and 5 the lane accumulators.
  logic     [      5:1] valid_q;
  logic     [      4:1] first_q;
  logic     [      5:1] last_q;
  logic     [Lanes-1:0] lane_on_q1;
  logic     [      2:0] rotate_q1;
  logic                 bank_a_q1;
  logic     [Lanes-1:0] fill_mask_a_q1;
  logic     [Lanes-1:0] fill_mask_b_q1;
  logic                 post_q1;
  logic                 bank_q1;
  logic                 energy_q1;
  det_tag_t             tag_q1;
  det_tag_t             tag_q2;
  det_tag_t             tag_q3;
  det_tag_t             tag_q4;
  det_tag_t             tag_q5;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[4:1], busy_q};
      first_q <= {first_q[3:1], busy_q && (group_q == '0)};
      last_q  <= {last_q[4:1], issue_last};
    end
  end

  always_ff @(posedge clk_i) begin
    lane_on_q1 <= lane_on;
    rotate_q1  <= oldest_q[2:0];
    bank_a_q1  <= row_a[0];
    fill_mask_a_q1 <= fill_mask_a;
    fill_mask_b_q1 <= fill_mask_b;
    post_q1    <= post_q;
    bank_q1    <= bank_q;
    energy_q1  <= energy_q;
    if (issue_last) begin
      tag_q1 <= tag_q;
    end
    if (valid_q[1] && last_q[1]) begin
      tag_q2 <= tag_q1;
    end
    if (valid_q[2] && last_q[2]) begin
      tag_q3 <= tag_q2;
    end
    if (valid_q[3] && last_q[3]) begin
      tag_q4 <= tag_q3;
    end
    if (valid_q[4] && last_q[4]) begin
      tag_q5 <= tag_q4;
    end
  end

  // ROWS A AND B
  hist_row_t                     row_a_data;
  hist_row_t                     row_b_data;
  hist_row_t                     prev_row_q;  // row B of the previous group
  logic      [2*Lanes-1:0][31:0] window_words;

  always_comb begin
    row_a_data = first_q[1] ? bank_rdata[bank_a_q1] : prev_row_q;
    row_b_data = bank_rdata[!bank_a_q1];
    for (int lane = 0; lane < Lanes; lane++) begin
      if (first_q[1] && fill_mask_a_q1[lane]) begin
        row_a_data[lane] = fill_data_q[lane];
      end
      if (fill_mask_b_q1[lane]) begin
        row_b_data[lane] = fill_data_q[lane];
      end
    end
    window_words = {row_b_data, row_a_data};
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      prev_row_q <= row_b_data;
    end
  end

  // LANE OPERANDS
  cplx16_t [Lanes-1:0] x_q2;
  ref_t    [Lanes-1:0] ref_re_q2;
  ref_t    [Lanes-1:0] ref_im_q2;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic    [15:0] ref_word;
      cplx16_t        sample;
      ref_word = ref_rdata[post_q1][bank_q1][lane];
      sample   = window_words[4'(rotate_q1)+4'(lane)];
      if (energy_q1) begin
        sample.re = SampleWidth'($signed(ref_word[7:0]));
        sample.im = SampleWidth'($signed(ref_word[15:8]));
      end
      if (lane_on_q1[lane]) begin
        x_q2[lane]      <= sample;
        ref_re_q2[lane] <= ref_word[7:0];
        ref_im_q2[lane] <= ref_word[15:8];
      end else begin
        x_q2[lane]      <= '0;
        ref_re_q2[lane] <= '0;
        ref_im_q2[lane] <= '0;
      end
    end
  end

  // PRODUCTS
  prod_t [Lanes-1:0] re_re_q3;
  prod_t [Lanes-1:0] im_im_q3;
  prod_t [Lanes-1:0] im_re_q3;
  prod_t [Lanes-1:0] re_im_q3;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      re_re_q3[lane] <= x_q2[lane].re * ref_re_q2[lane];
      im_im_q3[lane] <= x_q2[lane].im * ref_im_q2[lane];
      im_re_q3[lane] <= x_q2[lane].im * ref_re_q2[lane];
      re_im_q3[lane] <= x_q2[lane].re * ref_im_q2[lane];
    end
  end

  // CONJUGATE PRODUCT SUMS
  sum_t [Lanes-1:0] sum_re_q4;
  sum_t [Lanes-1:0] sum_im_q4;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      sum_re_q4[lane] <= SumWidth'(re_re_q3[lane]) + SumWidth'(im_im_q3[lane]);
      sum_im_q4[lane] <= SumWidth'(im_re_q3[lane]) - SumWidth'(re_im_q3[lane]);
    end
  end

  // LANE ACCUMULATORS
  acc_t [Lanes-1:0] acc_re_q5;
  acc_t [Lanes-1:0] acc_im_q5;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        acc_re_q5[lane] <= (first_q[4] ? '0 : acc_re_q5[lane]) + AccWidth'(sum_re_q4[lane]);
        acc_im_q5[lane] <= (first_q[4] ? '0 : acc_im_q5[lane]) + AccWidth'(sum_im_q4[lane]);
      end
    end
  end

  // LANE ADDER TREE
  logic     [2:0] tree_valid_q;
  corr_t    [3:0] tree_re_q1;
  corr_t    [3:0] tree_im_q1;
  corr_t    [1:0] tree_re_q2;
  corr_t    [1:0] tree_im_q2;
  det_tag_t       tree_tag_q1;
  det_tag_t       tree_tag_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= '0;
    end else if (flush_i) begin
      tree_valid_q <= '0;
    end else begin
      tree_valid_q <= {tree_valid_q[1:0], valid_q[5] && last_q[5]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[5] && last_q[5]) begin
      for (int pair = 0; pair < 4; pair++) begin
        tree_re_q1[pair] <= CorrWidth'(acc_re_q5[2*pair]) + CorrWidth'(acc_re_q5[2*pair+1]);
        tree_im_q1[pair] <= CorrWidth'(acc_im_q5[2*pair]) + CorrWidth'(acc_im_q5[2*pair+1]);
      end
      tree_tag_q1 <= tag_q5;
    end
    if (tree_valid_q[0]) begin
      for (int pair = 0; pair < 2; pair++) begin
        tree_re_q2[pair] <= tree_re_q1[2*pair] + tree_re_q1[2*pair+1];
        tree_im_q2[pair] <= tree_im_q1[2*pair] + tree_im_q1[2*pair+1];
      end
      tree_tag_q2 <= tree_tag_q1;
    end
    if (tree_valid_q[1]) begin
      res_o.re  <= tree_re_q2[0] + tree_re_q2[1];
      res_o.im  <= tree_im_q2[0] + tree_im_q2[1];
      res_tag_o <= tree_tag_q2;
    end
  end

  assign res_valid_o = tree_valid_q[2];

  // ASSERTIONS
`ifndef SYNTHESIS
  fill_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_we_i |-> hist_addr_i[2:0] == fill_lane_q + 1'b1)
  else $error("history written out of order");
  row_written_before_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_we_i && hist_addr_i[2:0] == '0 |-> !write_pending_q || write_go)
  else $error("history row still waiting for its bank when the next row starts");
  start_len_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && ready_o |-> start_len_i <= LenWidth'(1 << HistLog2))
  else $error("correlation pass longer than the history");
`endif

endmodule
