// Residual into an inverse transform on the FFT port, and the argmax over its result.
module eu_omp_corr #(
    parameter  eu_pkg::eu_cfg_t Cfg           = eu_pkg::EuCfgDefault,
    localparam int unsigned     PathWidth     = $clog2(Cfg.MaxPaths),
    localparam int unsigned     WordWidth     = eu_omp_pkg::Lanes * 2 * eu_omp_pkg::CoefWidth,
    localparam int unsigned     WordAddrWidth = Cfg.MaxPilotsLog2 - 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [3:0] log2n_i,
    input logic [8:0] words_i,  // words of r to send
    input logic [eu_omp_pkg::AtomWidth-1:0] limit_i,
    input logic [Cfg.MaxPaths-1:0][eu_omp_pkg::AtomWidth-1:0] atom_list_i,
    input logic [PathWidth:0] chosen_i,
    output logic ram_re_o,
    output logic [WordAddrWidth-1:0] ram_addr_o,
    input logic [WordWidth-1:0] ram_rdata_i,
    output eu_pkg::eu_fft_req_t fft_req_o,
    input eu_pkg::eu_fft_rsp_t fft_rsp_i,
    output logic done_o,
    output logic [eu_omp_pkg::AtomWidth-1:0] atom_o
);

  import eu_omp_pkg::*;

  localparam int unsigned Depth = 4;

  // COMMAND AND COUNTS
  logic                   cmd_q;
  logic                   granted_q;
  logic [           13:0] in_count_q;
  logic [WordAddrWidth:0] read_addr_q;
  logic [           13:0] points;
  logic                   from_array;
  logic                   in_fire;

  assign points     = 14'(1) << log2n_i;
  assign from_array = (in_count_q < 14'({words_i, 3'd0}));
  assign in_fire    = fft_req_o.in_valid && fft_rsp_i.in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q       <= 1'b0;
      granted_q   <= 1'b0;
      in_count_q  <= '0;
      read_addr_q <= '0;
    end else if (start_i) begin
      cmd_q       <= 1'b1;
      granted_q   <= 1'b0;
      in_count_q  <= '0;
      read_addr_q <= '0;
    end else begin
      if (cmd_q && fft_rsp_i.cmd_ready) begin
        cmd_q     <= 1'b0;
        granted_q <= 1'b1;
      end
      if (ram_re_o) read_addr_q <= read_addr_q + 1'b1;
      if (in_fire) in_count_q <= in_count_q + 1'b1;
      if (done_o) granted_q <= 1'b0;
    end
  end

  // WORD PREFETCH
  // r words wait in a short FIFO, pilots past the array go in as zero.
  logic                             read_q;
  logic                             word_empty;
  logic       [      WordWidth-1:0] word;
  logic       [$clog2(Depth+1)-1:0] word_count;
  logic                             word_pop;
  cplx_coef_t                       point;

  assign ram_re_o   = granted_q && (read_addr_q < (WordAddrWidth + 1)'(words_i)) && !read_q &&
                      (32'(word_count) + 32'(read_q) < Depth);
  assign ram_addr_o = WordAddrWidth'(read_addr_q);
  assign word_pop = in_fire && from_array && (in_count_q[2:0] == 3'd7);
  assign point = word[in_count_q[2:0]*2*CoefWidth+:2*CoefWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= ram_re_o;
    end
  end

  eu_fifo #(
      .Width(WordWidth),
      .Depth(Depth)
  ) u_words (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(start_i),
      .push_i (read_q),
      .data_i (ram_rdata_i),
      .full_o (),
      .pop_i  (word_pop),
      .data_o (word),
      .empty_o(word_empty),
      .count_o(word_count)
  );

  always_comb begin
    fft_req_o             = '0;
    fft_req_o.cmd_valid   = cmd_q;
    fft_req_o.cmd_log2n   = log2n_i;
    fft_req_o.cmd_inverse = 1'b1;
    fft_req_o.in_valid    = granted_q && (in_count_q < points) && (!from_array || !word_empty);
    fft_req_o.in_data     = from_array ? '{re: point.re, im: point.im} : '0;
    fft_req_o.out_ready   = 1'b1;
  end

  // ARGMAX
  eu_omp_argmax #(
      .Cfg(Cfg)
  ) u_argmax (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (cmd_q && fft_rsp_i.cmd_ready),
      .valid_i    (fft_rsp_i.out_valid),
      .data_i     (fft_rsp_i.out_data),
      .last_i     (fft_rsp_i.out_last),
      .limit_i    (limit_i),
      .atom_list_i(atom_list_i),
      .chosen_i   (chosen_i),
      .done_o     (done_o),
      .atom_o     (atom_o)
  );

  // ASSERTIONS
  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      cmd_q && !fft_rsp_i.cmd_ready
  ) || cmd_q)
  else $error("FFT command dropped before its grant");

  a_in_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_fire || (in_count_q < points))
  else $error("too many FFT input points");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i || (!cmd_q && !granted_q))
  else $error("transform started while one is open");

endmodule
