// Block commands of the OMP estimator, its channel claims and the sharing of its units.
module eu_omp_blk #(
    localparam int unsigned Contexts = eu_omp_pkg::Contexts
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       abort_i,
    input  logic                                       cmd_valid_i,
    output logic                                       cmd_ready_o,
    input  eu_pkg::eu_blk_cmd_t                        cmd_i,
    output logic                                       cmd_take_o,
    output eu_pkg::eu_blk_cmd_t                        cmd_o,
    output logic                                       done_valid_o,
    output eu_pkg::eu_blk_done_t                       done_o,
    output logic                                       abort_o,        // held until the done
    // Contexts
    input  eu_omp_pkg::ctx_state_e [Contexts-1:0]      state_i,
    input  logic                   [Contexts-1:0][2:0] ch_i,
    input  logic                   [Contexts-1:0]      started_i,
    input  logic                                       job_ready_i,
    output logic                                       claim_o,
    output logic                                       claim_ctx_o,
    output logic                   [         2:0]      ch_next_o,
    // Shared units
    input  logic                                       loaded_i,
    input  logic                                       rd_quiet_i,
    input  logic                                       rd_error_i,
    input  logic                                       argmax_done_i,
    input  logic                                       mac_done_i,
    input  logic                                       info_done_i,
    input  logic                                       wr_idle_i,
    input  logic                                       wr_error_i,
    input  logic                                       cir_pending_i,
    output logic                                       load_grant_o,
    output logic                                       load_ctx_o,
    output logic                                       load_busy_o,
    output logic                                       load_owner_o,
    output logic                                       corr_grant_o,
    output logic                                       corr_ctx_o,
    output logic                                       corr_busy_o,
    output logic                                       corr_owner_o,
    output logic                                       mac_grant_o,
    output logic                                       mac_ctx_o,
    output logic                                       mac_busy_o,
    output logic                                       mac_owner_o,
    output logic                                       out_busy_o,     // H writes and info beat
    output logic                                       out_owner_o,
    output logic                                       finish_o
);

  import eu_pkg::*;
  import eu_omp_pkg::*;

  typedef enum logic [1:0] {
    BlkIdle,
    BlkRun,
    BlkFinish
  } blk_state_e;

  // COMMAND
  blk_state_e              blk_state_q;
  eu_blk_cmd_t             cmd_q;
  logic        [NumCh-1:0] ch_left_q;
  logic                    abort_q;
  logic                    cmd_take;

  assign cmd_take = cmd_valid_i && cmd_ready_o;

  // CHANNEL ORDER
  logic       ch_any;
  logic [2:0] ch_next;
  always_comb begin
    ch_any  = 1'b0;
    ch_next = '0;
    for (int c = NumCh - 1; c >= 0; c--) begin
      if (ch_left_q[c]) begin
        ch_any  = 1'b1;
        ch_next = 3'(c);
      end
    end
  end

  // SHARED UNITS
  // Each unit serves one context from its start to its end. When both ask
  // in one cycle the context with the lower channel goes first.
  logic other_lower[Contexts];
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      other_lower[c] = (state_i[1-c] != CtxIdle) && (ch_i[1-c] < ch_i[c]);
    end
  end

  function automatic logic pick(input logic [Contexts-1:0] request, input logic prefer_one);
    if (request == 2'b11) return prefer_one;
    return request[1];
  endfunction

  logic [Contexts-1:0] load_req;
  logic [Contexts-1:0] corr_req;
  logic [Contexts-1:0] mac_req;
  logic                load_busy_q;
  logic                corr_busy_q;
  logic                mac_busy_q;
  logic                out_busy_q;  // H writes and info beat
  logic                load_owner_q;
  logic                corr_owner_q;
  logic                mac_owner_q;
  logic                out_owner_q;
  logic                load_ctx;
  logic                corr_ctx;
  logic                mac_ctx;
  logic                load_grant;
  logic                corr_grant;
  logic                mac_grant;
  logic                synth_pass;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      load_req[c] = (state_i[c] == CtxLoad) && !started_i[c] && !abort_q;
      corr_req[c] = (state_i[c] == CtxFft) && !started_i[c] && !abort_q;
      mac_req[c]  = !started_i[c] && !abort_q &&
                    ((state_i[c] inside {CtxColumn, CtxResid}) ||
                     (state_i[c] == CtxSynth && !out_busy_q));
    end
  end

  assign load_grant = !load_busy_q && (load_req != '0);
  assign corr_grant = !corr_busy_q && (corr_req != '0);
  assign mac_grant  = !mac_busy_q && (mac_req != '0);
  assign load_ctx   = load_busy_q ? load_owner_q : pick(load_req, other_lower[0]);
  assign corr_ctx   = corr_busy_q ? corr_owner_q : pick(corr_req, other_lower[0]);
  assign mac_ctx    = mac_busy_q ? mac_owner_q : pick(mac_req, other_lower[0]);
  assign synth_pass = (state_i[mac_ctx] == CtxSynth);

  // BLOCK CONTROL
  // No command is taken in the first cycle after reset.
  logic live_q;
  logic claim;
  logic claim_ctx;
  logic all_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign all_idle = (state_i[0] == CtxIdle) && (state_i[1] == CtxIdle);
  assign claim       = (blk_state_q == BlkRun) && job_ready_i && ch_any && !abort_q &&
                       (state_i[0] == CtxIdle || state_i[1] == CtxIdle);
  assign claim_ctx = (state_i[0] != CtxIdle);
  assign cmd_ready_o = live_q && (blk_state_q == BlkIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_state_q  <= BlkIdle;
      cmd_q        <= '0;
      ch_left_q    <= '0;
      abort_q      <= 1'b0;
      load_busy_q  <= 1'b0;
      corr_busy_q  <= 1'b0;
      mac_busy_q   <= 1'b0;
      out_busy_q   <= 1'b0;
      load_owner_q <= 1'b0;
      corr_owner_q <= 1'b0;
      mac_owner_q  <= 1'b0;
      out_owner_q  <= 1'b0;
      done_valid_o <= 1'b0;
      done_o       <= '0;
    end else begin
      done_valid_o <= 1'b0;

      // Abort is held for the command and ends at its done.
      if (abort_i && blk_state_q != BlkIdle) abort_q <= 1'b1;

      if (load_grant) begin
        load_busy_q  <= 1'b1;
        load_owner_q <= load_ctx;
      end
      if (corr_grant) begin
        corr_busy_q  <= 1'b1;
        corr_owner_q <= corr_ctx;
      end
      if (argmax_done_i) corr_busy_q <= 1'b0;
      if (mac_grant) begin
        mac_busy_q  <= 1'b1;
        mac_owner_q <= mac_ctx;
        if (synth_pass) begin
          out_busy_q  <= 1'b1;
          out_owner_q <= mac_ctx;
        end
      end
      if (mac_done_i) mac_busy_q <= 1'b0;

      // The loader is free once its words are in, or once an abort has drained it.
      if (load_busy_q && (loaded_i || (abort_q && rd_quiet_i))) load_busy_q <= 1'b0;

      // The writer is free after the info beat, or once an aborted owner is idle.
      if (out_busy_q && (info_done_i || state_i[out_owner_q] == CtxIdle)) out_busy_q <= 1'b0;

      if (claim) ch_left_q[ch_next] <= 1'b0;

      unique case (blk_state_q)
        BlkIdle: begin
          abort_q <= 1'b0;
          if (cmd_valid_i && live_q) begin
            cmd_q       <= cmd_i;
            ch_left_q   <= cmd_i.chan_mask;
            blk_state_q <= BlkRun;
          end
        end

        BlkRun: begin
          if ((!ch_any || abort_q) && all_idle && !claim) blk_state_q <= BlkFinish;
        end

        BlkFinish: begin
          if ((!cir_pending_i || abort_q) && rd_quiet_i && wr_idle_i) begin
            blk_state_q <= BlkIdle;
            done_valid_o <= 1'b1;
            done_o <= '{
                tag: cmd_q.tag,
                blk: cmd_q.blk,
                slot: cmd_q.slot,
                axi_error: rd_error_i || wr_error_i
            };
          end
        end

        default: blk_state_q <= BlkIdle;
      endcase
    end
  end

  assign cmd_take_o   = cmd_take;
  assign cmd_o        = cmd_q;
  assign abort_o      = abort_q;
  assign claim_o      = claim;
  assign claim_ctx_o  = claim_ctx;
  assign ch_next_o    = ch_next;
  assign load_grant_o = load_grant;
  assign load_ctx_o   = load_ctx;
  assign load_busy_o  = load_busy_q;
  assign load_owner_o = load_owner_q;
  assign corr_grant_o = corr_grant;
  assign corr_ctx_o   = corr_ctx;
  assign corr_busy_o  = corr_busy_q;
  assign corr_owner_o = corr_owner_q;
  assign mac_grant_o  = mac_grant;
  assign mac_ctx_o    = mac_ctx;
  assign mac_busy_o   = mac_busy_q;
  assign mac_owner_o  = mac_owner_q;
  assign out_busy_o   = out_busy_q;
  assign out_owner_o  = out_owner_q;
  assign finish_o     = (blk_state_q == BlkFinish);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_claim_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !claim || job_ready_i)
  else $error("channel claimed before the job stage was ready");

  a_owners_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(load_grant && load_busy_q) && !(corr_grant && corr_busy_q) && !(mac_grant && mac_busy_q))
  else $error("shared unit granted while busy");
`endif

endmodule
