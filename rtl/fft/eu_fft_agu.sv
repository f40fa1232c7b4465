// Pass sequencer and butterfly address generator of the FFT engine.
module eu_fft_agu #(
    parameter int unsigned AddrWidth = 13,
    localparam int unsigned RowWidth = AddrWidth - 2,
    localparam int unsigned Lanes    = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic               start_i,
    input  logic        [ 3:0] log2n_i,
    input  logic               inverse_i,
    input  logic        [18:0] load_max_i,        // magnitude estimate of the input
    input  logic        [18:0] pass_max_i,        // magnitude estimate of the last pass
    input  logic               pipe_busy_i,
    output logic               max_clear_o,
    output logic               done_o,
    output logic               result_scratch_o,  // result sits in the scratch buffer
    output logic signed [ 6:0] exp_o,

    // butterfly issue
    output logic                                  valid_o,
    output logic                                  rd_scratch_o,
    output logic        [Lanes-1:0][RowWidth-1:0] rd_row_o,      // per bank
    output logic        [Lanes-1:0][         1:0] rd_bank_o,     // per operand lane
    output logic                                  wr_scratch_o,
    output logic        [Lanes-1:0][RowWidth-1:0] wr_row_o,      // per result lane
    output logic        [Lanes-1:0][         1:0] wr_lane_o,     // per bank
    output logic signed [      4:0]               shift_o,       // negative on the first pass only
    output logic                                  radix2_o,
    output logic                                  inverse_o,
    output logic        [Lanes-2:0][        12:0] tw_exp_o
);

  typedef enum logic [1:0] {
    AguIdle,
    AguWait,
    AguRun,
    AguFinish
  } agu_state_e;

  localparam int unsigned RevWidth = 14;

  agu_state_e                 state_q;
  logic        [         3:0] log2n_q;
  logic                       inverse_q;
  logic        [        18:0] load_max_q;
  logic        [         2:0] pass_q;
  logic        [         2:0] last_pass_q;
  logic        [         3:0] digit_q;  // low bit of the radix-4 digit
  logic        [RowWidth-1:0] low_mask_q;
  logic                       radix2_q;
  logic                       last_q;
  logic        [RowWidth-1:0] count_q;
  logic        [RowWidth-1:0] count_last_q;
  logic signed [         4:0] pass_shift_q;
  logic signed [         6:0] exp_q;

  // PASS PARAMETERS
  function automatic logic [3:0] digit_of(logic [3:0] log2n, logic [2:0] pass);
    return log2n - 4'd2 - {pass, 1'b0};
  endfunction

  // Smallest shift that keeps every result below 2^17. Only the first pass
  // may shift left, by at most 14 bits, so small inputs keep their precision
  // and the exponent stays in range for an all-zero block.
  function automatic logic signed [4:0] shift_for(logic [18:0] max_value, logic radix2,
                                                  logic first);
    int length;
    int shift;
    length = 0;
    for (int bit_index = 0; bit_index < 19; bit_index++) begin
      if (max_value[bit_index]) begin
        length = bit_index + 1;
      end
    end
    shift = length - (radix2 ? 16 : 15);
    if (first) begin
      return 5'(shift < -14 ? -14 : shift);
    end
    return 5'(shift < 0 ? 0 : shift);
  endfunction

  // Natural index of the result at a DIF position, radix-2 pass last when log2 N is odd.
  function automatic logic [AddrWidth-1:0] natural_of(logic [AddrWidth-1:0] position,
                                                      logic [3:0] log2n);
    logic [ RevWidth-1:0] source;
    logic [ RevWidth-1:0] reversed;
    logic [AddrWidth-1:0] index;
    source = log2n[0] ? RevWidth'(position >> 1) : RevWidth'(position);
    for (int digit = 0; digit < RevWidth / 2; digit++) begin
      reversed[2*digit+:2] = source[RevWidth-2-2*digit+:2];
    end
    index = AddrWidth'(reversed >> (RevWidth - 32'({log2n[3:1], 1'b0})));
    if (log2n[0]) begin
      index[log2n-1] = position[0];
    end
    return index;
  endfunction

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

  // ADDRESSES
  logic [   Lanes-1:0][AddrWidth-1:0] rd_addr;
  logic [   Lanes-1:0][AddrWidth-1:0] wr_addr;
  logic [RowWidth-1:0]                span_index;
  logic [        12:0]                tw_step;

  always_comb begin
    logic [AddrWidth-1:0] base;
    logic [AddrWidth-1:0] spread;
    base   = AddrWidth'({count_q[RowWidth-1:1], 1'b0, count_q[0], 1'b0});
    spread = AddrWidth'({count_q & ~low_mask_q, 2'b00}) | AddrWidth'(count_q & low_mask_q);
    for (int lane = 0; lane < Lanes; lane++) begin
      if (radix2_q) begin
        rd_addr[lane] = base | AddrWidth'({lane[0], 1'b0, lane[1]});
        wr_addr[lane] = base | AddrWidth'({lane[1], 1'b0, lane[0]});
      end else begin
        rd_addr[lane] = spread | (AddrWidth'(lane) << digit_q);
        wr_addr[lane] = rd_addr[lane];
      end
      if (last_q) begin
        wr_addr[lane] = natural_of(wr_addr[lane], log2n_q);
      end
    end
    span_index = count_q & low_mask_q;
    tw_step    = radix2_q ? '0 : 13'(span_index) << (4'd11 - digit_q);
  end

  // SEQUENCER
  logic              issue;
  logic signed [4:0] shift_now;
  logic              first_issue;
  logic              pass_end;

  assign first_issue = (state_q == AguWait) && !valid_o && !pipe_busy_i;
  assign issue       = first_issue || (state_q == AguRun);
  assign pass_end    = issue && (count_q == count_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= AguIdle;
      log2n_q      <= '0;
      inverse_q    <= 1'b0;
      load_max_q   <= '0;
      pass_q       <= '0;
      last_pass_q  <= '0;
      digit_q      <= '0;
      low_mask_q   <= '0;
      radix2_q     <= 1'b0;
      last_q       <= 1'b0;
      count_q      <= '0;
      count_last_q <= '0;
      pass_shift_q <= '0;
      exp_q        <= '0;
    end else begin
      unique case (state_q)
        AguIdle: begin
          if (start_i) begin
            state_q      <= AguWait;
            log2n_q      <= log2n_i;
            inverse_q    <= inverse_i;
            load_max_q   <= load_max_i;
            pass_q       <= '0;
            last_pass_q  <= 3'(log2n_i[3:1] + 3'(log2n_i[0]) - 3'd1);
            digit_q      <= digit_of(log2n_i, '0);
            low_mask_q   <= RowWidth'((1 << digit_of(log2n_i, '0)) - 1);
            radix2_q     <= 1'b0;
            last_q       <= 1'b0;
            count_q      <= '0;
            count_last_q <= RowWidth'((1 << (log2n_i - 4'd2)) - 1);
            exp_q        <= '0;
          end
        end
        AguWait: begin
          if (first_issue) begin
            state_q      <= AguRun;
            pass_shift_q <= shift_now;
            exp_q        <= exp_q + 7'(shift_now);
            count_q      <= count_q + 1'b1;
          end
        end
        AguRun: begin
          count_q <= count_q + 1'b1;
        end
        AguFinish: begin
          if (!valid_o && !pipe_busy_i) begin
            state_q <= AguIdle;
          end
        end
        default: state_q <= AguIdle;
      endcase

      if (pass_end) begin
        count_q <= '0;
        if (last_q) begin
          state_q <= AguFinish;
        end else begin
          state_q    <= AguWait;
          pass_q     <= pass_q + 3'd1;
          digit_q    <= digit_of(log2n_q, pass_q + 3'd1);
          low_mask_q <= RowWidth'((1 << digit_of(log2n_q, pass_q + 3'd1)) - 1);
          last_q     <= (pass_q + 3'd1 == last_pass_q);
          radix2_q   <= (pass_q + 3'd1 == last_pass_q) && log2n_q[0];
        end
      end
    end
  end

  assign max_clear_o = first_issue;
  assign done_o = (state_q == AguFinish) && !valid_o && !pipe_busy_i;
  assign result_scratch_o = !last_pass_q[0];
  assign exp_o = exp_q;

  // ISSUE REGISTERS
  assign shift_now = first_issue ? shift_for(
      pass_q == '0 ? load_max_q : pass_max_i, radix2_q, pass_q == '0
  ) : pass_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      rd_scratch_o <= pass_q[0];
      wr_scratch_o <= !pass_q[0];
      shift_o      <= shift_now;
      radix2_o     <= radix2_q;
      inverse_o    <= inverse_q;
      for (int lane = 0; lane < Lanes; lane++) begin
        rd_row_o[bank_of(rd_addr[lane])]  <= rd_addr[lane][AddrWidth-1:2];
        rd_bank_o[lane]                   <= bank_of(rd_addr[lane]);
        wr_row_o[lane]                    <= wr_addr[lane][AddrWidth-1:2];
        wr_lane_o[bank_of(wr_addr[lane])] <= 2'(lane);
      end
      tw_exp_o[0] <= tw_step;
      tw_exp_o[1] <= tw_step << 1;
      tw_exp_o[2] <= tw_step + (tw_step << 1);
    end
  end

  // ASSERTIONS
  read_banks_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !issue || (bank_of(
      rd_addr[0]
  ) != bank_of(
      rd_addr[1]
  ) && bank_of(
      rd_addr[0]
  ) != bank_of(
      rd_addr[2]
  ) && bank_of(
      rd_addr[0]
  ) != bank_of(
      rd_addr[3]
  ) && bank_of(
      rd_addr[1]
  ) != bank_of(
      rd_addr[2]
  ) && bank_of(
      rd_addr[1]
  ) != bank_of(
      rd_addr[3]
  ) && bank_of(
      rd_addr[2]
  ) != bank_of(
      rd_addr[3]
  )))
  else $error("eu_fft_agu two operands in one bank");
  write_banks_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !issue || (bank_of(
      wr_addr[0]
  ) != bank_of(
      wr_addr[1]
  ) && bank_of(
      wr_addr[0]
  ) != bank_of(
      wr_addr[2]
  ) && bank_of(
      wr_addr[0]
  ) != bank_of(
      wr_addr[3]
  ) && bank_of(
      wr_addr[1]
  ) != bank_of(
      wr_addr[2]
  ) && bank_of(
      wr_addr[1]
  ) != bank_of(
      wr_addr[3]
  ) && bank_of(
      wr_addr[2]
  ) != bank_of(
      wr_addr[3]
  )))
  else $error("eu_fft_agu two results in one bank");
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i || state_q == AguIdle)
  else $error("eu_fft_agu started while busy");

endmodule
