// Transmitter, acoustic plant and ADC models that generate the TDM stimulus at run time.
package eu_tb_sig_pkg;
  `include "eu_reg_map.svh"

  localparam real Pi = 3.14159265358979323846;
  localparam real FsHz = 24.576e6 / 64.0;
  localparam int NumHydrophones = 8;
  localparam int AdcBits = 24;
  localparam int AdcMax = (1 << (AdcBits - 1)) - 1;

  localparam int TablePreamble = 0;
  localparam int TablePostamble = 1;
  localparam int TableMap = 2;

  localparam int MapNull = 0;
  localparam int MapPilot = 1;
  localparam int MapData = 2;

  typedef logic [NumHydrophones-1:0][AdcBits-1:0] adc_frame_t;

  // RANDOM NUMBERS
  class eu_tb_rand;
    longint unsigned state;
    bit              have_spare;
    real             spare;

    function new(input longint unsigned seed);
      state = seed * 64'h9e37_79b9_7f4a_7c15 + 64'hd1b5_4a32_d192_ed03;
      if (state == 0) state = 1;
      have_spare = 1'b0;
      repeat (4) void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    function bit coin();
      return next() >> 63;
    endfunction

    function real normal();
      real radius;
      real angle;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(1.0 - uniform()));
      angle = 2.0 * Pi * uniform();
      spare = radius * $sin(angle);
      have_spare = 1'b1;
      return radius * $cos(angle);
    endfunction
  endclass

  // SIGNAL PROCESSING HELPERS
  class eu_tb_dsp;
    static function real sinc(input real x);
      if (x == 0.0) return 1.0;
      return $sin(Pi * x) / (Pi * x);
    endfunction

    static function real bessel_i0(input real x);
      real term = 1.0;
      real sum = 1.0;
      for (int k = 1; k < 60; k++) begin
        term = term * (x / (2.0 * k)) * (x / (2.0 * k));
        sum += term;
        if (term < 1e-17 * sum) break;
      end
      return sum;
    endfunction

    // Kaiser window at x, for |x| up to half
    static function real kaiser(input real x, input real half, input real beta);
      real ratio = x / half;
      if (ratio * ratio >= 1.0) return (ratio * ratio == 1.0) ? 1.0 / bessel_i0(beta) : 0.0;
      return bessel_i0(beta * $sqrt(1.0 - ratio * ratio)) / bessel_i0(beta);
    endfunction

    // Interpolator by factor with unit passband gain, the Kaiser low-pass of the reference model
    // (24 factor + 1 taps, beta 9). Its zeros fall on multiples of factor, so every factor-th
    // output repeats an input sample to within 1e-5.
    static function void interpolator(input int factor, output real taps[]);
      int  count = 24 * factor + 1;
      real center = (count - 1) / 2.0;
      real sum = 0.0;
      taps = new[count];
      for (int i = 0; i < count; i++) begin
        taps[i] = sinc((i - center) / factor) / factor * kaiser(i - center, center, 9.0);
        sum += taps[i];
      end
      for (int i = 0; i < count; i++) taps[i] = taps[i] / sum * factor;
    endfunction

    // In-place radix-2 FFT, unscaled in both directions
    static function void fft(ref real re[], ref real im[], input bit inverse);
      int  n = re.size();
      int  j = 0;
      real sign = inverse ? 1.0 : -1.0;
      if (n == 0 || (n & (n - 1)) != 0 || im.size() != n) begin
        $fatal(1, "eu_tb_dsp: FFT of %0d and %0d points", n, im.size());
      end
      for (int i = 1; i < n; i++) begin
        int bit_value = n >> 1;
        while (j & bit_value) begin
          j ^= bit_value;
          bit_value >>= 1;
        end
        j |= bit_value;
        if (i < j) begin
          real swap = re[i];
          re[i] = re[j];
          re[j] = swap;
          swap  = im[i];
          im[i] = im[j];
          im[j] = swap;
        end
      end
      for (int span = 2; span <= n; span <<= 1) begin
        int half = span / 2;
        for (int k = 0; k < half; k++) begin
          real wr = $cos(2.0 * Pi * k / span);
          real wi = sign * $sin(2.0 * Pi * k / span);
          for (int base = 0; base < n; base += span) begin
            int  a = base + k;
            int  b = a + half;
            real tr = re[b] * wr - im[b] * wi;
            real ti = re[b] * wi + im[b] * wr;
            re[b] = re[a] - tr;
            im[b] = im[a] - ti;
            re[a] = re[a] + tr;
            im[a] = im[a] + ti;
          end
        end
      end
    endfunction
  endclass

  // MODE AND HOST TABLES
  class eu_tb_mode;
    int unsigned nco_word;
    int cic_ratio;
    int osr;
    int n;
    int lg;
    int cp_mode;
    int nblk;
    int d0;
    int l_nom;
    int pre_len;
    int post_len;
    int modulation;  // 0 BPSK, 1 QPSK, 2 16-QAM, 3 64-QAM
    int pre_bank;
    int post_bank;
    int map_bank;

    int tables[5][2][int];  // table, bank, word index
    int unsigned regs[int];  // last write per register offset

    // decoded tables of the selected banks
    real pre_re[];
    real pre_im[];
    real post_re[];
    real post_im[];
    int map_kind[];
    int map_code[];

    function real fb_hz();
      return FsHz / (2 * cic_ratio);
    endfunction

    function real bw_hz();
      return fb_hz() / osr;
    endfunction

    function real fc_hz();
      return real'(nco_word) / 4294967296.0 * FsHz;
    endfunction

    function int block_fb();
      return osr * (n + lg);
    endfunction

    function int packet_fb();
      return l_nom + post_len;
    endfunction

    function int bits_per_symbol();
      case (modulation)
        0: return 1;
        1: return 2;
        2: return 4;
        default: return 6;
      endcase
    endfunction

    function int data_count();
      int count = 0;
      foreach (map_kind[k]) if (map_kind[k] == MapData) count++;
      return count;
    endfunction

    function int bits_per_block();
      return data_count() * bits_per_symbol();
    endfunction

    function int field(input int unsigned offset, input int lsb, input int width);
      int unsigned word = regs.exists(offset) ? regs[offset] : 0;
      return int'((word >> lsb) & ((64'd1 << width) - 1));
    endfunction

    // Reads the register writes and table words of a host configuration file (the format that
    // eu_tb_env.run_config plays), and decodes the mode they leave in the shadow set.
    function void load_config(input string path);
      int          fd;
      string       line;
      string       op;
      int unsigned offset;
      int unsigned value;
      int          table_id;
      int          bank;
      int          index;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "eu_tb_mode: cannot open %s", path);
      while ($fgets(
          line, fd
      ) > 0) begin
        if ($sscanf(line, "%s", op) != 1) continue;
        if (op == "W" && $sscanf(line, "W %h %h", offset, value) == 2) begin
          regs[offset] = value;
        end else if (op == "T" && $sscanf(
                line, "T %d %d %d %h", table_id, bank, index, value
            ) == 4) begin
          tables[table_id][bank][index] = value;
        end
      end
      $fclose(fd);
      decode();
    endfunction

    function void decode();
      nco_word   = regs.exists(EuRegNcoWord) ? regs[EuRegNcoWord] : 0;
      cic_ratio  = field(EuRegCic, EuCicRatioLsb, EuCicRatioWidth);
      osr        = 1 << field(EuRegBlockFmt, EuBlockFmtOsrLog2Lsb, EuBlockFmtOsrLog2Width);
      n          = 1 << field(EuRegBlockFmt, EuBlockFmtNLog2Lsb, EuBlockFmtNLog2Width);
      cp_mode    = field(EuRegBlockFmt, EuBlockFmtCpModeLsb, EuBlockFmtCpModeWidth);
      map_bank   = field(EuRegBlockFmt, EuBlockFmtMapBankLsb, EuBlockFmtMapBankWidth);
      lg         = field(EuRegGuard, EuGuardLgLsb, EuGuardLgWidth);
      d0         = field(EuRegD0, EuD0OffsetLsb, EuD0OffsetWidth);
      nblk       = field(EuRegNblk, EuNblkCountLsb, EuNblkCountWidth);
      l_nom      = field(EuRegLNom, EuLNomLengthLsb, EuLNomLengthWidth);
      pre_len    = field(EuRegRefLen, EuRefLenPreLsb, EuRefLenPreWidth);
      post_len   = field(EuRegRefLen, EuRefLenPostLsb, EuRefLenPostWidth);
      pre_bank   = field(EuRegDetCtrl, EuDetCtrlPreBankLsb, EuDetCtrlPreBankWidth);
      post_bank  = field(EuRegDetCtrl, EuDetCtrlPostBankLsb, EuDetCtrlPostBankWidth);
      modulation = field(EuRegOutput, EuOutputModulationLsb, EuOutputModulationWidth);
      if (cic_ratio == 0) cic_ratio = 1;

      reference(TablePreamble, pre_bank, pre_len, pre_re, pre_im);
      reference(TablePostamble, post_bank, post_len, post_re, post_im);
      map_kind = new[n];
      map_code = new[n];
      for (int k = 0; k < n; k++) begin
        int word = tables[TableMap][map_bank].exists(k / 8) ? tables[TableMap][map_bank][k/8] : 0;
        int entry = (word >> (4 * (k % 8))) & 4'hf;
        map_kind[k] = entry & 3;
        map_code[k] = entry >> 2;
      end
    endfunction

    function void reference(input int table_id, input int bank, input int length, output real re[],
                            output real im[]);
      re = new[length];
      im = new[length];
      for (int i = 0; i < length; i++) begin
        int word = tables[table_id][bank].exists(i) ? tables[table_id][bank][i] : 0;
        re[i] = real'($signed(word[7:0]));
        im[i] = real'($signed(word[15:8]));
      end
    endfunction
  endclass

  // SAMPLE SOURCE AT THE ADC RATE
  // A source produces a complex envelope at fs, in order, into a ring that the plant reads at
  // fractional positions. Index 0 is transmit time zero, and negative indices read as silence.
  class eu_tb_source;
    localparam int RingBits = 16;
    localparam int RingMask = (1 << RingBits) - 1;

    real    ring_re                                            [];
    real    ring_im                                            [];
    longint filled;  // samples 0 to filled - 1 are in the ring

    function new();
      ring_re = new[1 << RingBits];
      ring_im = new[1 << RingBits];
      filled  = 0;
    endfunction

    virtual function void produce(input longint index, output real re, output real im);
      re = 0.0;
      im = 0.0;
    endfunction

    // Mean power of the envelope while a packet is on the air
    virtual function real active_power();
      return 1.0;
    endfunction

    function void ensure(input longint last);
      real re;
      real im;
      while (filled <= last) begin
        produce(filled, re, im);
        ring_re[filled&RingMask] = re;
        ring_im[filled&RingMask] = im;
        filled++;
      end
    endfunction
  endclass

  // TRANSMITTER
  class eu_tb_tx extends eu_tb_source;
    eu_tb_mode mode;
    eu_tb_rand rng;
    int lead_fb = 400;  // silence before the first packet
    int gap_fb = 96;  // silence between packets
    int packets = 1;  // packets to send, then silence
    bit postamble = 1'b1;
    bit no_postamble[int];  // packets sent without their postamble
    int gap_after[int];  // gap after a packet in place of gap_fb, may be negative
    eu_tb_mode next_mode;  // mode of the packets from next_mode_from on
    int next_mode_from = -1;

    // last packet built
    real packet_re[];
    real packet_im[];
    bit packet_bits[];
    real power;  // mean envelope power of the block section
    int built;

    longint packet_start[$];  // fb index of each packet
    int bits_fd;

    // fb to fs interpolation
    int factor;
    real up_taps[];
    real fb_re[256];
    real fb_im[256];
    longint fb_filled;
    longint next_packet_fb;

    function new(input eu_tb_mode mode, input longint unsigned seed);
      super.new();
      this.mode = mode;
      rng       = new(seed);
      built     = 0;
      bits_fd   = 0;
      power     = 0.0;
      factor    = 2 * mode.cic_ratio;
      eu_tb_dsp::interpolator(factor, up_taps);
      fb_filled = 0;
      next_packet_fb = 0;
    endfunction

    // Each packet's bits go to this file as one line of 0 and 1, block by block, b0 first.
    function void write_bits_to(input string path);
      bits_fd = $fopen(path, "w");
      if (bits_fd == 0) $fatal(1, "eu_tb_tx: cannot open %s", path);
    endfunction

    function void close();
      if (bits_fd != 0) $fclose(bits_fd);
      bits_fd = 0;
    endfunction

    // CONSTELLATION
    // Level of a Gray-coded axis from its bits read b0 first
    static function real axis_level(input int pattern, input int width);
      int index = pattern;
      int shift = pattern >> 1;
      while (shift != 0) begin
        index ^= shift;
        shift >>= 1;
      end
      return real'(2 * index - ((1 << width) - 1));
    endfunction

    static function void map_symbol(input int modulation, input int word, output real re,
                                    output real im);
      case (modulation)
        0: begin
          re = word ? 1.0 : -1.0;
          im = 0.0;
        end
        1: begin
          re = axis_level(word >> 1, 1) / $sqrt(2.0);
          im = axis_level(word & 1, 1) / $sqrt(2.0);
        end
        2: begin
          re = axis_level(word >> 2, 2) / $sqrt(10.0);
          im = axis_level(word & 3, 2) / $sqrt(10.0);
        end
        default: begin
          re = axis_level(word >> 3, 3) / $sqrt(42.0);
          im = axis_level(word & 7, 3) / $sqrt(42.0);
        end
      endcase
    endfunction

    // PACKET
    // Fills packet_re/im at fb with bits drawn from the seed
    function void build_packet();
      int n = mode.n;
      int lg = mode.lg;
      int width = mode.bits_per_symbol();
      int block_len = n + lg;
      int section_len = mode.nblk * block_len;
      int bit_index = 0;
      real body_re[];
      real body_im[];
      real section_re[];
      real section_im[];
      real up_re[];
      real up_im[];
      real energy = 0.0;

      packet_bits = new[mode.nblk * mode.bits_per_block()];
      foreach (packet_bits[i]) packet_bits[i] = rng.coin();

      // blocks at B
      section_re = new[section_len];
      section_im = new[section_len];
      body_re = new[n];
      body_im = new[n];
      for (int blk = 0; blk < mode.nblk; blk++) begin
        for (int k = 0; k < n; k++) begin
          real re = 0.0;
          real im = 0.0;
          if (mode.map_kind[k] == MapData) begin
            int word = 0;
            for (int b = 0; b < width; b++) word = (word << 1) | packet_bits[bit_index++];
            map_symbol(mode.modulation, word, re, im);
          end else if (mode.map_kind[k] == MapPilot) begin
            re = ((mode.map_code[k] & 1) ? 1.0 : -1.0) / $sqrt(2.0);
            im = ((mode.map_code[k] & 2) ? 1.0 : -1.0) / $sqrt(2.0);
          end
          body_re[k] = re;
          body_im[k] = im;
        end
        eu_tb_dsp::fft(body_re, body_im, 1'b1);
        for (int m = 0; m < block_len; m++) begin
          int  source = mode.cp_mode ? (m < lg ? n - lg + m : m - lg) : m;
          bit  quiet = !mode.cp_mode && m >= n;
          real re = quiet ? 0.0 : body_re[source] / $sqrt(real'(n));
          real im = quiet ? 0.0 : body_im[source] / $sqrt(real'(n));
          section_re[blk*block_len+m] = re;
          section_im[blk*block_len+m] = im;
        end
      end

      // B to fb
      upsample(section_re, section_im, mode.osr, up_re, up_im);
      foreach (up_re[i]) energy += up_re[i] * up_re[i] + up_im[i] * up_im[i];
      power = energy / up_re.size();
      if (!mode.cp_mode) power = power * block_len / n;

      // packet at fb
      packet_re = new[mode.packet_fb()];
      packet_im = new[mode.packet_fb()];
      foreach (packet_re[i]) begin
        packet_re[i] = 0.0;
        packet_im[i] = 0.0;
      end
      place_reference(mode.pre_re, mode.pre_im, 0);
      foreach (up_re[i]) begin
        packet_re[mode.d0+i] = up_re[i];
        packet_im[mode.d0+i] = up_im[i];
      end
      if (postamble && !no_postamble.exists(built)) begin
        place_reference(mode.post_re, mode.post_im, mode.l_nom);
      end

      if (bits_fd != 0) begin
        string text = "";
        foreach (packet_bits[i]) text = {text, packet_bits[i] ? "1" : "0"};
        $fdisplay(bits_fd, "%s", text);
      end
      built++;
    endfunction

    function void place_reference(input real re[], input real im[], input int start);
      real energy = 0.0;
      real scale;
      foreach (re[i]) energy += re[i] * re[i] + im[i] * im[i];
      scale = $sqrt(power / (energy / re.size()));
      foreach (re[i]) begin
        packet_re[start+i] = re[i] * scale;
        packet_im[start+i] = im[i] * scale;
      end
    endfunction

    // Zero-stuffed input through the interpolator, centred, as long as factor times the input
    function void upsample(input real in_re[], input real in_im[], input int up,
                           output real out_re[], output real out_im[]);
      real taps [];
      int  half;
      eu_tb_dsp::interpolator(up, taps);
      half   = (taps.size() - 1) / 2;
      out_re = new[in_re.size() * up];
      out_im = new[in_re.size() * up];
      foreach (out_re[m]) begin
        real re = 0.0;
        real im = 0.0;
        int  first = (m - half + up - 1) / up;
        if (m - half < 0) first = 0;
        for (int i = first; i <= (m + half) / up && i < in_re.size(); i++) begin
          real tap = taps[m+half-i*up];
          re += tap * in_re[i];
          im += tap * in_im[i];
        end
        out_re[m] = re;
        out_im[m] = im;
      end
    endfunction

    function void write_baseband(input string path);
      int fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "eu_tb_tx: cannot open %s", path);
      foreach (packet_re[i]) $fdisplay(fd, "%.17g %.17g", packet_re[i], packet_im[i]);
      $fclose(fd);
    endfunction

    // STREAM
    // One fb sample of the stream: the lead, then each packet followed by its gap
    function void stream_fb(input longint index, output real re, output real im);
      longint offset;
      longint due = (built == 0) ? longint'(lead_fb) : next_packet_fb;
      if (built < packets && index == due) begin
        if (next_mode_from >= 0 && built == next_mode_from) mode = next_mode;
        build_packet();
        packet_start.push_back(index);
        // A negative gap starts the next packet inside this one's slot and cuts what is left
        // of it, so it suits a packet sent without its postamble.
        next_packet_fb = index + mode.packet_fb() +
            (gap_after.exists(built - 1) ? gap_after[built-1] : gap_fb);
      end
      re = 0.0;
      im = 0.0;
      if (built == 0) return;
      offset = index - packet_start[built-1];
      if (offset >= 0 && offset < mode.packet_fb()) begin
        re = packet_re[offset];
        im = packet_im[offset];
      end
    endfunction

    virtual function void produce(input longint index, output real re, output real im);
      int     half = (up_taps.size() - 1) / 2;
      longint first = (index - half + factor - 1) / factor;
      longint last = (index + half) / factor;
      if (index - half < 0) first = 0;
      while (fb_filled <= last) begin
        stream_fb(fb_filled, fb_re[fb_filled%256], fb_im[fb_filled%256]);
        fb_filled++;
      end
      re = 0.0;
      im = 0.0;
      for (longint i = first; i <= last; i++) begin
        real tap = up_taps[index+half-i*factor];
        re += tap * fb_re[i%256];
        im += tap * fb_im[i%256];
      end
    endfunction

    virtual function real active_power();
      if (built == 0) begin
        // The level is set from the first packet, so build it ahead of its slot and put the
        // generator back, which leaves the bits of the real packet unchanged.
        longint unsigned state = rng.state;
        bit have_spare = rng.have_spare;
        real spare = rng.spare;
        int fd = bits_fd;
        bits_fd = 0;
        build_packet();
        built = 0;
        rng.state = state;
        rng.have_spare = have_spare;
        rng.spare = spare;
        bits_fd = fd;
      end
      return power;
    endfunction

    // Transmit time of the first sample of packet k, in fs samples
    function longint packet_start_fs(input int k);
      return packet_start[k] * factor;
    endfunction
  endclass

  // SURFACE-SCATTER FADING
  // Sum of sinusoids with Doppler shifts spread * cos(angle) and random angles and phases, unit
  // mean power. The plant turns the phasors every 16 frames and holds the gain in between, a step
  // of 42 us, far shorter than the coherence time of any spread up to a few hundred hertz.
  class eu_tb_fader;
    localparam int Terms = 16;

    real depth;  // power fraction of the scattered part
    real phase_re[Terms];
    real phase_im[Terms];
    real step_re[Terms];
    real step_im[Terms];
    int steps;

    function new(input eu_tb_rand rng, input real spread_hz, input real depth,
                 input real step_seconds);
      this.depth = depth;
      steps = 0;
      for (int k = 0; k < Terms; k++) begin
        real angle = 2.0 * Pi * rng.uniform();
        real phase = 2.0 * Pi * rng.uniform();
        real turn = 2.0 * Pi * spread_hz * $cos(angle) * step_seconds;
        phase_re[k] = $cos(phase);
        phase_im[k] = $sin(phase);
        step_re[k]  = $cos(turn);
        step_im[k]  = $sin(turn);
      end
    endfunction

    function void value(output real re, output real im);
      real sum_re = 0.0;
      real sum_im = 0.0;
      if (depth <= 0.0) begin
        re = 1.0;
        im = 0.0;
        return;
      end
      for (int k = 0; k < Terms; k++) begin
        sum_re += phase_re[k];
        sum_im += phase_im[k];
      end
      re = $sqrt(1.0 - depth) + $sqrt(depth / Terms) * sum_re;
      im = $sqrt(depth / Terms) * sum_im;
    endfunction

    function void advance();
      for (int k = 0; k < Terms; k++) begin
        real re = phase_re[k] * step_re[k] - phase_im[k] * step_im[k];
        real im = phase_re[k] * step_im[k] + phase_im[k] * step_re[k];
        phase_re[k] = re;
        phase_im[k] = im;
      end
      // Renormalize now and then, so that rounding does not grow the phasors.
      if (++steps % 4096 == 0) begin
        for (int k = 0; k < Terms; k++) begin
          real length = $sqrt(phase_re[k] * phase_re[k] + phase_im[k] * phase_im[k]);
          phase_re[k] /= length;
          phase_im[k] /= length;
        end
      end
    endfunction
  endclass

  // AMBIENT NOISE
  // White Gaussian noise through first-order pole-zero sections with poles a third of a decade
  // apart from 500 Hz to 100 kHz. For -17 dB per decade the fitted slope over 1 kHz to 100 kHz is
  // -16.7 dB per decade with 0.4 dB of ripple, and the spectrum flattens below about 500 Hz.
  class eu_tb_noise;
    real b0   [$];
    real b1   [$];
    real a1   [$];
    real state[NumHydrophones][16];

    function new(input real slope_db_per_decade);
      real zero_offset = -slope_db_per_decade / 20.0 / 3.0;  // decades from pole to zero
      real warp = 2.0 * FsHz;
      for (int i = 0; i < 16; i++) begin
        real pole_hz = 500.0 * 10.0 ** (i / 3.0);
        real zero_hz = pole_hz * 10.0 ** zero_offset;
        real pole;
        real zero;
        if (pole_hz >= 100e3) break;
        if (zero_hz > 0.499 * FsHz) zero_hz = 0.499 * FsHz;
        pole = warp * $tan(Pi * pole_hz / FsHz);
        zero = warp * $tan(Pi * zero_hz / FsHz);
        b0.push_back((warp + zero) / (warp + pole));
        b1.push_back((zero - warp) / (warp + pole));
        a1.push_back((pole - warp) / (warp + pole));
      end
      foreach (state[h, s]) state[h][s] = 0.0;
    endfunction

    function real gain_squared(input real freq_hz);
      real w = 2.0 * Pi * freq_hz / FsHz;
      real total = 1.0;
      foreach (b0[s]) begin
        real num_re = b0[s] + b1[s] * $cos(w);
        real num_im = -b1[s] * $sin(w);
        real den_re = 1.0 + a1[s] * $cos(w);
        real den_im = -a1[s] * $sin(w);
        total *= (num_re * num_re + num_im * num_im) / (den_re * den_re + den_im * den_im);
      end
      return total;
    endfunction

    // Power of the shaped noise inside fc +- B/2 for unit white variance
    function real band_power(input real fc_hz, input real bw_hz);
      real sum = 0.0;
      for (int i = 0; i < 256; i++)
      sum += gain_squared(fc_hz - bw_hz / 2 + (i + 0.5) * bw_hz / 256);
      return 2.0 * bw_hz / FsHz * sum / 256;
    endfunction

    function real shape(input int hydrophone, input real white);
      real x = white;
      foreach (b0[s]) begin
        // transposed direct form II, one state per section
        real y = b0[s] * x + state[hydrophone][s];
        state[hydrophone][s] = b1[s] * x - a1[s] * y;
        x = y;
      end
      return x;
    endfunction
  endclass

  // ACOUSTIC PLANT
  class eu_tb_plant;
    localparam int Taps = 16;
    localparam int Phases = 1024;
    localparam int FadeStride = 16;  // frames per fading update

    eu_tb_source source;
    eu_tb_rand rng;
    real fc_hz;
    real bw_hz;

    // paths
    real delay_s[$];
    real gain_re[$];
    real gain_im[$];
    real scale[$];
    real fade_hz[$];
    real fade_depth[$];

    // gain envelopes, by path: g0 before t0, g1 after t1, linear in between (receive time)
    real ramp_t0[int];
    real ramp_t1[int];
    real ramp_g0[int];
    real ramp_g1[int];

    // hydrophones
    real offset_s[NumHydrophones];  // extra delay along the array
    real snr_db[NumHydrophones];
    real level[NumHydrophones];  // 1 normal, 0 dead, above 1 overdriven
    real slope_db = -17.0;
    bit noise_on = 1'b1;

    real kernel[Phases+1][Taps];
    eu_tb_fader faders[NumHydrophones][$];
    eu_tb_noise noise;
    real noise_scale[NumHydrophones];
    real fade_re[NumHydrophones][$];
    real fade_im[NumHydrophones][$];
    real signal_power;  // nominal passband power at a hydrophone
    longint frame;

    function new(input eu_tb_source source, input real fc_hz, input real bw_hz,
                 input longint unsigned seed);
      this.source = source;
      this.fc_hz  = fc_hz;
      this.bw_hz  = bw_hz;
      rng         = new(seed);
      for (int h = 0; h < NumHydrophones; h++) begin
        offset_s[h] = h * 0.2e-6;
        snr_db[h]   = 20.0;
        level[h]    = 1.0;
      end
      frame = 0;
    endfunction

    function void add_path(input real delay_s, input real gain, input real phase_rad,
                           input real scale, input real fade_hz = 0.0, input real fade_depth = 0.0);
      this.delay_s.push_back(delay_s);
      gain_re.push_back(gain * $cos(phase_rad));
      gain_im.push_back(gain * $sin(phase_rad));
      this.scale.push_back(scale);
      this.fade_hz.push_back(fade_hz);
      this.fade_depth.push_back(fade_depth);
    endfunction

    function void set_ramp(input int path, input real t0_s, input real t1_s, input real g0,
                           input real g1);
      ramp_t0[path] = t0_s;
      ramp_t1[path] = t1_s;
      ramp_g0[path] = g0;
      ramp_g1[path] = g1;
    endfunction

    function real ramp_gain(input int path, input real t_s);
      if (!ramp_t0.exists(path)) return 1.0;
      if (t_s <= ramp_t0[path]) return ramp_g0[path];
      if (t_s >= ramp_t1[path]) return ramp_g1[path];
      return ramp_g0[path] + (ramp_g1[path] - ramp_g0[path]) * (t_s - ramp_t0[path]) /
          (ramp_t1[path] - ramp_t0[path]);
    endfunction

    // Call once after the paths and hydrophones are set.
    function void start();
      real path_power = 0.0;
      for (int p = 0; p <= Phases; p++) begin
        real frac = real'(p) / Phases;
        real sum = 0.0;
        for (int t = 0; t < Taps; t++) begin
          real distance = frac - (t - Taps / 2 + 1);
          kernel[p][t] = eu_tb_dsp::sinc(distance) * eu_tb_dsp::kaiser(distance, Taps / 2, 8.0);
          sum += kernel[p][t];
        end
        for (int t = 0; t < Taps; t++) kernel[p][t] /= sum;
      end
      foreach (gain_re[p]) path_power += gain_re[p] * gain_re[p] + gain_im[p] * gain_im[p];
      signal_power = 0.5 * source.active_power() * path_power;

      noise = new(slope_db);
      for (int h = 0; h < NumHydrophones; h++) begin
        faders[h].delete();
        fade_re[h].delete();
        fade_im[h].delete();
        foreach (delay_s[p]) begin
          eu_tb_fader fader = new(rng, fade_hz[p], fade_depth[p], FadeStride / FsHz);
          real re;
          real im;
          faders[h].push_back(fader);
          fader.value(re, im);
          fade_re[h].push_back(re);
          fade_im[h].push_back(im);
        end
        noise_scale[h] =
            $sqrt(signal_power * 10.0 ** (-snr_db[h] / 10.0) / noise.band_power(fc_hz, bw_hz));
      end
    endfunction

    // Band-limited read of the source at a fractional fs position
    function void read_at(input real position, output real re, output real im);
      longint base = longint'($floor(position));
      real    phase = (position - base) * Phases;
      int     index = int'($floor(phase));
      real    weight = phase - index;
      re = 0.0;
      im = 0.0;
      if (base + Taps / 2 < 0) return;
      source.ensure(base + Taps / 2);
      if (base - Taps / 2 + 1 <= source.filled - (1 << eu_tb_source::RingBits)) begin
        $fatal(1, "eu_tb_plant: position %0d has left the source ring, paths too far apart", base);
      end
      for (int t = 0; t < Taps; t++) begin
        longint sample = base + t - Taps / 2 + 1;
        real    tap = kernel[index][t] + weight * (kernel[index+1][t] - kernel[index][t]);
        if (sample < 0) continue;
        re += tap * source.ring_re[sample&eu_tb_source::RingMask];
        im += tap * source.ring_im[sample&eu_tb_source::RingMask];
      end
    endfunction

    // Pressure at every hydrophone for the next ADC frame
    function void step(output real pressure[NumHydrophones]);
      real fc_norm = fc_hz / FsHz;
      for (int h = 0; h < NumHydrophones; h++) begin
        real sum = 0.0;
        if (frame % FadeStride == 0 && frame != 0) begin
          foreach (faders[h][p]) begin
            real re;
            real im;
            faders[h][p].advance();
            faders[h][p].value(re, im);
            fade_re[h][p] = re;
            fade_im[h][p] = im;
          end
        end
        foreach (delay_s[p]) begin
          real position = (frame - (delay_s[p] + offset_s[h]) * FsHz) / (1.0 + scale[p]);
          real cycles = fc_norm * position;
          real angle = 2.0 * Pi * (cycles - $floor(cycles));
          real g_re = gain_re[p] * fade_re[h][p] - gain_im[p] * fade_im[h][p];
          real g_im = gain_re[p] * fade_im[h][p] + gain_im[p] * fade_re[h][p];
          real envelope = ramp_gain(p, frame / FsHz);
          real s_re;
          real s_im;
          real y_re;
          real y_im;
          read_at(position, s_re, s_im);
          y_re = envelope * (g_re * s_re - g_im * s_im);
          y_im = envelope * (g_re * s_im + g_im * s_re);
          sum += y_re * $cos(angle) - y_im * $sin(angle);
        end
        if (noise_on) sum += noise_scale[h] * noise.shape(h, rng.normal());
        pressure[h] = sum * level[h];
      end
      frame++;
    endfunction
  endclass

  // ADC FRAMES TO THE TDM DRIVER
  class eu_tb_frame_link;
    mailbox #(adc_frame_t) frames;
    bit                    closed;
    longint                planned;  // frames the producer will send in all

    function new(input int depth = 64);
      frames  = new(depth);
      closed  = 1'b0;
      planned = 0;
    endfunction
  endclass

  class eu_tb_adc;
    eu_tb_plant      plant;
    eu_tb_frame_link link;
    real             level_dbfs                                          = -30.0;
    real             gain;  // counts per unit pressure
    longint          frames_made;
    longint unsigned clipped                           [NumHydrophones];
    int              hex_fd;

    function new(input eu_tb_plant plant, input eu_tb_frame_link link = null);
      this.plant  = plant;
      this.link   = link;
      hex_fd      = 0;
      frames_made = 0;
      foreach (clipped[h]) clipped[h] = 0;
    endfunction

    // Frames also go to this file in the format of the stimulus scripts (adc.hex).
    function void write_hex_to(input string path);
      hex_fd = $fopen(path, "w");
      if (hex_fd == 0) $fatal(1, "eu_tb_adc: cannot open %s", path);
    endfunction

    function void start();
      plant.start();
      gain = AdcMax * 10.0 ** (level_dbfs / 20.0) / $sqrt(plant.signal_power);
    endfunction

    function adc_frame_t next_frame();
      real        pressure[NumHydrophones];
      adc_frame_t frame;
      plant.step(pressure);
      for (int h = 0; h < NumHydrophones; h++) begin
        real value = pressure[h] * gain;
        longint code;
        if (value >= AdcMax) begin
          code = AdcMax;
          clipped[h]++;
        end else if (value <= -AdcMax - 1) begin
          code = -AdcMax - 1;
          clipped[h]++;
        end else begin
          code = longint'($floor(value + 0.5));
        end
        frame[h] = code[AdcBits-1:0];
      end
      if (hex_fd != 0) begin
        $fdisplay(hex_fd, "%06h %06h %06h %06h %06h %06h %06h %06h", frame[0], frame[1], frame[2],
                  frame[3], frame[4], frame[5], frame[6], frame[7]);
      end
      frames_made++;
      return frame;
    endfunction

    // Pushes count frames into the link, blocking while the driver's queue is full.
    task run(input longint count);
      if (link == null) $fatal(1, "eu_tb_adc: no link to a driver");
      link.planned = count;
      for (longint i = 0; i < count; i++) link.frames.put(next_frame());
      link.closed = 1'b1;
      if (hex_fd != 0) $fclose(hex_fd);
      hex_fd = 0;
    endtask
  endclass

endpackage
