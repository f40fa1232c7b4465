// Eight-channel downconverter with a shared NCO, a fifth-order CIC and a decimate-by-2 FIR.
module eu_ddc
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          enable_i,
    input  eu_mode_t      mode_i,
    input  eu_tbl_wr_t    tbl_wr_i,
    // ADC frames from the clock-crossing FIFO
    input  logic          frame_valid_i,
    input  eu_adc_frame_t frame_i,
    output logic          frame_pop_o,
    output logic          frame_take_o,   // popped and processed, not discarded
    // baseband
    output logic          bb_valid_o,
    output eu_bb_frame_t  bb_frame_o,
    // capture stop
    output logic          skip_o,         // first frame discarded since enable_i was high
    output frame_idx_t    next_index_o    // first baseband frame that no taken frame owes
);

  // WIDTHS AND CONSTANTS
  localparam int unsigned Channels = NumCh;
  localparam int unsigned Streams = 2 * Channels;
  localparam int unsigned StreamBits = $clog2(Streams);
  localparam int unsigned ChannelBits = StreamBits - 1;
  localparam int unsigned XWidth = AdcWidth;  // ADC and mixer output
  localparam int unsigned CoefWidth = 18;  // oscillator
  localparam int unsigned CicWidth = 54;  // 24 + 5 * 6
  localparam int unsigned HalfWidth = CicWidth / 2;
  localparam int unsigned CicOrder = 5;
  localparam int unsigned CicDropFirst = 5;  // pruned low bits of the first integrator
  localparam int unsigned CicDrop = 6;  // and of every later stage
  localparam int unsigned FirWidth = 18;  // FIR input
  localparam int unsigned TapWidth = 18;
  localparam int unsigned Taps = Cfg.DdcFirTaps;
  localparam int unsigned TapBits = $clog2(Taps);
  localparam int unsigned SumWidth = FirWidth + TapWidth + TapBits;
  localparam int unsigned HistBits = 6;  // 64 FIR inputs kept per stream
  localparam int unsigned RamDepth = 2 << HistBits;
  localparam int unsigned RamAddr = HistBits + 1;
  localparam int unsigned FirShift = 6;  // FIR input is the 24-bit scale over 64
  localparam int unsigned OutShift = 19;  // taps 1.17 and FIR input scale over 4
  localparam int unsigned NcoLatency = 3;
  localparam int unsigned TagWidth = StreamBits + 3;
  localparam int unsigned CountWidth = 48;  // frames since the core reset, years at 384 kHz
  localparam int unsigned SlotWidth = 8;  // frame count modulo 2R, R up to 64
  localparam logic [15:0] TwoPi = 16'd51472;  // 2 pi in 3.13

  typedef logic signed [XWidth-1:0] x_t;
  typedef logic signed [CoefWidth-1:0] coef_t;
  typedef logic [HalfWidth-1:0] half_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic signed [FirWidth-1:0] fir_t;
  typedef logic signed [TapWidth-1:0] tap_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  // Tag bits carried beside each stream through the CIC.
  localparam int unsigned TagComb = StreamBits;  // frame feeds the combs
  localparam int unsigned TagFir = StreamBits + 1;  // comb output starts an FIR output
  localparam int unsigned TagPass = StreamBits + 2;  // R = 1, every stage forwards its input

  // OSCILLATOR
  logic        [31:0] phase_q;
  logic        [ 9:0] phase_index;
  logic        [11:0] phase_frac;
  logic        [ 1:0] quadrant;
  logic        [ 7:0] offset;
  logic        [ 8:0] sin_addr;
  logic        [ 8:0] cos_addr;
  coef_t              sin_rom;
  coef_t              cos_rom;
  coef_t              sin0_q;
  coef_t              cos0_q;
  logic        [14:0] delta_q;
  logic        [14:0] delta_next;
  logic signed [33:0] sin_step_q;
  logic signed [33:0] cos_step_q;
  coef_t              sin1_q;
  coef_t              cos1_q;
  coef_t              sin_q;
  coef_t              cos_q;
  logic        [ 1:0] nco_age_q;

  assign phase_index = phase_q[31:22];
  assign phase_frac  = phase_q[21:10];
  assign quadrant    = phase_index[9:8];
  assign offset      = phase_index[7:0];
  assign sin_addr    = quadrant[0] ? 9'd256 - 9'(offset) : 9'(offset);
  assign cos_addr    = quadrant[0] ? 9'(offset) : 9'd256 - 9'(offset);
  assign delta_next  = 15'((28'(phase_frac) * 28'(TwoPi) + 28'd8192) >> 14);

  eu_ddc_sin_rom u_sin_rom (
      .addr_i(sin_addr),
      .data_o(sin_rom)
  );

  eu_ddc_sin_rom u_cos_rom (
      .addr_i(cos_addr),
      .data_o(cos_rom)
  );

  // Table value, then a first-order step across the 12 phase bits below the table index.
  always_ff @(posedge clk_i) begin
    sin0_q     <= quadrant[1] ? -sin_rom : sin_rom;
    cos0_q     <= (quadrant[1] ^ quadrant[0]) ? -cos_rom : cos_rom;
    delta_q    <= delta_next;
    sin_step_q <= 34'(cos0_q) * 34'(signed'({1'b0, delta_q}));
    cos_step_q <= 34'(sin0_q) * 34'(signed'({1'b0, delta_q}));
    sin1_q     <= sin0_q;
    cos1_q     <= cos0_q;
    sin_q      <= sin1_q + coef_t'((sin_step_q + 34'sd1048576) >>> 21);
    cos_q      <= cos1_q - coef_t'((cos_step_q + 34'sd1048576) >>> 21);
  end

  // FRAME ACCEPT AND ISSUE
  typedef enum logic [1:0] {
    DdcClear,
    DdcIdle,
    DdcIssue
  } ddc_state_e;

  ddc_state_e                     state_q;
  logic          [   RamAddr-1:0] clear_q;
  logic          [StreamBits-1:0] issue_q;
  eu_adc_frame_t                  frame_q;
  coef_t                          mixer_cos_q;
  coef_t                          mixer_minus_sin_q;
  logic                           comb_frame_q;
  logic                           fir_frame_q;
  logic                           pass_frame_q;
  logic                           comb_frame;
  logic                           fir_frame;
  logic                           fir_wait_q;
  logic                           accept;
  logic                           pop;
  logic          [           6:0] ratio;
  logic                           fir_start;

  // DECIMATION PHASE
  // slot_q is the frame count since the core reset modulo 2R, discarded frames included. Frame
  // n feeds the combs when n mod R is R - 1 and completes an FIR pair when n mod 2R is 2R - 1.
  // A new ratio holds the FIFO while a divider finds the count modulo the new 2R.
  logic          [CountWidth-1:0] count_q;
  logic          [ SlotWidth-1:0] slot_q;
  logic          [ SlotWidth-1:0] slot_last;  // 2R - 1
  logic          [           6:0] slot_ratio_q;  // ratio that slot_q counts for
  logic                           realign;
  logic                           realign_busy;
  logic                           realign_done;
  logic          [ SlotWidth-1:0] realign_rem;
  logic          [           6:0] realign_ratio_q;
  logic                           aligned;

  assign ratio      = (mode_i.cic_ratio == 7'd0) ? 7'd1 : mode_i.cic_ratio;
  assign slot_last  = {slot_ratio_q - 7'd1, 1'b1};
  assign aligned    = (slot_ratio_q == ratio) && !realign_busy;
  assign realign    = (slot_ratio_q != ratio) && !realign_busy;
  assign comb_frame = (slot_q == SlotWidth'(slot_ratio_q - 7'd1)) || (slot_q == slot_last);
  assign fir_frame  = (slot_q == slot_last);

  eu_div #(
      .NumWidth(CountWidth),
      .DenWidth(SlotWidth),
      .QuoWidth(CountWidth)
  ) u_realign (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (realign),
      .num_i     (count_q),
      .den_i     ({ratio, 1'b0}),
      .busy_o    (realign_busy),
      .done_o    (realign_done),
      .quo_o     (),
      .rem_o     (realign_rem),
      .div_zero_o()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q         <= '0;
      slot_q          <= '0;
      slot_ratio_q    <= 7'd1;
      realign_ratio_q <= 7'd1;
    end else begin
      if (realign) begin
        realign_ratio_q <= ratio;
      end
      if (realign_done) begin
        slot_q       <= realign_rem;
        slot_ratio_q <= realign_ratio_q;
      end else if (pop) begin
        count_q <= count_q + 1'b1;
        slot_q  <= (slot_q == slot_last) ? '0 : slot_q + 1'b1;
      end
    end
  end

  // FRAME ACCEPT
  // A frame that completes an FIR input pair waits while the previous pair's
  // output has not started, so the history is never overwritten under a read.
  assign accept       = (state_q == DdcIdle) && enable_i && frame_valid_i && aligned
                        && (nco_age_q == 2'(NcoLatency)) && !(fir_frame && fir_wait_q);
  assign pop = accept || ((state_q != DdcClear) && !enable_i && frame_valid_i && aligned);
  assign frame_take_o = accept;
  assign frame_pop_o = pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= DdcClear;
      clear_q      <= '0;
      issue_q      <= '0;
      phase_q      <= '0;
      nco_age_q    <= '0;
      comb_frame_q <= 1'b0;
      fir_frame_q  <= 1'b0;
      pass_frame_q <= 1'b0;
      fir_wait_q   <= 1'b0;
    end else begin
      if (nco_age_q != 2'(NcoLatency)) begin
        nco_age_q <= nco_age_q + 2'd1;
      end
      if (fir_start) begin
        fir_wait_q <= 1'b0;
      end

      case (state_q)
        DdcClear: begin
          clear_q <= clear_q + 1'b1;
          if (clear_q == RamAddr'(RamDepth - 1)) begin
            state_q <= DdcIdle;
          end
        end
        DdcIdle: begin
          if (accept) begin
            state_q      <= DdcIssue;
            issue_q      <= '0;
            phase_q      <= phase_q + mode_i.nco_word;
            nco_age_q    <= '0;
            comb_frame_q <= comb_frame;
            fir_frame_q  <= fir_frame;
            pass_frame_q <= (slot_ratio_q == 7'd1);
            if (fir_frame) begin
              fir_wait_q <= 1'b1;
            end
          end
        end
        DdcIssue: begin
          issue_q <= issue_q + 1'b1;
          if (issue_q == StreamBits'(Streams - 1)) begin
            state_q <= DdcIdle;
          end
        end
        default: state_q <= DdcIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      frame_q           <= frame_i;
      mixer_cos_q       <= cos_q;
      mixer_minus_sin_q <= -sin_q;
    end
  end

  // MIXER
  // x * cos for I, x * -sin for Q, rounded back to 24 bits (1.17 coefficients).
  logic               mixer_valid_q;
  tag_t               mixer_tag_q;
  x_t                 mixer_sample_q;
  coef_t              mixer_coef_q;
  logic               product_valid_q;
  tag_t               product_tag_q;
  logic signed [41:0] product_q;
  logic               cic_valid_q;
  tag_t               cic_tag_q;
  x_t                 cic_in_q;
  logic               cic_sign_q;
  logic signed [41:0] product_round;

  assign product_round = product_q + 42'sd65536;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mixer_valid_q   <= 1'b0;
      product_valid_q <= 1'b0;
      cic_valid_q     <= 1'b0;
    end else begin
      mixer_valid_q   <= (state_q == DdcIssue);
      product_valid_q <= mixer_valid_q;
      cic_valid_q     <= product_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    mixer_tag_q    <= {pass_frame_q, fir_frame_q, comb_frame_q, issue_q};
    mixer_sample_q <= frame_q.sample[issue_q[StreamBits-1:1]];
    mixer_coef_q   <= issue_q[0] ? mixer_minus_sin_q : mixer_cos_q;
    product_tag_q  <= mixer_tag_q;
    product_q      <= 42'(mixer_sample_q) * 42'(mixer_coef_q);
    cic_tag_q      <= product_tag_q;
    cic_in_q       <= x_t'(product_round >>> 17);
    cic_sign_q     <= cic_in_q[XWidth-1];
  end

  // CIC
  logic  [2*CicOrder:0] stage_valid;
  tag_t  [2*CicOrder:0] stage_tag;
  half_t [2*CicOrder:0] stage_low;
  half_t [2*CicOrder:0] stage_high;
  logic                 comb_valid;

  assign stage_valid[0] = cic_valid_q;
  assign stage_tag[0]   = cic_tag_q;
  assign stage_low[0]   = {{(HalfWidth - XWidth) {cic_in_q[XWidth-1]}}, cic_in_q};
  assign stage_high[0]  = {HalfWidth{cic_sign_q}};
  assign comb_valid     = stage_valid[CicOrder] && stage_tag[CicOrder][TagComb];

  // The low bits are pruned after Hogenauer for every R from 2 to 64 with the host's cic_shift of
  // round(5 log2 R), each stage's truncation noise at most the output's. At R = 1 every stage
  // forwards its input, and no stage drops more than the six bits that the output shift discards
  // anyway, so R = 1 stays exact.
  for (genvar stage = 0; stage < 2 * CicOrder; stage++) begin : g_cic
    eu_cic_stage #(
        .Streams  (Streams),
        .TagWidth (TagWidth),
        .HalfWidth(HalfWidth),
        .Drop     ((stage == 0) ? CicDropFirst : CicDrop),
        .Comb     (stage >= CicOrder)
    ) u_stage (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i((stage == CicOrder) ? comb_valid : stage_valid[stage]),
        .pass_i (stage_tag[stage][TagPass]),
        .tag_i  (stage_tag[stage]),
        .low_i  (stage_low[stage]),
        .high_i (stage_high[stage]),
        .valid_o(stage_valid[stage+1]),
        .tag_o  (stage_tag[stage+1]),
        .low_o  (stage_low[stage+1]),
        .high_o (stage_high[stage+1])
    );
  end

  // GAIN SHIFT AND SATURATION
  // The comb output is shifted by cic_shift plus six and saturated to 18 bits.
  logic                       join_valid_q;
  tag_t                       join_tag_q;
  half_t                      join_low_q;
  logic signed [CicWidth-1:0] cic_out;
  logic signed [CicWidth-1:0] shifted_q;
  logic                       shift_valid_q;
  tag_t                       shift_tag_q;
  logic                       fir_input_valid_q;
  tag_t                       fir_input_tag_q;
  fir_t                       fir_input_q;
  logic        [         5:0] shift_amount;
  logic                       fits;

  assign cic_out = {stage_high[2*CicOrder], join_low_q};
  assign shift_amount = 6'(mode_i.cic_shift) + 6'(FirShift);
  assign fits         = (shifted_q[CicWidth-1:FirWidth-1] == '0)
                        || (shifted_q[CicWidth-1:FirWidth-1] == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_valid_q      <= 1'b0;
      shift_valid_q     <= 1'b0;
      fir_input_valid_q <= 1'b0;
    end else begin
      join_valid_q      <= stage_valid[2*CicOrder];
      shift_valid_q     <= join_valid_q;
      fir_input_valid_q <= shift_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    join_tag_q      <= stage_tag[2*CicOrder];
    join_low_q      <= stage_low[2*CicOrder];
    shift_tag_q     <= join_tag_q;
    shifted_q       <= cic_out >>> shift_amount;
    fir_input_tag_q <= shift_tag_q;
    if (fits) begin
      fir_input_q <= shifted_q[FirWidth-1:0];
    end else begin
      fir_input_q <= shifted_q[CicWidth-1] ? {1'b1, {(FirWidth - 1) {1'b0}}}
                                     : {1'b0, {(FirWidth - 1) {1'b1}}};
    end
  end

  // FIR HISTORY
  logic [HistBits-1:0] write_slot_q;
  logic [HistBits-1:0] job_slot_q;
  logic                fir_request_q;
  logic                fir_busy_q;
  logic [   TapBits:0] fir_count_q;
  logic                last_stream;

  assign last_stream = fir_input_valid_q
                       && (fir_input_tag_q[StreamBits-1:0] == StreamBits'(Streams - 1));
  assign fir_start = fir_request_q && !fir_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q  <= '0;
      job_slot_q    <= '0;
      fir_request_q <= 1'b0;
    end else begin
      if (last_stream) begin
        write_slot_q <= write_slot_q + 1'b1;
      end
      if (last_stream && fir_input_tag_q[TagFir]) begin
        fir_request_q <= 1'b1;
        job_slot_q    <= write_slot_q;
      end else if (fir_start) begin
        fir_request_q <= 1'b0;
      end
    end
  end

  // FIR SCHEDULE
  // Each lane owns one channel and runs 32 taps of I, then 32 taps of Q.
  logic [HistBits-1:0] read_slot;
  logic                read_valid_q;
  logic                read_first_q;
  logic                read_last_q;
  logic                read_quadrature_q;
  tap_t                read_tap;
  logic                multiply_valid_q;
  logic                multiply_first_q;
  logic                multiply_last_q;
  logic                multiply_quadrature_q;
  logic                sum_valid_q;
  logic                sum_last_q;
  logic                sum_quadrature_q;
  logic                fir_done_q;
  logic [ TapBits-1:0] tap_index;
  logic                fir_quadrature;

  assign tap_index      = fir_count_q[TapBits-1:0];
  assign fir_quadrature = fir_count_q[TapBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fir_busy_q       <= 1'b0;
      fir_count_q      <= '0;
      read_valid_q     <= 1'b0;
      multiply_valid_q <= 1'b0;
      sum_valid_q      <= 1'b0;
      fir_done_q       <= 1'b0;
    end else begin
      if (fir_start) begin
        fir_busy_q  <= 1'b1;
        fir_count_q <= '0;
      end else if (fir_busy_q) begin
        fir_count_q <= fir_count_q + 1'b1;
        if (fir_count_q == '1) begin
          fir_busy_q <= 1'b0;
        end
      end
      read_valid_q     <= fir_busy_q;
      multiply_valid_q <= read_valid_q;
      sum_valid_q      <= multiply_valid_q;
      fir_done_q       <= sum_valid_q && sum_last_q && sum_quadrature_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_first_q          <= (tap_index == '0);
    read_last_q           <= (tap_index == '1);
    read_quadrature_q     <= fir_quadrature;
    multiply_first_q      <= read_first_q;
    multiply_last_q       <= read_last_q;
    multiply_quadrature_q <= read_quadrature_q;
    sum_last_q            <= multiply_last_q;
    sum_quadrature_q      <= multiply_quadrature_q;
  end

  // The pending request may already hold the next job's slot, so the running job keeps its own.
  logic [HistBits-1:0] run_slot_q;

  always_ff @(posedge clk_i) begin
    if (fir_start) begin
      run_slot_q <= job_slot_q;
    end
  end

  assign read_slot = run_slot_q - HistBits'(tap_index);

  // TAP TABLE
  // The taps are RAM and not cleared by a reset, so the host loads them before capture starts.
  logic tap_write;

  assign tap_write = tbl_wr_i.valid && (tbl_wr_i.table_id == TblDdcFir)
                     && (32'(tbl_wr_i.addr) < Taps);

  eu_ram_1r1w #(
      .Depth(2 * Taps),
      .Width(TapWidth)
  ) u_taps (
      .clk_i  (clk_i),
      .we_i   (tap_write),
      .waddr_i({tbl_wr_i.bank, tbl_wr_i.addr[TapBits-1:0]}),
      .wdata_i(tbl_wr_i.data[TapWidth-1:0]),
      .re_i   (fir_busy_q),
      .raddr_i({mode_i.fir_bank, tap_index}),
      .rdata_o(read_tap)
  );

  // FIR HISTORY RAM
  // The eight lanes share one RAM word, so the I and Q inputs of channels 0 to 6 wait in
  // registers and each word is written with the input of channel 7.
  logic    [    RamAddr-1:0]               ram_waddr;
  logic    [    RamAddr-1:0]               ram_raddr;
  logic                                    ram_write;
  fir_t    [   Channels-1:0]               ram_wdata;
  fir_t    [   Channels-1:0]               history_rdata;
  fir_t    [            1:0][Channels-2:0] held_q;  // by I or Q, then channel
  logic                                    clearing;
  logic    [ StreamBits-1:0]               fir_input_stream;
  logic    [ChannelBits-1:0]               fir_input_channel;
  cplx16_t [   Channels-1:0]               result_q;

  assign clearing = (state_q == DdcClear);
  assign fir_input_stream = fir_input_tag_q[StreamBits-1:0];
  assign fir_input_channel = fir_input_tag_q[StreamBits-1:1];
  assign ram_waddr = clearing ? clear_q : {fir_input_tag_q[0], write_slot_q};
  assign ram_raddr = {fir_quadrature, read_slot};
  assign ram_write = clearing || (fir_input_valid_q && fir_input_channel == '1);
  assign ram_wdata = clearing ? '0 : {fir_input_q, held_q[fir_input_tag_q[0]]};

  always_ff @(posedge clk_i) begin
    if (fir_input_valid_q && fir_input_channel != '1) begin
      held_q[fir_input_tag_q[0]][fir_input_channel] <= fir_input_q;
    end
  end

  eu_ram_1r1w #(
      .Depth(RamDepth),
      .Width(Channels * FirWidth)
  ) u_history (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (fir_busy_q),
      .raddr_i(ram_raddr),
      .rdata_o(history_rdata)
  );

  // FIR LANES
  for (genvar lane = 0; lane < Channels; lane++) begin : g_lane
    logic signed [           35:0] product;
    sum_t                          sum_q;
    sum_t                          sum_round;
    logic signed [SampleWidth-1:0] rounded;

    assign sum_round = sum_q + sum_t'(1 << (OutShift - 1));

    always_comb begin
      if ((sum_round >>> OutShift) > sum_t'(32767)) begin
        rounded = 16'sh7fff;
      end else if ((sum_round >>> OutShift) < -sum_t'(32768)) begin
        rounded = -16'sh8000;
      end else begin
        rounded = SampleWidth'(sum_round >>> OutShift);
      end
    end

    always_ff @(posedge clk_i) begin
      product <= 36'(history_rdata[lane]) * 36'(read_tap);
      if (multiply_valid_q) begin
        sum_q <= multiply_first_q ? sum_t'(product) : sum_q + sum_t'(product);
      end
      if (sum_valid_q && sum_last_q) begin
        if (sum_quadrature_q) begin
          result_q[lane].im <= rounded;
        end else begin
          result_q[lane].re <= rounded;
        end
      end
    end
  end

  // OUTPUT FRAMES
  // Only taken frames reach the FIR, so its output leaves whatever enable_i has done since.
  frame_idx_t index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q    <= '0;
      bb_valid_o <= 1'b0;
    end else begin
      bb_valid_o <= fir_done_q;
      if (bb_valid_o) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  assign bb_frame_o.index  = index_q;
  assign bb_frame_o.sample = result_q;

  // OUTPUTS DUE
  // A taken frame that completes an FIR pair owes one baseband frame, which is counted until the
  // cycle after it leaves, so index_q + due_q is the first index that no taken frame owes.
  localparam int unsigned DueWidth = 2;  // three at most, in the CIC, the FIR and the output

  logic [DueWidth-1:0] due_q;
  logic [DueWidth-1:0] due_next;

  assign due_next = due_q + DueWidth'(accept && fir_frame) - DueWidth'(bb_valid_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q        <= '0;
      next_index_o <= '0;
    end else begin
      due_q        <= due_next;
      next_index_o <= index_q + frame_idx_t'(due_q);
    end
  end

  // CAPTURE STOP
  // Only the first discard after enable_i was high is a stop. Frames discarded before capture was
  // first enabled follow no captured frame, so the reset leaves the stop disarmed.
  logic discard;
  logic skip_armed_q;

  assign discard = pop && !accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_armed_q <= 1'b0;
      skip_o       <= 1'b0;
    end else begin
      skip_o <= discard && skip_armed_q;
      if (enable_i) begin
        skip_armed_q <= 1'b1;
      end else if (discard) begin
        skip_armed_q <= 1'b0;
      end
    end
  end

  // ASSERTIONS
  // Yosys reads no implications, so synthesis skips them.
`ifndef SYNTHESIS
  logic       [StreamBits-1:0] previous_stream_q;  // stream of the last FIR input, all ones if none
  logic                        skipped_q;  // a stop was reported since enable_i was last high
  logic                        discard_q;
  frame_idx_t                  next_index_before_q;

  always_ff @(posedge clk_i) begin
    previous_stream_q <= fir_input_valid_q ? fir_input_stream : '1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skipped_q           <= 1'b0;
      discard_q           <= 1'b0;
      next_index_before_q <= '0;
    end else begin
      discard_q           <= discard;
      next_index_before_q <= next_index_o;
      if (enable_i) begin
        skipped_q <= 1'b0;
      end else if (skip_o) begin
        skipped_q <= 1'b1;
      end
    end
  end

  no_fir_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fir_start |-> !fir_busy_q)
  else $error("eu_ddc FIR job started while busy");
  fir_request_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    last_stream && fir_input_tag_q[TagFir] |-> !fir_request_q)
  else $error("eu_ddc FIR request overrun");
  slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_q <= slot_last)
  else $error("eu_ddc decimation slot past 2R - 1");
  streams_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fir_input_valid_q && fir_input_stream != '0 |-> previous_stream_q == fir_input_stream - 1'b1)
  else $error("eu_ddc FIR input streams out of order");
  outputs_due_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && fir_frame && !bb_valid_o |-> due_q != '1)
  else $error("eu_ddc count of outputs due wrapped");
  output_was_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bb_valid_o |-> due_q != '0)
  else $error("eu_ddc output with no taken frame due");
  next_index_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_index_o >= next_index_before_q)
  else $error("eu_ddc next index decreased");
  output_below_next_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bb_valid_o |-> bb_frame_o.index < next_index_before_q)
  else $error("eu_ddc output at or past the next index of the cycle before");
  skip_after_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_o |-> discard_q)
  else $error("eu_ddc stop without a discarded frame");
  single_skip_per_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_o |-> !skipped_q)
  else $error("eu_ddc second stop while enable_i stayed low");
  history_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fir_busy_q && fir_input_valid_q |-> write_slot_q != read_slot)
  else $error("eu_ddc FIR history written under a read");
`endif

endmodule
