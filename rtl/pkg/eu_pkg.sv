// Shared types, build-time maxima and port structs of the receiver.
package eu_pkg;

  // BUILD-TIME MAXIMA
  typedef struct packed {
    int unsigned NumChannels;     // hydrophones
    int unsigned NumTdmLines;     // serial data lines
    int unsigned AdcWidth;        // bits kept per slot
    int unsigned BbWidth;         // baseband I or Q
    int unsigned FftMaxLog2;      // largest transform
    int unsigned FftMinLog2;      // smallest transform
    int unsigned RefMaxLog2;      // longest correlator reference
    int unsigned MaxPaths;        // OMP sparsity limit
    int unsigned MaxPilotsLog2;   // pilot array depth
    int unsigned MaxCfoCand;      // CFO grid candidates
    int unsigned MaxCfoRefine;    // golden-section evaluations
    int unsigned RsPhases;        // prototype phases incl. the closing one
    int unsigned RsTaps;          // prototype taps per phase
    int unsigned DdcFirTaps;      // compensating FIR taps
    int unsigned CicMaxRatio;     // largest CIC decimation
    int unsigned JobQueueDepth;   // queued jobs
    int unsigned OpenPackets;     // packets open in the detector
    int unsigned RingMaxLog2;     // largest ring in frames
    int unsigned RingMinLog2;     // smallest ring in frames
    int unsigned AxiAddrWidth;
    int unsigned AxiDataWidth;
    int unsigned AxiIdWidth;
    int unsigned MemOutstanding;  // bursts in flight per memory port
    int unsigned RefineWinMax;    // largest refinement window W_r, fb samples
  } eu_cfg_t;

  localparam eu_cfg_t EuCfgFull = '{
      NumChannels: 8,
      NumTdmLines: 4,
      AdcWidth: 24,
      BbWidth: 16,
      FftMaxLog2: 13,
      FftMinLog2: 5,
      RefMaxLog2: 12,
      MaxPaths: 32,
      MaxPilotsLog2: 11,
      MaxCfoCand: 32,
      MaxCfoRefine: 12,
      RsPhases: 65,
      RsTaps: 64,
      DdcFirTaps: 32,
      CicMaxRatio: 64,
      JobQueueDepth: 4,
      OpenPackets: 2,
      RingMaxLog2: 20,
      RingMinLog2: 7,
      AxiAddrWidth: 40,
      AxiDataWidth: 128,
      AxiIdWidth: 4,
      MemOutstanding: 4,
      RefineWinMax: 1024
  };

  // EU_CFG_REDUCED selects the smaller configuration of the layout runs. Every reset value of
  // the mode registers lies within its maxima. RefMaxLog2 stays at 12 because the detector's
  // history holds 4,096 samples, FftMaxLog2 at 13 because the refinement transform of the
  // longest references takes 8,192 points, and RsTaps at 64 because the host loads the prototype
  // table at 64 words a phase whatever the mode's tap count.
  function automatic eu_cfg_t reduced_cfg(eu_cfg_t cfg);
    cfg.MaxPilotsLog2  = 9;
    cfg.MemOutstanding = 2;
    cfg.RefineWinMax   = 512;
    return cfg;
  endfunction

`ifdef EU_CFG_REDUCED
  localparam eu_cfg_t EuCfgDefault = reduced_cfg(EuCfgFull);
`else
  localparam eu_cfg_t EuCfgDefault = EuCfgFull;
