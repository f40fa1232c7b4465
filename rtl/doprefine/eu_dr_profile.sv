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
  localparam int unsigned ScoreWidth = 60;
  localparam int unsigned LaneLog2 = $clog2(AlignLanes);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic signed [IndexWidth:0] lag_t;
  typedef logic [WordWidth-1:0] word_t;  // exponent above mantissa, so words compare as values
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

  // PROFILE MEMORIES
  logic   [1:0] ram_ce;
  logic   [1:0] ram_we;
  index_t [1:0] ram_addr;
  store_t [1:0] ram_stored;
  word_t  [1:0] ram_rdata;
  logic   [1:0] read_en;
  index_t [1:0] read_addr;
  logic         sum_read;
  logic         word_valid;
  logic         word_post;
  index_t       word_index;
  word_t        sum_word;
  logic         sum_idle;

  for (genvar which = 0; which < 2; which++) begin : g_ram
    logic own_read;

    assign own_read         = sum_read && power_post_i == 1'(which);
    assign ram_we[which]    = word_valid && word_post == 1'(which);
    assign ram_ce[which]    = ram_we[which] || own_read || read_en[which];
    assign ram_rdata[which] = from_store(ram_stored[which]);

    always_comb begin
      ram_addr[which] = read_addr[which];
      if (ram_we[which]) begin
        ram_addr[which] = word_index;
      end else if (own_read) begin
        ram_addr[which] = index_t'(power_i.lag);
      end
    end

    eu_dr_pmem #(
        .Depth(Depth),
        .Width(StoreWidth)
    ) u_profile (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .ce_i   (ram_ce[which]),
        .we_i   (ram_we[which]),
        .addr_i (ram_addr[which]),
        .wdata_i(to_store(sum_word)),
        .rdata_o(ram_stored[which])
    );
  end

  // CHANNEL SUM
  eu_dr_psum #(
      .Cfg    (Cfg),
      .power_t(power_t)
  ) u_sum (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .power_valid_i(power_valid_i),
      .power_ready_o(power_ready_o),
      .power_post_i (power_post_i),
      .power_i      (power_i),
      .read_o       (sum_read),
      .stored_i     (ram_rdata),
      .word_valid_o (word_valid),
      .word_post_o  (word_post),
      .word_index_o (word_index),
      .word_o       (sum_word),
      .idle_o       (sum_idle)
  );

  assign idle_o = sum_idle;

  // LARGEST ENTRY OF EACH PROFILE
  // Sums only grow, so the largest word written is the largest final entry.
  word_t [1:0] top_word_q;
  logic [1:0][ExpWidth-1:0] top_exp;
  logic [ExpWidth-1:0] common_exp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_word_q <= '0;
    end else if (clear_i) begin
      top_word_q <= '0;
    end else if (word_valid && sum_word > top_word_q[word_post]) begin
      top_word_q[word_post] <= sum_word;
    end
  end

  assign top_exp[0] = top_word_q[0][WordWidth-1:ManWidth];
  assign top_exp[1] = top_word_q[1][WordWidth-1:ManWidth];
  assign common_exp = (top_exp[0] > top_exp[1]) ? top_exp[0] : top_exp[1];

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
  logic [ScoreWidth-1:0] lane_score;
  lag_t                  lane_shift;

  eu_dr_align #(
      .AlignLanes(AlignLanes)
  ) u_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (state_q == SrIdle && search_i),
      .run_i       (state_q == SrAlign),
      .keep_i      (state_q == SrCompare && !compare_done),
      .read_valid_i(read_valid_q),
      .read_ok_i   (read_ok_q),
      .word_i      (ram_rdata),
      .top_word_i  (top_word_q),
      .lane_i      (lane_q[LaneLog2-1:0]),
      .score_o     (lane_score)
  );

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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sum_read |-> index_t'(power_i.lag) < size_q)
  else $error("%m: profile write past 2 W_r + 1 entries");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sum_read && power_i.last |-> index_t'(power_i.lag) == size_q - 1'b1)
  else $error("%m: last power of a span at lag %0d", power_i.lag);

  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_read |-> state_q == SrIdle)
  else $error("%m: power taken during the search");

  assert property (@(posedge clk_i) disable iff (!rst_ni) search_i |-> state_q == SrIdle && idle_o)
  else $error("%m: search started while the profiles are written");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(word_valid && state_q != SrIdle))
  else $error("%m: profile written during the search");

  for (genvar which = 0; which < 2; which++) begin : g_top_check
    top_entry_largest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_ok_q[which] |-> ram_rdata[which] <= top_word_q[which])
    else $error("%m: profile entry above the largest entry taken for the floor");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid |-> from_store(
      to_store(sum_word)
  ) == sum_word)
  else $error("%m: profile word does not survive the RAM encoding");

endmodule
