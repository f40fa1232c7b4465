// LLR byte packer with the job's last word held back until the end marker.
module eu_comb_pack
  import eu_pkg::*;
  import eu_comb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         flush_i,
    input  logic         valid_i,
    input  llr_group_t   group_i,
    output logic         ready_o,
    output eu_llr_beat_t llr_o,
    input  logic         llr_ready_i,
    output logic         idle_o
);

  localparam int unsigned WordBytes = 16;
  localparam int unsigned AccBytes = WordBytes + 8;

  typedef struct packed {
    logic [127:0] data;
    logic [4:0]   count;
    logic         last;
  } word_t;

  logic  [8*AccBytes-1:0] acc_q;
  logic  [           4:0] acc_count_q;
  logic  [         127:0] held_q;
  logic  [           4:0] held_count_q;
  logic                   held_valid_q;
  logic                   closing_q;

  logic                   out_full;
  logic                   out_empty;
  logic                   push;
  word_t                  push_word;
  word_t                  out_word;
  logic                   take;
  logic  [8*AccBytes-1:0] merged;
  logic  [           5:0] total;

  assign ready_o = !out_full && !closing_q;
  assign take    = valid_i && ready_o;
  assign merged  = acc_q | ((8 * AccBytes)'(group_i.llr) << {acc_count_q, 3'd0});
  assign total   = 6'(acc_count_q) + 6'(group_i.count);

  // WORD FORMING
  always_comb begin
    push      = 1'b0;
    push_word = '{data: held_q, count: held_count_q, last: 1'b0};
    if (closing_q) begin
      push           = !out_full;
      push_word.last = 1'b1;
    end else if (take && !group_i.marker) begin
      push = held_valid_q && total >= 6'(WordBytes);
    end else if (take) begin
      push           = held_valid_q;
      push_word.last = (acc_count_q == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_count_q  <= '0;
      held_valid_q <= 1'b0;
      closing_q    <= 1'b0;
    end else if (flush_i) begin
      acc_count_q  <= '0;
      held_valid_q <= 1'b0;
      closing_q    <= 1'b0;
    end else if (closing_q) begin
      if (!out_full) begin
        held_valid_q <= 1'b0;
        closing_q    <= 1'b0;
      end
    end else if (take && !group_i.marker) begin
      if (total >= 6'(WordBytes)) begin
        held_valid_q <= 1'b1;
        acc_count_q  <= 5'(total - 6'(WordBytes));
      end else begin
        acc_count_q <= 5'(total);
      end
    end else if (take) begin
      if (acc_count_q != '0) begin
        held_valid_q <= 1'b1;
        closing_q    <= 1'b1;
        acc_count_q  <= '0;
      end else begin
        held_valid_q <= 1'b0;
      end
    end
  end

  // Bytes above the count must read as zero because the next group is merged in by OR.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (flush_i || (take && group_i.marker)) begin
      acc_q <= '0;
    end else if (take) begin
      acc_q <= (total >= 6'(WordBytes)) ? merged >> 128 : merged;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && !group_i.marker && total >= 6'(WordBytes)) begin
      held_q       <= merged[127:0];
      held_count_q <= 5'(WordBytes);
    end else if (take && group_i.marker && acc_count_q != '0) begin
      held_q       <= acc_q[127:0];
      held_count_q <= acc_count_q;
    end
  end

  // OUTPUT REGISTER
  logic out_ready;
  logic out_valid;

  eu_comb_slice #(
      .data_t(word_t)
  ) u_out_slice (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(push && !flush_i),
      .ready_o(out_ready),
      .data_i (push_word),
      .valid_o(out_valid),
      .ready_i(llr_ready_i),
      .data_o (out_word)
  );

  assign out_full    = !out_ready;
  assign out_empty   = !out_valid;
  assign llr_o.valid = out_valid;
  assign llr_o.data  = out_word.data;
  assign llr_o.count = out_word.count;
  assign llr_o.last  = out_word.last;
  assign idle_o      = out_empty && !held_valid_q && !closing_q && acc_count_q == '0;

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push && out_full && !flush_i))
  else $error("%m: word pushed into a full queue");
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_count_q < 5'(WordBytes))
  else $error("%m: packer holds a whole word");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !($past(
      llr_o.valid && !llr_ready_i && !flush_i
  ) && !$past(
      flush_i
  ) && !llr_o.valid))
  else $error("%m: LLR word withdrawn");

endmodule
