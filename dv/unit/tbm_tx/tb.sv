// Transmitter packets demodulated against the host tables and compared with the model.
module tb;
  import eu_tb_sig_pkg::*;
  `include "eu_reg_map.svh"

  // The interpolator is normalized to unit DC gain, which leaves its centre tap about 1e-5 away
  // from the exact pass-through value.
  localparam real SymbolTolerance = 1e-4;

  // axis levels indexed by the axis bits, b0 first
  localparam int Level16[4] = '{-3, -1, 3, 1};
  localparam int Level64[8] = '{-7, -5, -1, -3, 7, 5, 1, 3};

  int failures = 0;

  function automatic void expected_symbol(input int modulation, input bit bits[], input int first,
                                          output real re, output real im);
    case (modulation)
      0: begin
        re = bits[first] ? 1.0 : -1.0;
        im = 0.0;
      end
      1: begin
        re = (bits[first] ? 1.0 : -1.0) / $sqrt(2.0);
        im = (bits[first+1] ? 1.0 : -1.0) / $sqrt(2.0);
      end
      2: begin
        re = Level16[{bits[first], bits[first+1]}] / $sqrt(10.0);
        im = Level16[{bits[first+2], bits[first+3]}] / $sqrt(10.0);
      end
      default: begin
        re = Level64[{bits[first], bits[first+1], bits[first+2]}] / $sqrt(42.0);
        im = Level64[{bits[first+3], bits[first+4], bits[first+5]}] / $sqrt(42.0);
      end
    endcase
  endfunction

  task automatic check_mode(input int index);
    eu_tb_mode mode = new();
    eu_tb_tx tx;
    int n;
    int k0;
    int dp;
    int pilots;
    int bit_index = 0;
    int errors = 0;
    real worst = 0.0;
    real guard_worst = 0.0;
    real ref_error = 0.0;
    real scale;

    mode.load_config($sformatf("config_%0d.txt", index));
    tx = new(mode, 100 + index);
    tx.write_bits_to($sformatf("bits_%0d.txt", index));
    tx.build_packet();
    tx.close();
    tx.write_baseband($sformatf("baseband_%0d.txt", index));
    n  = mode.n;
    k0 = mode.field(EuRegPilot, EuPilotK0Lsb, EuPilotK0Width);
    if (k0 >= 1 << (EuPilotK0Width - 1)) k0 -= 1 << EuPilotK0Width;
    dp = 1 << mode.field(EuRegPilot, EuPilotDpLog2Lsb, EuPilotDpLog2Width);
    pilots = mode.field(EuRegPilotCount, EuPilotCountCountLsb, EuPilotCountCountWidth);

    // blocks, taken at every OSR-th fb sample where the interpolator passes the input through
    for (int blk = 0; blk < mode.nblk; blk++) begin
      int start = mode.d0 + blk * mode.block_fb();
      real x_re[] = new[n];
      real x_im[] = new[n];
      for (int m = 0; m < n; m++) begin
        int at = start + mode.osr * (m + (mode.cp_mode ? mode.lg : 0));
        x_re[m] = tx.packet_re[at];
        x_im[m] = tx.packet_im[at];
      end
      if (!mode.cp_mode) begin
        for (int m = n; m < n + mode.lg; m++) begin
          int  at = start + mode.osr * m;
          real size = $sqrt(tx.packet_re[at] ** 2 + tx.packet_im[at] ** 2);
          if (size > guard_worst) guard_worst = size;
        end
      end
      for (int k = 0; k < n; k++) begin
        real y_re = 0.0;
        real y_im = 0.0;
        real want_re = 0.0;
        real want_im = 0.0;
        int  signed_k = (k >= n / 2) ? k - n : k;
        int  comb = signed_k - k0;
        bit  on_comb = (comb >= 0) && (comb % dp == 0) && (comb / dp < pilots);
        real error;
        for (int m = 0; m < n; m++) begin
          real angle = -2.0 * Pi * real'((longint'(k) * m) % n) / n;
          y_re += x_re[m] * $cos(angle) - x_im[m] * $sin(angle);
          y_im += x_re[m] * $sin(angle) + x_im[m] * $cos(angle);
        end
        y_re /= $sqrt(real'(n));
        y_im /= $sqrt(real'(n));
        if (mode.map_kind[k] == MapPilot) begin
          if (!on_comb) begin
            $display("mode %0d: pilot at bin %0d is off the comb", index, k);
            errors++;
          end
          want_re = ((mode.map_code[k] & 1) ? 1.0 : -1.0) / $sqrt(2.0);
          want_im = ((mode.map_code[k] & 2) ? 1.0 : -1.0) / $sqrt(2.0);
        end else if (on_comb) begin
          $display("mode %0d: comb bin %0d carries no pilot", index, k);
          errors++;
        end else if (mode.map_kind[k] == MapData) begin
          expected_symbol(mode.modulation, tx.packet_bits, bit_index, want_re, want_im);
          bit_index += mode.bits_per_symbol();
        end
        error = $sqrt((y_re - want_re) ** 2 + (y_im - want_im) ** 2);
        if (error > worst) worst = error;
      end
    end

    // references, scaled to the power of the block section
    scale = $sqrt(tx.power);
    for (int i = 0; i < mode.pre_len; i++) begin
      real ref_energy = 0.0;
      foreach (mode.pre_re[j]) ref_energy += mode.pre_re[j] ** 2 + mode.pre_im[j] ** 2;
      ref_error += (tx.packet_re[i] - mode.pre_re[i] * scale / $sqrt(
          ref_energy / mode.pre_len
      )) ** 2;
    end

    $display("mode %0d: N %0d, OSR %0d, %s, modulation %0d, %0d bits, worst symbol error %.2e,",
             index, n, mode.osr, mode.cp_mode ? "CP" : "ZP", mode.modulation, bit_index, worst);
    $display("  largest ZP guard sample %.2e, preamble error %.2e", guard_worst, $sqrt(ref_error));
    if (bit_index != tx.packet_bits.size()) begin
      $display("mode %0d: %0d bits mapped, %0d drawn", index, bit_index, tx.packet_bits.size());
      errors++;
    end
    if (worst > SymbolTolerance || guard_worst > 1e-9) errors++;
    if ($sqrt(ref_error) > 1e-9) errors++;
    failures += errors;
  endtask

  initial begin
    int fd;
    int count;
    fd = $fopen("mode_count.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d", count) != 1) $fatal(1, "tb: mode_count.txt missing");
    $fclose(fd);
    for (int i = 0; i < count; i++) check_mode(i);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED, %0d checks out of range", failures);
    $finish;
  end
endmodule
