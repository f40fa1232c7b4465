// Alignment lanes of the peak search: amplitude products of the two profiles at eight shifts.
module eu_dr_align #(
    parameter  int unsigned AlignLanes = 8,
    localparam int unsigned WordWidth  = eu_dr_pkg::PowExpWidth + eu_dr_pkg::PowManWidth,
    localparam int unsigned ExpWidth   = eu_dr_pkg::PowExpWidth,
    localparam int unsigned ScoreWidth = 60,
    localparam int unsigned LaneLog2   = $clog2(AlignLanes)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 load_i,        // floors at the search start
    input  logic                                 run_i,         // alignment scan
    input  logic                                 keep_i,        // scores held for the compare
    // profile reads, one cycle after their issue
    input  logic                                 read_valid_i,
    input  logic [           1:0]                read_ok_i,     // real reads of pre and post
    input  logic [           1:0][WordWidth-1:0] word_i,
    input  logic [           1:0][WordWidth-1:0] top_word_i,    // largest entry of each
    // score of one lane
    input  logic [  LaneLog2-1:0]                lane_i,
    output logic [ScoreWidth-1:0]                score_o
);

  localparam int unsigned ManWidth = eu_dr_pkg::PowManWidth;
  localparam int unsigned ProdWidth = 2 * ManWidth;
  localparam int unsigned HalfWidth = ScoreWidth / 2;  // score accumulators in two halves
  localparam int unsigned FloorShift = 2;  // floor of a quarter of the peak amplitude
  localparam int unsigned RootLatency = ManWidth / 2 + 1;  // scale register and root stages
  localparam int unsigned WaitWidth = $clog2(RootLatency + 1);

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [ManWidth-1:0] man_t;

  // Power as a fixed-point fraction of 2^(top + 1), 48 bits.
  function automatic logic [2*ManWidth-1:0] to_scaled(input word_t word,
                                                      input logic [ExpWidth-1:0] top);
    logic [ExpWidth-1:0] drop;
    drop = top - word[WordWidth-1:ManWidth];
    if (word[ManWidth-1:0] == '0 || drop >= ExpWidth'(2 * ManWidth)) begin
      return '0;
    end
    return {word[ManWidth-1:0], {ManWidth{1'b0}}} >> drop;
  endfunction

  // SCALE AND ROOT
  // The alignment compares amplitudes, so each power goes through a square root after it is
  // scaled against the largest entry of its own profile. At the search start the largest entry
  // itself takes a slot ahead of the first read, and its root gives the floor.
  logic [           1:0][ExpWidth-1:0] top_exp;
  logic [2*ManWidth-1:0]               pre_scaled_q;
  logic [2*ManWidth-1:0]               post_scaled_q;
  logic                                scaled_valid_q;
  logic                                root_valid;
  man_t                                pre_root;
  man_t                                post_root;

  assign top_exp[0] = top_word_i[0][WordWidth-1:ManWidth];
  assign top_exp[1] = top_word_i[1][WordWidth-1:ManWidth];

  // The largest entry scales to its own mantissa, so its slot needs no shift.
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      pre_scaled_q  <= {top_word_i[0][ManWidth-1:0], {ManWidth{1'b0}}};
      post_scaled_q <= {top_word_i[1][ManWidth-1:0], {ManWidth{1'b0}}};
    end else begin
      pre_scaled_q  <= read_ok_i[0] ? to_scaled(word_i[0], top_exp[0]) : '0;
      post_scaled_q <= read_ok_i[1] ? to_scaled(word_i[1], top_exp[1]) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_valid_q <= 1'b0;
    end else begin
      scaled_valid_q <= read_valid_i;
    end
  end

  eu_dr_isqrt #(
      .RootWidth(ManWidth)
  ) u_pre_root (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(scaled_valid_q),
      .value_i(pre_scaled_q),
      .valid_o(root_valid),
      .root_o (pre_root)
  );

  eu_dr_isqrt #(
      .RootWidth(ManWidth)
  ) u_post_root (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(scaled_valid_q),
      .value_i(post_scaled_q),
      .valid_o(),
      .root_o (post_root)
  );

  // FLOORS
  logic [WaitWidth-1:0] floor_wait_q;  // cycles until the largest entry's root
  logic                 floor_take;
  man_t [          1:0] floor_q;
  man_t                 pre_amp;
  man_t                 post_amp;

  assign floor_take = floor_wait_q == WaitWidth'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_wait_q <= '0;
      floor_q      <= '0;
    end else begin
      if (load_i) begin
        floor_wait_q <= WaitWidth'(RootLatency);
      end else if (floor_wait_q != '0) begin
        floor_wait_q <= floor_wait_q - 1'b1;
      end
      if (floor_take) begin
        floor_q[0] <= pre_root >> FloorShift;
        floor_q[1] <= post_root >> FloorShift;
      end
    end
  end

  assign pre_amp  = (pre_root > floor_q[0]) ? pre_root - floor_q[0] : '0;
  assign post_amp = (post_root > floor_q[1]) ? post_root - floor_q[1] : '0;

  // Lane g sums pre[i] post[i + base + g]; the post values pass through a shift register.
  man_t                 pre_lane_q;
  man_t                 shift_reg_q [AlignLanes];
  logic [ProdWidth-1:0] prod_q      [AlignLanes];
  logic [  HalfWidth:0] score_low_q [AlignLanes];
  logic [HalfWidth-1:0] score_high_q[AlignLanes];

  // LANES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_lane_q <= '0;
      for (int lane = 0; lane < AlignLanes; lane++) begin
        shift_reg_q[lane] <= '0;
        prod_q[lane]      <= '0;
      end
    end else begin
      if (!run_i) begin
        pre_lane_q <= '0;
        for (int lane = 0; lane < AlignLanes; lane++) begin
          shift_reg_q[lane] <= '0;
        end
      end else if (root_valid) begin
        pre_lane_q <= pre_amp;
        for (int lane = 0; lane < AlignLanes - 1; lane++) begin
          shift_reg_q[lane] <= shift_reg_q[lane+1];
        end
        shift_reg_q[AlignLanes-1] <= post_amp;
      end else begin
        pre_lane_q <= '0;
      end
      for (int lane = 0; lane < AlignLanes; lane++) begin
        prod_q[lane] <= pre_lane_q * shift_reg_q[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < AlignLanes; lane++) begin
        score_low_q[lane]  <= '0;
        score_high_q[lane] <= '0;
      end
    end else if (run_i) begin
      for (int lane = 0; lane < AlignLanes; lane++) begin
        score_low_q[lane] <= (HalfWidth + 1)'(score_low_q[lane][HalfWidth-1:0])
            + (HalfWidth + 1)'(prod_q[lane][HalfWidth-1:0]);
        score_high_q[lane] <= score_high_q[lane] + HalfWidth'(prod_q[lane] >> HalfWidth)
            + HalfWidth'(score_low_q[lane][HalfWidth]);
      end
    end else if (!keep_i) begin
      for (int lane = 0; lane < AlignLanes; lane++) begin
        score_low_q[lane]  <= '0;
        score_high_q[lane] <= '0;
      end
    end
  end

  assign score_o = {score_high_q[lane_i], score_low_q[lane_i][HalfWidth-1:0]};

  // ASSERTIONS
  floor_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !read_valid_i && !run_i)
  else $error("%m: floor slot taken while the reads run");

  floor_before_amplitudes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) root_valid |-> floor_wait_q == '0)
  else $error("%m: amplitude reached the lanes before its floor");

  // The largest entry scales to a leading one at the top bit, so its root has one too.
  floor_from_top_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      floor_take |-> (pre_root[ManWidth-1] || top_word_i[0] == '0)
      && (post_root[ManWidth-1] || top_word_i[1] == '0))
  else $error("%m: floor taken from a root other than the largest entry's");

endmodule
