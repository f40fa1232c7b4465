// Read port of the estimator, info beat and pilot array of one channel into the y and r words.
module eu_omp_load #(
    parameter  eu_pkg::eu_cfg_t Cfg           = eu_pkg::EuCfgDefault,
    parameter  type             mem_req_t     = eu_pkg::eu_mem_req_t,
    parameter  type             mem_rsp_t     = eu_pkg::eu_mem_rsp_t,
    localparam int unsigned     WordWidth     = eu_omp_pkg::Lanes * 2 * eu_omp_pkg::CoefWidth,
    localparam int unsigned     WordAddrWidth = Cfg.MaxPilotsLog2 - 3
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            start_i,
    input  logic                                            abort_i,
    input  eu_pkg::addr_t                                   pilot_base_i,
    input  eu_pkg::addr_t                                   info_addr_i,
    input  logic                 [                    11:0] pilots_i,
    output logic                                            loaded_o,
    output logic                                            idle_o,
    input  logic                                            error_clear_i,
    output logic                                            error_o,
    output eu_pkg::eu_info_cfo_t                            info_o,
    output logic                 [eu_omp_pkg::SumWidth-2:0] energy_o,
    output logic                                            word_we_o,
    output logic                 [       WordAddrWidth-1:0] word_addr_o,
    output logic                 [           WordWidth-1:0] word_o,
    output mem_req_t                                        rd_req_o,
    input  mem_rsp_t                                        rd_rsp_i
);

  import eu_pkg::*;
  import eu_omp_pkg::*;

  typedef logic [9:0] beat_t;

  // Scratch elements hold I in the low half and Q in the high half.
  function automatic cplx16_t scratch_sample(input logic [31:0] element);
    return '{re: element[15:0], im: element[31:16]};
  endfunction

  // R BEATS
  // Beats are registered as they arrive, so no path runs from the port into
  // the squares of the energy sum or the y and r writes.
  logic                              r_valid_q;
  logic                              r_last_q;
  logic [                       1:0] r_resp_q;
  logic [$bits(rd_rsp_i.r_data)-1:0] r_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= rd_rsp_i.r_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_rsp_i.r_valid) begin
      r_last_q <= rd_rsp_i.r_last;
      r_resp_q <= rd_rsp_i.r_resp;
      r_data_q <= rd_rsp_i.r_data;
    end
  end

  // BURSTS
  logic        active_q;
  logic        info_asked_q;
  logic        info_got_q;
  beat_t       beats_asked_q;
  beat_t       beats_got_q;
  logic  [2:0] bursts_q;
  beat_t       pilot_beats;
  beat_t       burst_beats;
  logic        ar_fire;
  logic        r_fire;
  logic        pilot_beat;
  logic        ar_hold_q;  // AR raised and not yet taken

  assign pilot_beats = beat_t'((13'(pilots_i) + 13'd3) >> 2);
  assign burst_beats = (pilot_beats - beats_asked_q > beat_t'(16)) ? beat_t'(16) :
                       pilot_beats - beats_asked_q;

  always_comb begin
    rd_req_o = '0;
    rd_req_o.r_ready = 1'b1;
    rd_req_o.b_ready = 1'b1;
    rd_req_o.ar_valid = ar_hold_q ||
                        (active_q && !abort_i && (!info_asked_q || beats_asked_q < pilot_beats) &&
                         (bursts_q < 3'(Cfg.MemOutstanding)));
    rd_req_o.ar_addr = info_asked_q ? pilot_base_i + addr_t'({beats_asked_q, 4'd0}) : info_addr_i;
    rd_req_o.ar_len = info_asked_q ? 4'(burst_beats - 1'b1) : 4'd0;
  end

  assign ar_fire    = rd_req_o.ar_valid && rd_rsp_i.ar_ready;
  assign r_fire     = r_valid_q;
  assign pilot_beat = r_fire && info_got_q;
  assign idle_o     = (bursts_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      info_asked_q  <= 1'b0;
      info_got_q    <= 1'b0;
      beats_asked_q <= '0;
      beats_got_q   <= '0;
      bursts_q      <= '0;
      ar_hold_q     <= 1'b0;
      info_o        <= '0;
      error_o       <= 1'b0;
    end else begin
      bursts_q  <= bursts_q + 3'(ar_fire) - 3'(r_fire && r_last_q);
      ar_hold_q <= rd_req_o.ar_valid && !rd_rsp_i.ar_ready;
      if (start_i) begin
        active_q      <= 1'b1;
        info_asked_q  <= 1'b0;
        info_got_q    <= 1'b0;
        beats_asked_q <= '0;
        beats_got_q   <= '0;
      end else begin
        if (ar_fire) begin
          if (!info_asked_q) info_asked_q <= 1'b1;
          else beats_asked_q <= beats_asked_q + burst_beats;
        end
        if (r_fire) begin
          if (!info_got_q) begin
            info_got_q <= 1'b1;
            info_o     <= eu_info_cfo_t'(r_data_q);
          end else begin
            beats_got_q <= beats_got_q + 1'b1;
          end
        end
        // An abort ends the load, so no burst is asked for after the drain and no loaded pulse
        // follows the release of the loader.
        if (loaded_o || abort_i) active_q <= 1'b0;
      end
      if (error_clear_i) begin
        error_o <= 1'b0;
      end else if (r_fire && r_resp_q != 2'b00) begin
        error_o <= 1'b1;
      end
    end
  end

  // PILOT WORDS
  // Two beats make one word of eight pilots. Pilots past P are written as
  // zero so that every later pass can run whole words.
  logic [WordWidth/2-1:0] half_word_q;
  logic [WordWidth/2-1:0] beat_half;
  logic [            3:0] beat_keep;

  always_comb begin
    for (int e = 0; e < 4; e++) begin
      cplx16_t sample;
      beat_keep[e] = (12'({beats_got_q, 2'(e)}) < pilots_i);
      sample = beat_keep[e] ? scratch_sample(r_data_q[32*e+:32]) : '0;
      beat_half[2*CoefWidth*e+:2*CoefWidth] = {CoefWidth'(sample.re), CoefWidth'(sample.im)};
    end
  end

  assign word_we_o = pilot_beat && (beats_got_q[0] || beats_got_q + 1'b1 == pilot_beats);
  assign word_addr_o = WordAddrWidth'(beats_got_q >> 1);
  assign word_o = beats_got_q[0] ? {beat_half, half_word_q} : {{(WordWidth / 2) {1'b0}}, beat_half};

  always_ff @(posedge clk_i) begin
    if (pilot_beat && !beats_got_q[0]) half_word_q <= beat_half;
  end

  // ENERGY
  // Squares are registered before the sum to keep the multipliers in their own cycle.
  logic        square_valid_q;
  logic [31:0] square_q       [8];
  logic        sum_valid_q;
  logic [34:0] sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
      sum_valid_q    <= 1'b0;
      energy_o       <= '0;
    end else begin
      square_valid_q <= pilot_beat;
      sum_valid_q    <= square_valid_q;
      if (start_i) begin
        energy_o <= '0;
      end else if (sum_valid_q) begin
        energy_o <= energy_o + (SumWidth - 1)'(sum_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < 4; e++) begin
      cplx16_t sample;
      sample = beat_keep[e] ? scratch_sample(r_data_q[32*e+:32]) : '0;
      square_q[2*e]   <= 32'(sample.re * sample.re);
      square_q[2*e+1] <= 32'(sample.im * sample.im);
    end
    sum_q <= 35'(square_q[0]) + 35'(square_q[1]) + 35'(square_q[2]) + 35'(square_q[3]) +
             35'(square_q[4]) + 35'(square_q[5]) + 35'(square_q[6]) + 35'(square_q[7]);
  end

  assign loaded_o = active_q && info_got_q && (beats_got_q == pilot_beats) && !square_valid_q &&
                    !sum_valid_q;

  // ASSERTIONS
  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !r_fire || (bursts_q != '0))
  else $error("R beat without a read burst");

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rd_req_o.ar_valid && !rd_rsp_i.ar_ready
  ) || rd_req_o.ar_valid)
  else $error("AR dropped before it was taken");

endmodule
