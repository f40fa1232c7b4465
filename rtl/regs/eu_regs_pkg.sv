// Address map, reset values and word packing of the mode set of the register block.
package eu_regs_pkg;

  import eu_pkg::*;

  // ADDRESS MAP
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegCommit = 12'h010;
  localparam logic [11:0] RegCommitStatus = 12'h014;
  localparam logic [11:0] RegIrqStatus = 12'h018;
  localparam logic [11:0] RegIrqEnable = 12'h01C;
  localparam logic [11:0] RegIrqPending = 12'h020;
  localparam logic [11:0] RegHealth = 12'h024;
  localparam logic [11:0] RegCaptureGaps = 12'h028;
  localparam logic [11:0] RegCommitPtrLo = 12'h02C;
  localparam logic [11:0] RegCommitPtrHi = 12'h030;
  localparam logic [11:0] RegJobStatus = 12'h034;
  localparam logic [11:0] RegJobRatioLo = 12'h038;
  localparam logic [11:0] RegJobRatioHi = 12'h03C;
  localparam logic [11:0] RegDescBaseLo = 12'h040;
  localparam logic [11:0] RegDescBaseHi = 12'h044;
  localparam logic [11:0] RegDescCount = 12'h048;
  localparam logic [11:0] RegDescHead = 12'h04C;
  localparam logic [11:0] RegDescTail = 12'h050;
  localparam logic [11:0] RegRefineNoPeak = 12'h054;
  localparam logic [11:0] RegDropFrames = 12'h058;
  localparam logic [11:0] RegDropPackets = 12'h05C;
  localparam logic [11:0] RegTblSel = 12'h060;
  localparam logic [11:0] RegTblData = 12'h064;

  // The shadow set starts at 0x100 and its active copy at 0x300, one word per register.
  localparam logic [3:0] PageShadow = 4'h1;
  localparam logic [3:0] PageActive = 4'h3;
  localparam int unsigned NumModeWords = 27;
  localparam int unsigned ModePilotCountWord = 16;

  localparam logic [31:0] IdValue = 32'h4555_5258;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // COMMIT_STATUS results
  localparam logic [2:0] CommitNone = 3'd0;
  localparam logic [2:0] CommitBusy = 3'd1;
  localparam logic [2:0] CommitPending = 3'd2;
  localparam logic [2:0] CommitApplied = 3'd3;
  localparam logic [2:0] CommitRefused = 3'd4;

  localparam eu_mode_t ModeReset = '{
      nco_word: 32'h4000_0000,
      cic_ratio: 7'd1,
      cic_shift: 5'd0,
      fir_bank: 1'b0,
      clip_level: 24'h7F_0000,
      clip_limit: 16'd16,
      dead_floor: 32'd256,
      health_log2: 5'd12,
      det_mask: 8'hFF,
      pre_len: 13'd1024,
      post_len: 13'd1024,
      pre_bank: 1'b0,
      post_bank: 1'b0,
      det_theta: 16'h2000,
      det_hold: 12'd64,
      l_nom: 24'd12288,
      post_margin: 16'd256,
      osr_log2: 2'd1,
      n_log2: 4'd10,
      cp_mode: 1'b0,
      lg: 13'd128,
      lpc: 13'd32,
      d0: 24'd2048,
      nblk: 16'd4,
      map_bank: 1'b0,
      pilot_k0: -13'sd256,
      pilot_dp_log2: 4'd2,
      pilot_count: 12'd128,
      s_max: 6'd16,
      omp_o_log2: 2'd1,
      omp_eta: 16'h0100,
      cfo_start: -16'sd512,
      cfo_step: 16'd128,
      cfo_count: 6'd9,
      cfo_refine: 4'd8,
      rs_taps: 7'd32,
      rs_bank: 1'b0,
      sweep_delay: 32'sd0,
      refine_enable: 1'b0,
      refine_win: 12'd64,
      modulation: ModQpsk,
      llr_gain: 16'h0100,
      hydro_mask: 8'hFF,
      job_watchdog: 32'd0,
      cir_enable: 1'b0,
      stats_enable: 1'b0,
      snap_enable: 1'b0,
      ring_base: '0,
      ring_log2: 5'd16
  };

  // MODE WORD PACKING
  function automatic logic [31:0] mode_read(input eu_mode_t mode, input logic [5:0] index);
    logic [31:0] word;
    word = '0;
    case (index)
      6'd0:    word = mode.nco_word;
      6'd1: begin
        word[6:0]   = mode.cic_ratio;
        word[12:8]  = mode.cic_shift;
        word[16]    = mode.fir_bank;
        word[28:24] = mode.health_log2;
      end
      6'd2:    word[23:0] = mode.clip_level;
      6'd3:    word[15:0] = mode.clip_limit;
      6'd4:    word = mode.dead_floor;
      6'd5: begin
        word[7:0]   = mode.det_mask;
        word[8]     = mode.pre_bank;
        word[9]     = mode.post_bank;
        word[27:16] = mode.det_hold;
      end
      6'd6: begin
        word[12:0]  = mode.pre_len;
        word[28:16] = mode.post_len;
      end
      6'd7:    word[15:0] = mode.det_theta;
      6'd8:    word[23:0] = mode.l_nom;
      6'd9:    word[15:0] = mode.post_margin;
      6'd10:   word = $unsigned(mode.sweep_delay);
      6'd11: begin
        word[1:0] = mode.osr_log2;
        word[7:4] = mode.n_log2;
        word[8]   = mode.cp_mode;
        word[9]   = mode.map_bank;
      end
      6'd12: begin
        word[12:0]  = mode.lg;
        word[28:16] = mode.lpc;
      end
      6'd13:   word[23:0] = mode.d0;
      6'd14:   word[15:0] = mode.nblk;
      6'd15: begin
        word[12:0]  = mode.pilot_k0;
        word[19:16] = mode.pilot_dp_log2;
      end
      6'd16:   word[11:0] = mode.pilot_count;
      6'd17: begin
        word[5:0]   = mode.s_max;
        word[9:8]   = mode.omp_o_log2;
        word[31:16] = mode.omp_eta;
      end
      6'd18: begin
        word[15:0]  = $unsigned(mode.cfo_start);
        word[31:16] = mode.cfo_step;
      end
      6'd19: begin
        word[5:0]  = mode.cfo_count;
        word[11:8] = mode.cfo_refine;
      end
      6'd20: begin
        word[6:0] = mode.rs_taps;
        word[8]   = mode.rs_bank;
      end
      6'd21: begin
        word[1:0]   = mode.modulation;
        word[4]     = mode.cir_enable;
        word[5]     = mode.stats_enable;
        word[6]     = mode.snap_enable;
        word[15:8]  = mode.hydro_mask;
        word[31:16] = mode.llr_gain;
      end
      6'd22:   word = mode.job_watchdog;
      6'd23:   word = mode.ring_base[31:0];
      6'd24:   word[7:0] = mode.ring_base[39:32];
      6'd25:   word[4:0] = mode.ring_log2;
      6'd26: begin
        word[0]     = mode.refine_enable;
        word[27:16] = mode.refine_win;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic eu_mode_t mode_write(input eu_mode_t mode, input logic [5:0] index,
                                          input logic [31:0] word);
    eu_mode_t next;
    next = mode;
    case (index)
      6'd0:    next.nco_word = word;
      6'd1: begin
        next.cic_ratio   = word[6:0];
        next.cic_shift   = word[12:8];
        next.fir_bank    = word[16];
        next.health_log2 = word[28:24];
      end
      6'd2:    next.clip_level = word[23:0];
      6'd3:    next.clip_limit = word[15:0];
      6'd4:    next.dead_floor = word;
      6'd5: begin
        next.det_mask  = word[7:0];
        next.pre_bank  = word[8];
        next.post_bank = word[9];
        next.det_hold  = word[27:16];
      end
      6'd6: begin
        next.pre_len  = word[12:0];
        next.post_len = word[28:16];
      end
      6'd7:    next.det_theta = word[15:0];
      6'd8:    next.l_nom = word[23:0];
      6'd9:    next.post_margin = word[15:0];
      6'd10:   next.sweep_delay = $signed(word);
      6'd11: begin
        next.osr_log2 = word[1:0];
        next.n_log2   = word[7:4];
        next.cp_mode  = word[8];
        next.map_bank = word[9];
      end
      6'd12: begin
        next.lg  = word[12:0];
        next.lpc = word[28:16];
      end
      6'd13:   next.d0 = word[23:0];
      6'd14:   next.nblk = word[15:0];
      6'd15: begin
        next.pilot_k0      = word[12:0];
        next.pilot_dp_log2 = word[19:16];
      end
      6'd16:   next.pilot_count = word[11:0];
      6'd17: begin
        next.s_max      = word[5:0];
        next.omp_o_log2 = word[9:8];
        next.omp_eta    = word[31:16];
      end
      6'd18: begin
        next.cfo_start = $signed(word[15:0]);
        next.cfo_step  = word[31:16];
      end
      6'd19: begin
        next.cfo_count  = word[5:0];
        next.cfo_refine = word[11:8];
      end
      6'd20: begin
        next.rs_taps = word[6:0];
        next.rs_bank = word[8];
      end
      6'd21: begin
        next.modulation   = modulation_e'(word[1:0]);
        next.cir_enable   = word[4];
        next.stats_enable = word[5];
        next.snap_enable  = word[6];
        next.hydro_mask   = word[15:8];
        next.llr_gain     = word[31:16];
      end
      6'd22:   next.job_watchdog = word;
      6'd23:   next.ring_base[31:0] = word;
      6'd24:   next.ring_base[39:32] = word[7:0];
      6'd25:   next.ring_log2 = word[4:0];
      6'd26: begin
        next.refine_enable = word[0];
        next.refine_win    = word[27:16];
      end
      default: next = mode;
    endcase
    return next;
  endfunction

endpackage
