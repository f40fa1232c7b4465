// Hydrophone-summed lag profiles of both spans and the same-path peak search.
module eu_dr_profile
  import eu_pkg::*;
#(
    parameter  eu_cfg_t     Cfg        = EuCfgDefault,
    parameter  type         power_t    = eu_dr_pkg::eu_dr_power_t,
    parameter  int unsigned AlignLanes = 8,
    localparam int unsigned IndexWidth = $clog2(2 * Cfg.RefineWinMax + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,        // new pass
    input  logic                         stop_i,         // ends a search
    input  logic        [          11:0] win_i,          // W_r
    // channel powers of the correlation
    input  logic                         power_valid_i,
    output logic                         power_ready_o,
    input  logic                         power_post_i,   // postamble span
    input  power_t                       power_i,
    output logic                         idle_o,
    // peak search
    input  logic                         search_i,
    output logic                         done_o,
    output logic                         found_o,        // a lag range was left
    output logic signed [  IndexWidth:0] align_o,        // post lag minus pre lag
    output logic        [IndexWidth-1:0] peak_pre_o,
    output logic        [IndexWidth-1:0] peak_post_o
);

  localparam int unsigned Depth = 2 * Cfg.RefineWinMax + 1;
  localparam int unsigned ExpWidth = eu_dr_pkg::PowExpWidth;
  localparam int unsigned ManWidth = eu_dr_pkg::PowManWidth;
  localparam int unsigned WordWidth = ExpWidth + ManWidth;
  localparam int unsigned StoreWidth = WordWidth - 1;  // leading one left implicit
  localparam logic [ExpWidth-1:0] ZeroExp = eu_dr_pkg::PowZeroExp;
  localparam int unsigned ProdWidth = 2 * ManWidth;
  localparam int unsigned HalfWidth = 30;  // score accumulators in two halves
  localparam int unsigned ScoreWidth = 2 * HalfWidth;
  localparam int unsigned LaneLog2 = $clog2(AlignLanes);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic signed [IndexWidth:0] lag_t;
  typedef logic [WordWidth-1:0] word_t;  // exponent above mantissa, so words compare as values
  typedef logic [ExpWidth-1:0] exp_t;
  typedef logic [ManWidth-1:0] man_t;
  typedef logic [StoreWidth-1:0] store_t;

  // STORED WORD
  // A nonzero mantissa always has its leading one at the top, so the RAM keeps the bits below
  // it, and zero takes the unused exponent ZeroExp.
  function automatic store_t to_store(input word_t word);
    if (word[ManWidth-1] == 1'b0) begin
      return {ZeroExp, {(ManWidth - 1) {1'b0}}};
    end
    return {word[WordWidth-1:ManWidth], word[ManWidth-2:0]};
  endfunction

  function automatic word_t from_store(input store_t stored);
    if (stored[StoreWidth-1:ManWidth-1] == ZeroExp) begin
      return '0;
    end
    return {stored[StoreWidth-1:ManWidth-1], 1'b1, stored[ManWidth-2:0]};
  endfunction

  function automatic word_t from_power(input exp_t exponent, input man_t mantissa);
    if (exponent == ZeroExp) begin
      return '0;
    end
    return {exponent, mantissa};
  endfunction

  // PROFILE RAMS
  logic   [1:0] ram_ce;
  logic   [1:0] ram_we;
  index_t [1:0] ram_addr;
  store_t [1:0] ram_stored;
  word_t  [1:0] ram_rdata;
  logic   [1:0] read_en;
  index_t [1:0] read_addr;
  logic         accept;
  word_t        word_q;
  logic         word_valid_q;
  logic         word_post_q;
  index_t       word_index_q;

  for (genvar which = 0; which < 2; which++) begin : g_ram
    logic sum_read;

    assign sum_read         = accept && power_post_i == 1'(which);
    assign ram_we[which]    = word_valid_q && word_post_q == 1'(which);
    assign ram_ce[which]    = ram_we[which] || sum_read || read_en[which];
    assign ram_rdata[which] = from_store(ram_stored[which]);

    always_comb begin
      ram_addr[which] = read_addr[which];
      if (ram_we[which]) begin
        ram_addr[which] = word_index_q;
      end else if (sum_read) begin
        ram_addr[which] = index_t'(power_i.lag);
      end
    end

    eu_ram_sp #(
        .Depth(Depth),
        .Width(StoreWidth)
    ) u_profile (
        .clk_i  (clk_i),
        .ce_i   (ram_ce[which]),
        .we_i   (ram_we[which]),
        .addr_i (ram_addr[which]),
        .wdata_i(to_store(word_q)),
        .rdata_o(ram_stored[which])
    );
  end

  // CHANNEL SUM
  // Every power is added to the stored word of its lag by a read, three stages of float add
  // and a write. The RAM has one port, so no power is taken in a write cycle.
  assign power_ready_o = !word_valid_q;
  assign accept        = power_valid_i && power_ready_o;

  logic   select_valid_q;
  logic   select_first_q;
  logic   select_post_q;
  index_t select_index_q;
  word_t  select_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= 1'b0;
      select_first_q <= 1'b0;
      select_post_q  <= 1'b0;
      select_index_q <= '0;
      select_word_q  <= '0;
    end else begin
      select_valid_q <= accept;
      if (accept) begin
        select_first_q <= power_i.first;
        select_post_q  <= power_post_i;
        select_index_q <= index_t'(power_i.lag);
        select_word_q  <= from_power(power_i.exp, power_i.mant);
      end
    end
  end

  // Larger operand first
  word_t stored;
  word_t larger;
  word_t smaller;

  always_comb begin
    stored = select_first_q ? '0 : ram_rdata[select_post_q];
    if (stored[WordWidth-1:ManWidth] > select_word_q[WordWidth-1:ManWidth]) begin
      larger  = stored;
      smaller = select_word_q;
    end else begin
      larger  = select_word_q;
      smaller = stored;
    end
    if (larger == '0) begin
      larger  = smaller;
      smaller = '0;
    end
  end

  logic   align_valid_q;
  logic   align_post_q;
  index_t align_index_q;
  exp_t   align_exp_q;
  man_t   align_big_q;
  man_t   align_small_q;
  exp_t   align_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q <= 1'b0;
      align_post_q  <= 1'b0;
      align_index_q <= '0;
      align_exp_q   <= '0;
      align_big_q   <= '0;
      align_small_q <= '0;
      align_shift_q <= '0;
    end else begin
      align_valid_q <= select_valid_q;
      if (select_valid_q) begin
        align_post_q  <= select_post_q;
        align_index_q <= select_index_q;
        align_exp_q   <= larger[WordWidth-1:ManWidth];
        align_big_q   <= larger[ManWidth-1:0];
        align_small_q <= smaller[ManWidth-1:0];
        align_shift_q <= larger[WordWidth-1:ManWidth] - smaller[WordWidth-1:ManWidth];
      end
    end
  end

  // Shift and add
  logic sum_valid_q;
  logic sum_post_q;
  index_t sum_index_q;
  exp_t sum_exp_q;
  logic [ManWidth:0] sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_post_q  <= 1'b0;
      sum_index_q <= '0;
      sum_exp_q   <= '0;
      sum_q       <= '0;
    end else begin
      sum_valid_q <= align_valid_q;
      if (align_valid_q) begin
        sum_post_q <= align_post_q;
        sum_index_q <= align_index_q;
        sum_exp_q <= align_exp_q;
        sum_q       <= (ManWidth + 1)'(align_big_q) + ((align_shift_q >= exp_t'(ManWidth)) ?
            (ManWidth + 1)'(0) : (ManWidth + 1)'(align_small_q >> align_shift_q));
      end
    end
  end

  // Renormalize and truncate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_post_q  <= 1'b0;
      word_index_q <= '0;
      word_q       <= '0;
    end else begin
      word_valid_q <= sum_valid_q;
      if (sum_valid_q) begin
        word_post_q  <= sum_post_q;
        word_index_q <= sum_index_q;
        if (sum_q[ManWidth]) begin
          word_q <= {sum_exp_q + 1'b1, sum_q[ManWidth:1]};
        end else if (sum_q[ManWidth-1]) begin
          word_q <= {sum_exp_q, sum_q[ManWidth-1:0]};
        end else begin
          word_q <= '0;
        end
      end
    end
  end

  assign idle_o = !select_valid_q && !align_valid_q && !sum_valid_q && !word_valid_q;

  // LARGEST EXPONENT OF EACH PROFILE
  // Sums only grow, so the largest exponent written is that of the largest final entry.
  logic [1:0][ExpWidth-1:0] top_exp_q;
  logic [ExpWidth-1:0] common_exp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_exp_q <= '0;
    end else if (clear_i) begin
      top_exp_q <= '0;
    end else if (word_valid_q && word_q[WordWidth-1:ManWidth] > top_exp_q[word_post_q]) begin
      top_exp_q[word_post_q] <= word_q[WordWidth-1:ManWidth];
    end
  end

  assign common_exp = (top_exp_q[0] > top_exp_q[1]) ? top_exp_q[0] : top_exp_q[1];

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

  // Mantissa as a fixed-point fraction of 2^top.
  function automatic man_t to_fixed(input word_t word, input logic [ExpWidth-1:0] top);
    logic [ExpWidth-1:0] drop;
    drop = top - word[WordWidth-1:ManWidth];
    if (word[ManWidth-1:0] == '0 || drop >= ExpWidth'(ManWidth)) begin
      return '0;
    end
    return word[ManWidth-1:0] >> drop;
  endfunction

  // SEARCH CONTROL
  // Every search state scans step_q up to step_last_q, one read a cycle, and then waits
  // for its pipeline to drain.
  typedef enum logic [2:0] {
    SrIdle,
    SrAlign,
    SrCompare,
    SrBoth,
    SrNearPre,
    SrNearPost,
    SrDone
  } search_state_e;

  localparam int unsigned AlignDrain = ManWidth / 2 + 8;

  search_state_e                  state_q;
  index_t                         size_q;  // 2 W_r + 1
  lag_t                           shift_base_q;  // first shift of the lane group
  lag_t                           step_q;
  lag_t                           step_last_q;
  logic                           draining_q;
  logic          [           4:0] drain_q;
  logic          [    LaneLog2:0] lane_q;
  logic          [ScoreWidth-1:0] best_score_q;
  logic                           best_any_q;
  lag_t                           align_q;
  lag_t                           chosen_q;
  lag_t                           peak_pre_q;
  lag_t                           peak_post_q;
  logic                           found_q;
  lag_t                           low;
  lag_t                           high;
  logic                           compare_done;
  logic                           scan_end;

  assign low  = lag_t'(4);
  assign high = lag_t'(size_q) - lag_t'(5);

  function automatic logic in_range(input lag_t value, input index_t size);
    return value >= 0 && value < $signed({1'b0, size});
  endfunction

  function automatic lag_t near_first(input lag_t centre, input lag_t limit);
    return (centre - lag_t'(2) < limit) ? limit : centre - lag_t'(2);
  endfunction

  function automatic lag_t near_last(input lag_t centre, input lag_t limit);
    return (centre + lag_t'(2) > limit) ? limit : centre + lag_t'(2);
  endfunction

  // READ ISSUE
  logic issuing;
  lag_t pre_index;
  lag_t post_index;

  always_comb begin
    issuing = !draining_q && (state_q == SrAlign || state_q == SrBoth
                              || state_q == SrNearPre || state_q == SrNearPost);
    pre_index = step_q;
    post_index = step_q;
    if (state_q == SrAlign) begin
      post_index = step_q + shift_base_q + lag_t'(AlignLanes - 1);
    end else if (state_q == SrBoth) begin
      post_index = step_q + align_q;
    end
    read_en[0]   = issuing && in_range(pre_index, size_q) && state_q != SrNearPost;
    read_en[1]   = issuing && in_range(post_index, size_q) && state_q != SrNearPre;
    read_addr[0] = index_t'(pre_index);
    read_addr[1] = index_t'(post_index);
  end

  assign scan_end = issuing && step_q == step_last_q;

  // Data of a read arrives one cycle later; the flags say which reads were real.
  logic [1:0] read_ok_q;
  lag_t       read_step_q;
  logic       read_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ok_q    <= '0;
      read_valid_q <= 1'b0;
      read_step_q  <= '0;
    end else begin
      read_ok_q    <= read_en;
      read_valid_q <= issuing;
      read_step_q  <= step_q;
    end
  end

  // ALIGNMENT LANES
  // Lane g sums pre[i] post[i + base + g]; the post values pass through a shift register.
  man_t                  pre_fixed_q;  // amplitudes
  man_t                  post_fixed_q;
  logic                  fixed_valid_q;
  man_t                  pre_lane_q;
  man_t                  shift_reg_q                [AlignLanes];
  logic [ ProdWidth-1:0] prod_q                     [AlignLanes];
  logic [   HalfWidth:0] score_low_q                [AlignLanes];
  logic [ HalfWidth-1:0] score_high_q               [AlignLanes];

  // The alignment compares amplitudes, so each power goes through a square root after it is
  // scaled against the largest entry of its own profile.
  logic [2*ManWidth-1:0] pre_scaled_q;
  logic [2*ManWidth-1:0] post_scaled_q;
  logic                  scaled_valid_q;

  always_ff @(posedge clk_i) begin
    pre_scaled_q  <= read_ok_q[0] ? to_scaled(ram_rdata[0], top_exp_q[0]) : '0;
    post_scaled_q <= read_ok_q[1] ? to_scaled(ram_rdata[1], top_exp_q[1]) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_valid_q <= 1'b0;
    end else begin
      scaled_valid_q <= read_valid_q;
    end
  end

  eu_dr_isqrt #(
      .RootWidth(ManWidth)
  ) u_pre_root (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(scaled_valid_q),
      .value_i(pre_scaled_q),
      .valid_o(fixed_valid_q),
      .root_o (pre_fixed_q)
  );

  eu_dr_isqrt #(
      .RootWidth(ManWidth)
  ) u_post_root (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(scaled_valid_q),
      .value_i(post_scaled_q),
      .valid_o(),
      .root_o (post_fixed_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_lane_q <= '0;
      for (int lane = 0; lane < AlignLanes; lane++) begin
        shift_reg_q[lane] <= '0;
        prod_q[lane]      <= '0;
      end
    end else begin
      if (state_q != SrAlign) begin
        pre_lane_q <= '0;
        for (int lane = 0; lane < AlignLanes; lane++) begin
          shift_reg_q[lane] <= '0;
        end
      end else if (fixed_valid_q) begin
        pre_lane_q <= pre_fixed_q;
        for (int lane = 0; lane < AlignLanes - 1; lane++) begin
          shift_reg_q[lane] <= shift_reg_q[lane+1];
        end
        shift_reg_q[AlignLanes-1] <= post_fixed_q;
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
    end else if (state_q == SrAlign) begin
      for (int lane = 0; lane < AlignLanes; lane++) begin
        score_low_q[lane] <= (HalfWidth + 1)'(score_low_q[lane][HalfWidth-1:0])
            + (HalfWidth + 1)'(prod_q[lane][HalfWidth-1:0]);
        score_high_q[lane] <= score_high_q[lane] + HalfWidth'(prod_q[lane] >> HalfWidth)
            + HalfWidth'(score_low_q[lane][HalfWidth]);
      end
    end else if (state_q != SrCompare || compare_done) begin
      for (int lane = 0; lane < AlignLanes; lane++) begin
        score_low_q[lane]  <= '0;
        score_high_q[lane] <= '0;
      end
    end
  end

  logic [ScoreWidth-1:0] lane_score;
  lag_t                  lane_shift;

  assign lane_score = {
    score_high_q[lane_q[LaneLog2-1:0]], score_low_q[lane_q[LaneLog2-1:0]][HalfWidth-1:0]
  };
  assign lane_shift = shift_base_q + lag_t'(lane_q);
  assign compare_done = state_q == SrCompare
                        && (lane_q == (LaneLog2 + 1)'(AlignLanes) || lane_shift > lag_t'(win_i));

  // CHOICE VALUES
  // The lag choice adds both profiles at the larger of their two scales.
  logic  [ManWidth:0] both;
  logic  [ManWidth:0] both_q;
  word_t              near_word;
  word_t              near_best_q;

  always_comb begin
    man_t pre_common;
    man_t post_common;
    pre_common  = read_ok_q[0] ? to_fixed(ram_rdata[0], common_exp) : '0;
    post_common = read_ok_q[1] ? to_fixed(ram_rdata[1], common_exp) : '0;
    both        = (ManWidth + 1)'(pre_common) + (ManWidth + 1)'(post_common);
  end

  assign near_word = (state_q == SrNearPre) ? ram_rdata[0] : ram_rdata[1];

  // SEARCH STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SrIdle;
      size_q       <= '0;
      shift_base_q <= '0;
      step_q       <= '0;
      step_last_q  <= '0;
      draining_q   <= 1'b0;
      drain_q      <= '0;
      lane_q       <= '0;
      best_score_q <= '0;
      best_any_q   <= 1'b0;
      align_q      <= '0;
      chosen_q     <= '0;
      peak_pre_q   <= '0;
      peak_post_q  <= '0;
      found_q      <= 1'b0;
      both_q       <= '0;
      near_best_q  <= '0;
    end else begin
      if (issuing) begin
        step_q <= step_q + 1'b1;
        if (scan_end) begin
          draining_q <= 1'b1;
          drain_q    <= '0;
        end
      end else if (draining_q) begin
        drain_q <= drain_q + 1'b1;
      end

      case (state_q)
        SrIdle: begin
          size_q <= index_t'((IndexWidth + 1)'(win_i) * 2 + 1);
          if (search_i) begin
            shift_base_q <= -lag_t'(win_i);
            step_q       <= -lag_t'(AlignLanes - 1);
            step_last_q  <= lag_t'(size_q) - lag_t'(1);
            best_any_q   <= 1'b0;
            found_q      <= 1'b0;
            draining_q   <= 1'b0;
            state_q      <= SrAlign;
          end
        end

        // Steps run from -(lanes - 1), so the shift register is full at step 0.
        SrAlign: begin
          if (draining_q && drain_q == 5'(AlignDrain)) begin
            draining_q <= 1'b0;
            lane_q     <= '0;
            state_q    <= SrCompare;
          end
        end

        // Shifts in increasing order with a strict compare keep the first maximum.
        SrCompare: begin
          if (compare_done) begin
            if (shift_base_q + lag_t'(AlignLanes) > lag_t'(win_i)) begin
              if (best_shift_range_empty(align_q, low, high)) begin
                state_q <= SrDone;
              end else begin
                step_q      <= (align_q >= 0) ? low : low - align_q;
                step_last_q <= (align_q >= 0) ? high - align_q : high;
                state_q     <= SrBoth;
              end
            end else begin
              shift_base_q <= shift_base_q + lag_t'(AlignLanes);
              step_q       <= -lag_t'(AlignLanes - 1);
              state_q      <= SrAlign;
            end
          end else begin
            if (!best_any_q || lane_score > best_score_q) begin
              best_score_q <= lane_score;
              best_any_q   <= 1'b1;
              align_q      <= lane_shift;
            end
            lane_q <= lane_q + 1'b1;
          end
        end

        SrBoth: begin
          if (read_valid_q && (!found_q || both > both_q)) begin
            both_q   <= both;
            chosen_q <= read_step_q;
            found_q  <= 1'b1;
          end
          if (draining_q && drain_q == 5'd1) begin
            draining_q  <= 1'b0;
            best_any_q  <= 1'b0;
            step_q      <= near_first(chosen_q, low);
            step_last_q <= near_last(chosen_q, high);
            state_q     <= SrNearPre;
          end
        end

        SrNearPre, SrNearPost: begin
          if (read_valid_q && (!best_any_q || near_word > near_best_q)) begin
            best_any_q  <= 1'b1;
            near_best_q <= near_word;
            if (state_q == SrNearPre) begin
              peak_pre_q <= read_step_q;
            end else begin
              peak_post_q <= read_step_q;
            end
          end
          if (draining_q && drain_q == 5'd1) begin
            draining_q <= 1'b0;
            best_any_q <= 1'b0;
            if (state_q == SrNearPre) begin
              step_q      <= near_first(chosen_q + align_q, low);
              step_last_q <= near_last(chosen_q + align_q, high);
              state_q     <= SrNearPost;
            end else begin
              state_q <= SrDone;
            end
          end
        end

        default: begin
          state_q <= SrIdle;
        end
      endcase

      if (stop_i && state_q != SrIdle) begin
        state_q    <= SrIdle;
        draining_q <= 1'b0;
      end
    end
  end

  // No lag is left when the shift leaves fewer than one lag inside both windows.
  function automatic logic best_shift_range_empty(input lag_t shift, input lag_t first,
                                                  input lag_t last);
    return (shift >= 0) ? (last - shift < first) : (first - shift > last);
  endfunction

  assign done_o      = state_q == SrDone;
  assign found_o     = found_q;
  assign align_o     = align_q;
  assign peak_pre_o  = index_t'(peak_pre_q);
  assign peak_post_o = index_t'(peak_post_q);

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> index_t'(power_i.lag) < size_q)
  else $error("%m: profile write past 2 W_r + 1 entries");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && power_i.last |-> index_t'(power_i.lag) == size_q - 1'b1)
  else $error("%m: last power of a span at lag %0d", power_i.lag);

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> state_q == SrIdle)
  else $error("%m: power taken during the search");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && power_i.exp != ZeroExp |-> power_i.mant[ManWidth-1])
  else $error("%m: channel power without its leading one");

  // The stream never repeats a lag within the add pipeline, so no read sees a stale word.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> !(select_valid_q && select_index_q == index_t'(power_i.lag))
      && !(align_valid_q && align_index_q == index_t'(power_i.lag))
      && !(sum_valid_q && sum_index_q == index_t'(power_i.lag)))
  else $error("%m: lag %0d added again before its sum was written", power_i.lag);

  assert property (@(posedge clk_i) disable iff (!rst_ni) search_i |-> state_q == SrIdle && idle_o)
  else $error("%m: search started while the profiles are written");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(word_valid_q && state_q != SrIdle))
  else $error("%m: profile written during the search");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_q |-> word_q[ManWidth-1] || word_q == '0)
  else $error("%m: profile word without its leading one");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_q |-> word_q[WordWidth-1:ManWidth] != ZeroExp)
  else $error("%m: profile exponent collides with the zero code");

  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid_q |-> from_store(
      to_store(word_q)
  ) == word_q)
  else $error("%m: profile word does not survive the RAM encoding");

endmodule
