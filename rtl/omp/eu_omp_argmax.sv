// Largest correlation magnitude over the atoms not chosen yet, taken as the transform streams out.
module eu_omp_argmax #(
    parameter  eu_pkg::eu_cfg_t Cfg       = eu_pkg::EuCfgDefault,
    localparam int unsigned     PathWidth = $clog2(Cfg.MaxPaths)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic valid_i,
    input eu_pkg::cplx18_t data_i,
    input logic last_i,
    input logic [eu_omp_pkg::AtomWidth-1:0] limit_i,  // last atom, Lg O
    input logic [Cfg.MaxPaths-1:0][eu_omp_pkg::AtomWidth-1:0] atom_list_i,
    input logic [PathWidth:0] chosen_i,  // atoms in the list
    output logic done_o,
    output logic [eu_omp_pkg::AtomWidth-1:0] atom_o
);

  import eu_omp_pkg::AtomWidth;

  typedef logic [AtomWidth-1:0] atom_t;

  // CANDIDATE
  atom_t index_q;
  logic cand_valid_q;
  logic cand_last_q;
  logic cand_skip_q;
  atom_t cand_index_q;
  eu_pkg::cplx18_t cand_data_q;
  logic excluded;

  always_comb begin
    excluded = (index_q > limit_i);
    for (int i = 0; i < Cfg.MaxPaths; i++) begin
      if ((PathWidth + 1)'(i) < chosen_i && atom_list_i[i] == index_q) excluded = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q      <= '0;
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= valid_i;
      if (start_i) begin
        index_q <= '0;
      end else if (valid_i) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cand_last_q  <= last_i;
    cand_skip_q  <= excluded;
    cand_index_q <= index_q;
    cand_data_q  <= data_i;
  end

  // SQUARES
  logic         square_valid_q;
  logic         square_last_q;
  logic         square_skip_q;
  atom_t        square_index_q;
  logic  [35:0] square_re_q;
  logic  [35:0] square_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= cand_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    square_last_q  <= cand_last_q;
    square_skip_q  <= cand_skip_q;
    square_index_q <= cand_index_q;
    square_re_q    <= 36'(cand_data_q.re * cand_data_q.re);
    square_im_q    <= 36'(cand_data_q.im * cand_data_q.im);
  end

  // BEST SO FAR
  // Ties keep the lower atom.
  logic [36:0] magnitude;
  logic [36:0] best_q;
  logic        found_q;

  assign magnitude = 37'(square_re_q) + 37'(square_im_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q  <= '0;
      found_q <= 1'b0;
      atom_o  <= '0;
      done_o  <= 1'b0;
    end else begin
      done_o <= square_valid_q && square_last_q;
      if (start_i) begin
        found_q <= 1'b0;
        best_q  <= '0;
      end else if (square_valid_q && !square_skip_q && (!found_q || magnitude > best_q)) begin
        found_q <= 1'b1;
        best_q  <= magnitude;
        atom_o  <= square_index_q;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic listed;
  logic excluded_out;  // atom_o past the guard

  assign excluded_out = (atom_o > limit_i);

  always_comb begin
    listed = 1'b0;
    for (int i = 0; i < Cfg.MaxPaths; i++) begin
      if ((PathWidth + 1)'(i) < chosen_i && atom_list_i[i] == atom_o) listed = 1'b1;
    end
  end

  a_index_in_transform :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i || (index_q < atom_t'(1 << 13)))
  else $error("more transform points than the largest transform");

  a_best_grows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      !start_i
  ) || (best_q >= $past(
      best_q
  )))
  else $error("largest magnitude fell within one transform");

  a_done_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_o && found_q) || !excluded_out)
  else $error("argmax atom %0d past the guard", atom_o);

  a_done_not_chosen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_o && found_q) || !listed)
  else $error("argmax atom %0d was chosen before", atom_o);

  a_done_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_o || found_q)
  else $error("transform ended with every atom excluded");
`endif

endmodule
