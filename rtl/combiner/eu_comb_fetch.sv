// Scratch reads of the combiner: block info, then Y and H bursts into a ring of slots.
module eu_comb_fetch
  import eu_pkg::*;
  import eu_comb_pkg::*;
#(
    parameter  eu_cfg_t     Cfg       = EuCfgDefault,
    parameter  type         mem_req_t = eu_mem_req_t,
    parameter  type         mem_rsp_t = eu_mem_rsp_t,
    parameter  int unsigned NumSlots  = 16,
    parameter  int unsigned SlotBeats = 8,
    localparam int unsigned BufBits   = $clog2(NumSlots) + $clog2(SlotBeats)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // block setup
    input  logic                            clear_i,
    input  logic                            info_start_i,
    input  addr_t                           info_addr_i,
    input  logic                            run_i,
    input  logic                            stop_i,
    input  addr_t                           y_base_i,
    input  addr_t                           h_base_i,
    input  logic        [        4:0]       chan_shift_i,  // log2 of the channel stride
    input  logic        [  NumCh-1:0][ 2:0] chan_list_i,
    input  logic        [        3:0]       chan_count_i,
    input  logic        [       15:0]       pair_count_i,  // Y and H burst pairs of the block
    input  logic        [       15:0]       pair_limit_i,  // pairs below this may hold a slot
    // progress
    output logic        [       15:0]       pairs_done_o,
    output logic                            info_done_o,
    output logic                            idle_o,
    output logic                            error_o,
    // block info words
    output logic signed [  NumCh-1:0][ 7:0] y_exp_o,
    output logic signed [  NumCh-1:0][ 7:0] cfo_index_o,
    output logic signed [  NumCh-1:0][15:0] cfo_offset_o,
    output ch_mask_t                        mismatch_o,
    output eu_float_t   [  NumCh-1:0]       noise_o,
    output logic signed [  NumCh-1:0][ 7:0] h_exp_o,
    output logic        [  NumCh-1:0][ 5:0] paths_o,
    // slot buffers
    input  logic                            buf_re_i,
    input  logic        [BufBits-1:0]       buf_addr_i,
    output data_t                           y_data_o,
    output data_t                           h_data_o,
    // memory
    output mem_req_t                        rd_req_o,
    input  mem_rsp_t                        rd_rsp_i
);

  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned ChWidth = $clog2(NumCh);
  localparam int unsigned MaxOutstanding = Cfg.MemOutstanding;
  localparam int unsigned BeatWidth = $clog2(SlotBeats);
  localparam int unsigned InfoBeats = 16;  // CFO and OMP info words of eight channels
  localparam int unsigned ChunkBytesLog2 = BeatWidth + 4;

  typedef enum logic [1:0] {
    KindInfo,
    KindY,
    KindH
  } kind_e;

  typedef struct packed {
    kind_e                kind;
    logic [SlotWidth-1:0] slot;
  } burst_t;

  // BURST ISSUE
  logic                                  ar_valid_q;
  addr_t                                 ar_addr_q;
  logic   [                         3:0] ar_len_q;
  logic                                  info_want_q;
  logic                                  half_q;  // H of the current pair is next
  logic   [                        15:0] pairs_issued_q;
  logic   [                   ChWidth:0] chan_index_q;
  logic   [                        12:0] chunk_q;
  logic                                  ar_load;
  burst_t                                load_burst;
  logic   [$clog2(MaxOutstanding+1)-1:0] inflight;
  logic                                  burst_full;
  logic                                  burst_empty;
  burst_t                                head_burst;
  logic                                  r_beat;
  logic                                  r_last;
  logic   [                         3:0] beat_q;
  logic   [                        15:0] pairs_done_q;

  assign ar_load = !ar_valid_q && !burst_full && !stop_i && !clear_i && !info_start_i
                   && (info_want_q || (run_i && pairs_issued_q < pair_count_i
                                       && pairs_issued_q < pair_limit_i));

  always_comb begin
    load_burst.slot = pairs_issued_q[SlotWidth-1:0];
    if (info_want_q) begin
      load_burst.kind = KindInfo;
    end else if (half_q) begin
      load_burst.kind = KindH;
    end else begin
      load_burst.kind = KindY;
    end
  end

  function automatic addr_t array_addr(input addr_t base, input logic [2:0] channel,
                                       input logic [4:0] shift, input logic [12:0] chunk);
    return base + (addr_t'(channel) << shift) + (addr_t'(chunk) << ChunkBytesLog2);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q     <= 1'b0;
      info_want_q    <= 1'b0;
      half_q         <= 1'b0;
      pairs_issued_q <= '0;
      chan_index_q   <= '0;
      chunk_q        <= '0;
    end else begin
      if (ar_valid_q && rd_rsp_i.ar_ready) begin
        ar_valid_q <= 1'b0;
      end
      if (clear_i || stop_i) begin
        info_want_q    <= 1'b0;
        half_q         <= 1'b0;
        pairs_issued_q <= '0;
        chan_index_q   <= '0;
        chunk_q        <= '0;
      end else if (info_start_i) begin
        info_want_q <= 1'b1;
      end else if (ar_load) begin
        ar_valid_q <= 1'b1;
        if (info_want_q) begin
          info_want_q <= 1'b0;
        end else if (!half_q) begin
          half_q <= 1'b1;
        end else begin
          half_q         <= 1'b0;
          pairs_issued_q <= pairs_issued_q + 1'b1;
          if (chan_index_q == (ChWidth + 1)'(chan_count_i - 1'b1)) begin
            chan_index_q <= '0;
            chunk_q      <= chunk_q + 1'b1;
          end else begin
            chan_index_q <= chan_index_q + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_len_q <= info_want_q ? 4'(InfoBeats - 1) : 4'(SlotBeats - 1);
      if (info_want_q) begin
        ar_addr_q <= info_addr_i;
      end else begin
        ar_addr_q <= array_addr(
            half_q ? h_base_i : y_base_i,
            chan_list_i[chan_index_q[ChWidth-1:0]],
            chan_shift_i,
            chunk_q
        );
      end
    end
  end

  // Every burst fills its slot, so the slot it lands in is reserved before AR.
  always_comb begin
    rd_req_o          = '0;
    rd_req_o.ar_valid = ar_valid_q;
    rd_req_o.ar_addr  = ar_addr_q;
    rd_req_o.ar_len   = ar_len_q;
    rd_req_o.r_ready  = 1'b1;
  end

  // BURSTS IN FLIGHT
  assign r_beat = rd_rsp_i.r_valid;
  assign r_last = r_beat && rd_rsp_i.r_last;

  eu_fifo #(
      .Width($bits(burst_t)),
      .Depth(MaxOutstanding)
  ) u_burst_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (ar_load),
      .data_i (load_burst),
      .full_o (burst_full),
      .pop_i  (r_last),
      .data_o (head_burst),
      .empty_o(burst_empty),
      .count_o(inflight)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= '0;
      pairs_done_q <= '0;
      info_done_o  <= 1'b0;
      error_o      <= 1'b0;
    end else begin
      info_done_o <= r_last && head_burst.kind == KindInfo;
      if (r_beat) begin
        beat_q <= r_last ? '0 : beat_q + 1'b1;
      end
      if (clear_i) begin
        pairs_done_q <= '0;
      end else if (r_last && head_burst.kind == KindH) begin
        pairs_done_q <= pairs_done_q + 1'b1;
      end
      if (clear_i) begin
        error_o <= 1'b0;
      end else if (r_beat && rd_rsp_i.r_resp != AxiRespOkay) begin
        error_o <= 1'b1;
      end
    end
  end

  assign pairs_done_o = pairs_done_q;
  assign idle_o       = burst_empty && !info_want_q;

  // INFO WORDS
  eu_info_cfo_t info_cfo;
  eu_info_omp_t info_omp;

  assign info_cfo = eu_info_cfo_t'(rd_rsp_i.r_data);
  assign info_omp = eu_info_omp_t'(rd_rsp_i.r_data);

  always_ff @(posedge clk_i) begin
    if (r_beat && head_burst.kind == KindInfo) begin
      if (!beat_q[3]) begin
        y_exp_o[beat_q[2:0]]      <= info_cfo.y_exp;
        cfo_index_o[beat_q[2:0]]  <= info_cfo.cfo_index;
        cfo_offset_o[beat_q[2:0]] <= info_cfo.cfo_offset;
        mismatch_o[beat_q[2:0]]   <= info_cfo.flags[0];
        noise_o[beat_q[2:0]]      <= info_cfo.noise;
      end else begin
        h_exp_o[beat_q[2:0]] <= info_omp.h_exp;
        paths_o[beat_q[2:0]] <= (info_omp.paths > 16'd63) ? 6'd63 : info_omp.paths[5:0];
      end
    end
  end

  // SLOT BUFFERS
  logic [BufBits-1:0] write_addr;

  assign write_addr = {head_burst.slot, beat_q[BeatWidth-1:0]};

  eu_ram_1r1w #(
      .Depth(NumSlots * SlotBeats),
      .Width(DataWidth)
  ) u_y_buf (
      .clk_i  (clk_i),
      .we_i   (r_beat && head_burst.kind == KindY),
      .waddr_i(write_addr),
      .wdata_i(rd_rsp_i.r_data),
      .re_i   (buf_re_i),
      .raddr_i(buf_addr_i),
      .rdata_o(y_data_o)
  );

  eu_ram_1r1w #(
      .Depth(NumSlots * SlotBeats),
      .Width(DataWidth)
  ) u_h_buf (
      .clk_i  (clk_i),
      .we_i   (r_beat && head_burst.kind == KindH),
      .waddr_i(write_addr),
      .wdata_i(rd_rsp_i.r_data),
      .re_i   (buf_re_i),
      .raddr_i(buf_addr_i),
      .rdata_o(h_data_o)
  );

  // ASSERTIONS
  logic [3:0] last_beat;

  assign last_beat = (head_burst.kind == KindInfo) ? 4'(InfoBeats - 1) : 4'(SlotBeats - 1);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(r_beat && burst_empty))
  else $error("%m: read data with no burst outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(r_last && beat_q != last_beat))
  else $error("%m: burst ended early");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !($past(
      ar_valid_q && !rd_rsp_i.ar_ready
  ) && !ar_valid_q))
  else $error("%m: read request withdrawn");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(ar_valid_q && ar_addr_q[ChunkBytesLog2-1:0] != '0))
  else $error("%m: burst not aligned to its size");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(inflight) <= MaxOutstanding)
  else $error("%m: too many bursts in flight");

endmodule