`endif

  // FIXED WIDTHS OF THE PORT STRUCTS
  localparam int unsigned NumCh = 8;
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned DataWidth = 128;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned IdWidth = 4;
  localparam int unsigned MaxBurst = 16;  // beats
  localparam int unsigned FrameBytes = 32;  // 8 channels of 16-bit I and Q
  localparam int unsigned FrameIdxWidth = 48;
  localparam int unsigned TimeFracWidth = 8;
  localparam int unsigned TimeWidth = FrameIdxWidth + TimeFracWidth;
  localparam int unsigned PhaseFracWidth = 32;
  localparam int unsigned SampleWidth = 16;
  localparam int unsigned AdcWidth = 24;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned FftDataWidth = 18;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [StrbWidth-1:0] strb_t;
  typedef logic [IdWidth-1:0] id_t;
  typedef logic [FrameIdxWidth-1:0] frame_idx_t;
  typedef logic [TimeWidth-1:0] time_t;  // frame index plus 8 fractional bits
  typedef logic [NumCh-1:0] ch_mask_t;

  // AXI4 MANAGER PORT
  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExOkay = 2'b01,
    AxiRespSlvErr = 2'b10,
    AxiRespDecErr = 2'b11
  } axi_resp_e;

  typedef struct packed {
    id_t        id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } eu_axi_ax_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } eu_axi_w_t;

  typedef struct packed {
    id_t        id;
    logic [1:0] resp;
  } eu_axi_b_t;

  typedef struct packed {
    id_t        id;
    data_t      data;
    logic [1:0] resp;
    logic       last;
  } eu_axi_r_t;

  typedef struct packed {
    logic       aw_valid;
    eu_axi_ax_t aw;
    logic       w_valid;
    eu_axi_w_t  w;
    logic       b_ready;
    logic       ar_valid;
    eu_axi_ax_t ar;
    logic       r_ready;
  } eu_axi_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    logic      b_valid;
    eu_axi_b_t b;
    logic      ar_ready;
    logic      r_valid;
    eu_axi_r_t r;
  } eu_axi_rsp_t;

  // APB4 REGISTER PORT
  typedef struct packed {
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [ApbAddrWidth-1:0] paddr;
    logic [ApbDataWidth-1:0] pwdata;
    logic [3:0]              pstrb;
    logic [2:0]              pprot;
  } eu_apb_req_t;

  typedef struct packed {
    logic                    pready;
    logic [ApbDataWidth-1:0] prdata;
    logic                    pslverr;
  } eu_apb_rsp_t;

  // INTERNAL BURST MEMORY PORT
  // One read and one write channel per client port, AXI-like without IDs.
  // A client raises aw_valid only once every beat of the burst is buffered and
  // it can drive them back to back, and raises ar_valid only once it has room
  // for every beat; r_ready and b_ready then stay high. This keeps the shared
  // R and W channels free of cross-client waits.
  typedef struct packed {
    logic       aw_valid;
    addr_t      aw_addr;
    logic [3:0] aw_len;    // beats minus one
    logic       w_valid;
    data_t      w_data;
    strb_t      w_strb;
    logic       w_last;
    logic       b_ready;
    logic       ar_valid;
    addr_t      ar_addr;
    logic [3:0] ar_len;    // beats minus one
    logic       r_ready;
  } eu_mem_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    logic       b_valid;
    logic [1:0] b_resp;
    logic       ar_ready;
    logic       r_valid;
    data_t      r_data;
    logic [1:0] r_resp;
    logic       r_last;
  } eu_mem_rsp_t;

  // Memory ports in AXI ID order; the ring writer is served first on AW.
  typedef enum logic [IdWidth-1:0] {
    MemRingWr = 4'd0,
    MemRsRd   = 4'd1,
    MemRsWr   = 4'd2,
    MemCfoRd  = 4'd3,
    MemCfoWr  = 4'd4,
    MemOmpRd  = 4'd5,
    MemOmpWr  = 4'd6,
    MemCombRd = 4'd7,
    MemDmaRd  = 4'd8,
    MemDmaWr  = 4'd9,
    MemDrRd   = 4'd10,
    MemDrWr   = 4'd11
  } mem_port_e;
  localparam int unsigned NumMemPorts = 12;

  // BASEBAND FRAME STREAM
  typedef struct packed {
    logic signed [SampleWidth-1:0] re;
    logic signed [SampleWidth-1:0] im;
  } cplx16_t;

  typedef struct packed {
    frame_idx_t                  index;
    cplx16_t [NumCh-1:0] sample;
  } eu_bb_frame_t;

  // Raw ADC frame from the deserializer, slot order line 0 slot 0 first.
  typedef struct packed {logic signed [NumCh-1:0][AdcWidth-1:0] sample;} eu_adc_frame_t;

  // CHANNEL HEALTH AND CAPTURE EVENTS
  typedef struct packed {
    ch_mask_t dead;
    ch_mask_t clip;
    logic     gap;        // frames lost to framing error, FIFO overflow or TDM reset
    logic     frame_err;  // early or late frame sync
  } eu_health_t;

  // STATUS CODES
  typedef enum logic [3:0] {
    StatusOk          = 4'd0,
    StatusNoPostamble = 4'd1,
    StatusOverrun     = 4'd2,
    StatusCaptureGap  = 4'd3,
    StatusAxiError    = 4'd4,
    StatusAborted     = 4'd5,
    StatusTimeout     = 4'd6
  } status_e;

  // Range rules checked at COMMIT, reported in COMMIT_STATUS.
  typedef enum logic [4:0] {
    RuleNone        = 5'd0,
    RuleDecimation  = 5'd1,   // CIC ratio 1 to 64, shift in range
    RuleOsr         = 5'd2,   // OSR 2 or 4
    RuleCarrier     = 5'd3,   // fc - B/2 > 0 and fc + B/2 < 0.45 fs
    RuleSubcarriers = 5'd4,   // N = 2^n, 128 to 8,192
    RuleGuard       = 5'd5,   // Lpc < Lg, Lg + N fits
    RulePilots      = 5'd6,   // comb inside N, 32 <= P <= min(2048, N/Dp)
    RuleSparsity    = 5'd7,   // 1 <= S_max <= min(32, P/4)
    RuleDictionary  = 5'd8,   // O <= Dp, Lg < N/Dp
    RuleReference   = 5'd9,   // reference lengths 64 to 4,096
    RulePacket      = 5'd10,  // L_nom, d0, Nblk fit the packet and 4 s
    RuleRing        = 5'd11,  // k 7 to 20, base aligned to the ring size
    RuleRingBusy    = 5'd12,  // ring base or size changed while a claim is held
    RuleCfoGrid     = 5'd13,  // 1 to 32 candidates, step at most 1/2, refine at most 12
    RuleResampler   = 5'd14,  // taps per phase 1 to 64
    RuleDetector    = 5'd15,  // hold window, threshold, channel selection
    RuleRefine      = 5'd16,  // refinement window and spans against guard and ring
    RuleWindow      = 5'd17   // postamble window keeps every coarse scale within 1/4
  } rule_e;

  // TABLES
  typedef enum logic [2:0] {
    TblPreamble  = 3'd0,
    TblPostamble = 3'd1,
    TblMap       = 3'd2,
    TblDdcFir    = 3'd3,
    TblRsProto   = 3'd4
  } table_e;
  localparam int unsigned NumTables = 5;

  typedef struct packed {
    logic        valid;
    table_e      table_id;
    logic        bank;
    logic [13:0] addr;      // word index inside the bank
    logic [31:0] data;
  } eu_tbl_wr_t;

  // Subcarrier map entries
  typedef enum logic [1:0] {
    MapNull  = 2'd0,
    MapPilot = 2'd1,
    MapData  = 2'd2
  } map_kind_e;

  typedef struct packed {
    logic [1:0] symbol;  // pilot QPSK bits, I = 2 b0 - 1 and Q = 2 b1 - 1
    map_kind_e  kind;
  } map_entry_t;

  typedef struct packed {
    logic        valid;
    logic        bank;
    logic [12:0] index;  // subcarrier
  } eu_map_req_t;

  typedef struct packed {
    logic       valid;  // one cycle after the request, in order
    map_entry_t entry;
  } eu_map_rsp_t;

  // Bank use by the active set and the queued jobs, one bit per table and bank.
  typedef logic [NumTables-1:0][1:0] bank_use_t;

  typedef enum logic [1:0] {
    ModBpsk  = 2'd0,
    ModQpsk  = 2'd1,
    Mod16Qam = 2'd2,
    Mod64Qam = 2'd3
  } modulation_e;

  // ACTIVE CONFIGURATION SET
  // Every field that a COMMIT applies at a packet boundary.
  typedef struct packed {
    // capture chain
    logic [31:0] nco_word;  // fc/fs in 2^-32
    logic [6:0] cic_ratio;  // R, 1 is bypass
    logic [4:0] cic_shift;  // gain correction, right shift
    logic fir_bank;
    logic [23:0] clip_level;  // |x| at or above counts as clipped
    logic [15:0] clip_limit;  // clipped samples per window that flag a channel
    logic [31:0] dead_floor;  // window energy (x >> 8)^2 summed below which a channel is dead
    logic [4:0] health_log2;  // window of 2^n frames
    // detector
    ch_mask_t det_mask;  // channels in the detection sum
    logic [12:0] pre_len;  // 64 to 4096
    logic [12:0] post_len;
    logic pre_bank;
    logic post_bank;
    logic [15:0] det_theta;  // threshold, unsigned 0.16
    logic [11:0] det_hold;  // hold window in fb samples
    logic [23:0] l_nom;  // preamble start to postamble start, fb samples
    logic [15:0] post_margin;  // m, fb samples
    // block format
    logic [1:0] osr_log2;  // 1 or 2
    logic [3:0] n_log2;  // 7 to 13
    logic cp_mode;  // 0 ZP, 1 CP
    logic [12:0] lg;  // guard, samples at rate B
    logic [12:0] lpc;  // window advance, samples at rate B
    logic [23:0] d0;  // preamble start to first block, fb samples
    logic [15:0] nblk;
    logic map_bank;
    logic signed [12:0] pilot_k0;  // first pilot, signed subcarrier
    logic [3:0] pilot_dp_log2;  // 1 to 12
    logic [11:0] pilot_count;  // P
    // estimation
    logic [5:0] s_max;
    logic [1:0] omp_o_log2;  // O = 1, 2 or 4
    logic [15:0] omp_eta;  // stop factor, unsigned 8.8
    logic signed [15:0] cfo_start;  // first candidate, 1/256 subcarrier
    logic [15:0] cfo_step;  // candidate spacing, 1/256 subcarrier
    logic [5:0] cfo_count;  // 1 to 32
    logic [3:0] cfo_refine;  // 0 to 12
    logic [6:0] rs_taps;  // taps per phase, 1 to 64
    logic rs_bank;
    logic signed [31:0] sweep_delay;  // peak shift per unit scale, fb samples, signed 24.8
    logic refine_enable;  // Doppler refinement pass before the first block
    logic [11:0] refine_win;  // W_r, lags on each side of the coarse peak, fb samples
    // output
    modulation_e modulation;
    logic [15:0] llr_gain;  // unsigned 8.8
    ch_mask_t hydro_mask;
    logic [31:0] job_watchdog;  // cycles, 0 is off
    logic cir_enable;
    logic stats_enable;
    logic snap_enable;
    // ring
    addr_t ring_base;
    logic [4:0] ring_log2;  // 7 to 20
  } eu_mode_t;

  // JOB RECORD AND BLOCK COMMAND
  localparam int unsigned JobTagWidth = 2;
  typedef logic [JobTagWidth-1:0] job_tag_t;

  typedef struct packed {
    job_tag_t tag;
    status_e status;
    time_t t_pre;  // fb samples, 8 fractional bits
    time_t t_post;
    logic [35:0] ratio;  // 1 + a, unsigned 4.32
    logic [35:0] rs_step;  // OSR (1 + a), unsigned 4.32
    logic [79:0] rs_start;  // first input position, unsigned 48.32
    logic signed [31:0] cd_step_in;  // carrier turn -a/(1+a) fc/fb per fb sample, signed 0.32
    logic signed [31:0] cd_step_out;  // carrier turn -a fc/B, cycles per output sample, signed 0.32
    ch_mask_t chan_mask;  // hydrophone mask minus flagged channels
    frame_idx_t claim_start;  // first ring frame the job reads
    frame_idx_t claim_end;  // one past the last ring frame
    logic [63:0] post_cycle;  // cycle counter at the postamble event
    addr_t scratch_base;
    logic [31:0] scratch_size;
    eu_mode_t mode;
  } eu_job_t;

  typedef struct packed {
    job_tag_t    tag;
    logic [15:0] blk;        // block index inside the job
    logic        slot;       // scratch slot of the block
    logic        first;
    logic        last;
    ch_mask_t    chan_mask;
  } eu_blk_cmd_t;

  typedef struct packed {
    job_tag_t    tag;
    logic [15:0] blk;
    logic        slot;
    logic        axi_error;
  } eu_blk_done_t;

  // Per-block statistics written by the DMA when enabled.
  typedef struct packed {
    logic [15:0]            blk;
    logic [7:0]             cfo_index;     // chosen grid candidate
    logic signed [15:0]     cfo_offset;    // 1/256 subcarrier
    logic                   map_mismatch;
    logic [NumCh-1:0][5:0]  paths;         // OMP atoms per channel
    logic [NumCh-1:0][15:0] noise;         // noise variance per channel, 8.8 log2 scale
    logic [31:0]            post_snr;      // sum of den over data subcarriers, float
  } eu_blk_stats_t;

  // FFT CLIENT PORT
  typedef struct packed {
    logic signed [FftDataWidth-1:0] re;
    logic signed [FftDataWidth-1:0] im;
  } cplx18_t;

  typedef struct packed {
    logic       cmd_valid;
    logic [3:0] cmd_log2n;    // 5 to 13
    logic       cmd_inverse;
    logic       in_valid;
    cplx18_t    in_data;      // natural order, N points after cmd
    logic       out_ready;
  } eu_fft_req_t;

  typedef struct packed {
    logic              cmd_ready;
    logic              in_ready;
    logic              out_valid;
    cplx18_t           out_data;   // natural order
    logic              out_last;
    logic signed [6:0] out_exp;    // result = out_data * 2^out_exp
  } eu_fft_rsp_t;

  // LLR AND CIR STREAMS TO THE DMA
  typedef struct packed {
    logic         valid;
    logic [127:0] data;   // sixteen LLRs, first bit in the low byte
    logic [4:0]   count;  // LLRs in this word, 1 to 16
    logic         last;   // last word of the job
  } eu_llr_beat_t;

  typedef struct packed {
    logic        valid;
    logic [2:0]  ch;
    logic [13:0] delay;    // atom index, 1/O samples
    logic [31:0] gain_re;  // floating point
    logic [31:0] gain_im;
    logic        last;
  } eu_cir_entry_t;

  // SCRATCH LAYOUT
  // Every array is aligned to 256 bytes so no 16-beat burst crosses 4 KB.
  function automatic logic [31:0] eu_align256(input logic [31:0] bytes);
    return (bytes + 32'd255) & ~32'd255;
  endfunction

  function automatic logic [31:0] eu_rs_stride(input eu_mode_t m);
    return eu_align256(((32'd1 << m.n_log2) + 32'(m.lg)) * 32'd4);
  endfunction

  function automatic logic [31:0] eu_y_stride(input eu_mode_t m);
    return eu_align256((32'd1 << m.n_log2) * 32'd4);
  endfunction

  function automatic logic [31:0] eu_pilot_stride(input eu_mode_t m);
    return eu_align256(32'(m.pilot_count) * 32'd4);
  endfunction

  // Offsets from the scratch base: info, resampled, Y, pilots, H.
  localparam logic [31:0] ScratchInfoBytes = 32'd512;  // two slots of 256 bytes
  function automatic logic [31:0] eu_off_rs(input eu_mode_t m, input logic slot,
                                            input logic [2:0] ch);
    return ScratchInfoBytes + eu_rs_stride(m) * (32'(slot) * NumCh + 32'(ch));
  endfunction

  function automatic logic [31:0] eu_off_y(input eu_mode_t m, input logic slot,
                                           input logic [2:0] ch);
    return ScratchInfoBytes + eu_rs_stride(m) * 2 * NumCh +
        eu_y_stride(m) * (32'(slot) * NumCh + 32'(ch));
  endfunction

  function automatic logic [31:0] eu_off_pilot(input eu_mode_t m, input logic slot,
                                               input logic [2:0] ch);
    return ScratchInfoBytes + (eu_rs_stride(m) + eu_y_stride(m)) * 2 * NumCh +
        eu_pilot_stride(m) * (32'(slot) * NumCh + 32'(ch));
  endfunction

  function automatic logic [31:0] eu_off_h(input eu_mode_t m, input logic slot,
                                           input logic [2:0] ch);
    return ScratchInfoBytes + (eu_rs_stride(m) + eu_y_stride(m) + eu_pilot_stride(m)) * 2 * NumCh +
        eu_y_stride(m) * (32'(slot) * NumCh + 32'(ch));
  endfunction

  function automatic logic [31:0] eu_scratch_bytes(input eu_mode_t m);
    return ScratchInfoBytes +
        (eu_rs_stride(m) + 2 * eu_y_stride(m) + eu_pilot_stride(m)) * 2 * NumCh;
  endfunction

  // Refinement pass: the spans of every channel, then the reference spectrum. The pass
  // runs before the job's first block, so it reuses the block arrays' space.
  function automatic logic [3:0] eu_refine_nf_log2(input logic [12:0] len, input logic [11:0] win);
    logic [13:0] points;
    points = 14'(len) + 14'(2 * win) - 14'd1;
    for (int bit_index = 13; bit_index >= 0; bit_index--) begin
      if (points[bit_index]) begin
        return 4'(bit_index + 1);
      end
    end
    return 4'd0;
  endfunction

  function automatic logic [31:0] eu_refine_span_stride(input eu_mode_t m);
    logic [12:0] longest;
    longest = (m.pre_len > m.post_len) ? m.pre_len : m.post_len;
    return eu_align256((32'(longest) + 32'(2 * m.refine_win)) * 32'd4);
  endfunction

  function automatic logic [31:0] eu_off_refine_span(input eu_mode_t m, input logic [2:0] ch);
    return ScratchInfoBytes + eu_refine_span_stride(m) * 32'(ch);
  endfunction

  function automatic logic [31:0] eu_off_refine_spec(input eu_mode_t m);
    return ScratchInfoBytes + eu_refine_span_stride(m) * NumCh;
  endfunction

  function automatic logic [31:0] eu_refine_scratch_bytes(input eu_mode_t m);
    logic [3:0] pre_log2;
    logic [3:0] post_log2;
    pre_log2  = eu_refine_nf_log2(m.pre_len, m.refine_win);
    post_log2 = eu_refine_nf_log2(m.post_len, m.refine_win);
    return eu_off_refine_spec(m) + (32'd4 << ((pre_log2 > post_log2) ? pre_log2 : post_log2));
  endfunction

  // Info slot: beat c holds eu_cfo's word for channel c, beat 8 + c eu_omp's.
  function automatic logic [31:0] eu_off_info(input logic slot);
    return 32'(slot) * 32'd256;
  endfunction

  typedef struct packed {
    logic [47:0]        reserved;
    logic signed [15:0] cfo_offset;  // refined offset, 1/256 subcarrier
    logic [31:0]        noise;       // null energy per bin, floating point
    logic [15:0]        flags;       // bit 0 map mismatch
    logic signed [7:0]  cfo_index;
    logic signed [7:0]  y_exp;       // Y = mantissa * 2^y_exp
  } eu_info_cfo_t;

  typedef struct packed {
    logic [95:0]       reserved;
    logic [15:0]       paths;
    logic [7:0]        flags;
    logic signed [7:0] h_exp;     // H = mantissa * 2^h_exp
  } eu_info_omp_t;


  // DOPPLER REFINEMENT
  // Span request from eu_dop_refine to the resampler, which then resamples every
  // channel in chan_mask at rate fb instead of writing a block to scratch.
  typedef struct packed {
    logic [79:0]        start;       // first input position, unsigned 48.32 frames
    logic [35:0]        step;        // coarse 1 + a, unsigned 4.32
    logic [15:0]        count;       // outputs per channel
    logic signed [31:0] cd_step_in;  // carrier turn per fb sample, signed 0.32
    frame_idx_t         rot_origin;  // frame at which the carrier rotation is zero
    ch_mask_t           chan_mask;
    logic               to_scratch;  // write the outputs to scratch instead of points
    addr_t              base;        // channel 0 of the span array, with to_scratch
    logic [31:0]        stride;      // bytes between channels, with to_scratch
  } eu_rs_span_t;

  // One resampled position of every channel.
  typedef struct packed {
    logic                        last;
    cplx16_t [NumCh-1:0] sample;
  } eu_rs_point_t;

  // Read port into the detector's reference banks; the streaming correlator
  // keeps priority, so a request waits for ready.
  typedef struct packed {
    logic        valid;
    logic        post;   // postamble reference
    logic        bank;
    logic [11:0] addr;
  } eu_ref_rd_req_t;

  typedef struct packed {
    logic              ready;  // request taken this cycle
    logic              valid;  // data of an earlier request, in request order
    logic signed [7:0] re;
    logic signed [7:0] im;
  } eu_ref_rd_rsp_t;

  typedef enum logic [1:0] {
    RefineOk       = 2'd0,
    RefineNoPeak   = 2'd1,  // no usable peak in a window, coarse times kept
    RefineAborted  = 2'd2,
    RefineAxiError = 2'd3
  } refine_status_e;

  // Refined peak times in ring time. They still carry the sweep bias of the
  // scale change, which the sequencer takes out after it recomputes the ratio.
  typedef struct packed {
    refine_status_e status;
    time_t          t_pre;   // fb samples, 8 fractional bits
    time_t          t_post;
  } eu_refine_rsp_t;

  // DETECTOR EVENTS
  typedef enum logic [1:0] {
    DetPreamble  = 2'd0,  // preamble peak, t is t_pre
    DetPostamble = 2'd1,  // postamble peak, t is t_post
    DetTimeout   = 2'd2,  // window closed without a postamble peak
    DetDrop      = 2'd3   // preamble found with both packet slots open
  } det_kind_e;

  typedef struct packed {
    logic        valid;
    det_kind_e   kind;
    logic        pkt;     // detector packet slot
    time_t       t;       // peak time, fb samples with 8 fractional bits
    logic [15:0] metric;  // |c|^2 / (E_x E_ref) at the peak, unsigned 0.16
  } eu_det_evt_t;

  // DESCRIPTORS AND COMPLETION
  typedef struct packed {
    logic [15:0] index;         // position in the descriptor ring
    addr_t       llr_addr;
    logic [31:0] llr_size;      // bytes
    addr_t       cir_addr;
    logic [31:0] cir_size;
    addr_t       stats_addr;
    logic [31:0] stats_size;
    addr_t       snap_addr;
    logic [31:0] snap_size;
    addr_t       scratch_addr;
    logic [31:0] scratch_size;
  } eu_desc_t;

  typedef struct packed {
    job_tag_t    tag;
    status_e     status;
    logic [35:0] ratio;       // 1 + a, unsigned 4.32
    time_t       t_pre;
    time_t       t_post;
    logic [15:0] blocks;      // blocks processed
    logic [63:0] post_cycle;  // cycle counter at the postamble event
    ch_mask_t    chan_mask;
  } eu_cpl_t;

  // INTERRUPT CAUSES, bit positions of IRQ_STATUS
  typedef enum int unsigned {
    IrqJobDone    = 0,
    IrqNoDesc     = 1,
    IrqOverrun    = 2,
    IrqCaptureGap = 3,
    IrqHealth     = 4,
    IrqQueueFull  = 5,
    IrqRingError  = 6,
    IrqDescError  = 7,
    IrqNoPost     = 8,
    IrqCommit     = 9,
    IrqJobError   = 10
  } irq_bit_e;
  localparam int unsigned NumIrq = 11;
  typedef logic [NumIrq-1:0] irq_vec_t;

  // FLOATING POINT
  // Sign, 8-bit biased exponent, 23-bit fraction; no denormals, round to nearest even.
  typedef struct packed {
    logic        sign;
    logic [7:0]  exp;
    logic [22:0] frac;
  } eu_float_t;

endpackage
