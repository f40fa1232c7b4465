// APB4 register block with shadowed mode, commit checker, tables and interrupt.
module eu_regs
  import eu_pkg::*;
  import eu_regs_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault,
    parameter type apb_req_t = eu_apb_req_t,
    parameter type apb_rsp_t = eu_apb_rsp_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  apb_req_t           apb_req_i,
    output apb_rsp_t           apb_rsp_o,
    output eu_mode_t           mode_o,
    output logic               capture_en_o,
    output logic               det_en_o,
    input  logic               boundary_i,
    input  logic               claims_held_i,
    input  bank_use_t          bank_use_i,
    output eu_tbl_wr_t         tbl_wr_o,
    input  eu_map_req_t        map_req_a_i,
    output eu_map_rsp_t        map_rsp_a_o,
    input  eu_map_req_t        map_req_b_i,
    output eu_map_rsp_t        map_rsp_b_o,
    output addr_t              desc_base_o,
    output logic        [15:0] desc_count_o,
    output logic        [15:0] desc_tail_o,
    input  logic        [15:0] desc_head_i,
    output logic               desc_clear_o,
    output logic               abort_o,
    input  eu_health_t         health_i,
    input  logic        [31:0] capture_gaps_i,
    input  frame_idx_t         commit_ptr_i,
    input  logic               job_active_i,
    input  eu_job_t            job_i,
    input  logic               refine_no_peak_i,
    input  logic               ring_drop_i,       // a ring burst of eight frames was lost
    input  logic        [ 1:0] packet_drop_i,     // packets lost in the cycle, 0 to 2
    input  irq_vec_t           irq_events_i,
    output logic               irq_o
);

  localparam int unsigned TblIndexWidth = 14;
  localparam int unsigned FramesPerBurst = 8;

  // RESET RELEASE
  logic rst_n;

  eu_rst_sync #(
      .Stages(1)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // TABLE HELPERS
  function automatic int unsigned table_words(input table_e table_id);
    case (table_id)
      TblPreamble:  return 1 << Cfg.RefMaxLog2;
      TblPostamble: return 1 << Cfg.RefMaxLog2;
      TblMap:       return (1 << Cfg.FftMaxLog2) / 8;
      TblDdcFir:    return Cfg.DdcFirTaps;
      TblRsProto:   return Cfg.RsPhases * Cfg.RsTaps;
      default:      return 0;
    endcase
  endfunction

  // STATE
  logic out_of_reset_q;

  logic capture_en_q;
  logic det_en_q;
  logic abort_q;
  logic desc_clear_q;
  logic desc_error_q;

  eu_mode_t shadow_q;
  logic pilot_count_top_q;  // bit 12 of PILOT_COUNT, kept for the range check
  eu_mode_t pending_q;
  logic pending_valid_q;
  eu_mode_t active_q;
  logic [2:0] commit_result_q;
  rule_e commit_rule_q;

  irq_vec_t irq_status_q;
  irq_vec_t irq_enable_q;
  logic irq_q;

  logic [31:0] refine_no_peak_q;
  logic [31:0] drop_frames;
  logic [31:0] drop_packets;

  addr_t desc_base_q;
  logic [15:0] desc_count_q;
  logic [15:0] desc_tail_q;

  logic [2:0] tbl_table_q;
  logic tbl_bank_q;
  logic [TblIndexWidth-1:0] tbl_index_q;
  eu_tbl_wr_t tbl_wr_q;

  logic commit_start;
  logic check_busy;
  logic check_done;
  rule_e check_rule;

  // APB HANDSHAKE
  // Every transfer takes two access cycles. The response is decided in the first and driven from
  // flops in the second, where writes take effect, so the shadow set cannot change while the
  // checker reads it. The first access cycle may be the one right after reset release, because
  // the response flops first load on the edge after it.
  logic access;
  logic first_cycle;
  logic write_en;
  logic [11:0] address;
  logic [3:0] page;
  logic [5:0] mode_index;
  logic mode_index_ok;
  logic [31:0] byte_mask;
  logic [31:0] wdata;
  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_q;

  always_comb begin
    access        = apb_req_i.psel && apb_req_i.penable;
    first_cycle   = access && !pready_q;
    write_en      = access && apb_req_i.pwrite && pready_q;
    address       = {apb_req_i.paddr[11:2], 2'b00};
    page          = address[11:8];
    mode_index    = address[7:2];
    mode_index_ok = 32'(mode_index) < NumModeWords;
    wdata         = apb_req_i.pwdata;
    for (int i = 0; i < 4; i++) begin
      byte_mask[8*i+:8] = {8{apb_req_i.pstrb[i]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // TABLE WRITE CHECK
  logic [NumTables-1:0] active_banks;
  logic [NumTables-1:0] pending_banks;
  logic [NumTables-1:0] shadow_banks;
  logic tbl_table_ok;
  logic tbl_index_ok;
  logic tbl_bank_busy;
  logic tbl_accept;
  table_e tbl_table;

  always_comb begin
    active_banks = {
      active_q.rs_bank, active_q.fir_bank, active_q.map_bank, active_q.post_bank, active_q.pre_bank
    };
    pending_banks = {
      pending_q.rs_bank,
      pending_q.fir_bank,
      pending_q.map_bank,
      pending_q.post_bank,
      pending_q.pre_bank
    };
    shadow_banks = {
      shadow_q.rs_bank, shadow_q.fir_bank, shadow_q.map_bank, shadow_q.post_bank, shadow_q.pre_bank
    };
    tbl_table = table_e'(tbl_table_q);
    tbl_table_ok = 32'(tbl_table_q) < NumTables;
    tbl_index_ok = 32'(tbl_index_q) < table_words(tbl_table);
    // A bank of the shadow set counts as busy while the checker runs, because the table write is
    // granted in the first access cycle and an accept before the second would make it pending.
    tbl_bank_busy = tbl_table_ok
                  && ((active_banks[tbl_table] == tbl_bank_q)
                      || (pending_valid_q && (pending_banks[tbl_table] == tbl_bank_q))
                      || (check_busy && (shadow_banks[tbl_table] == tbl_bank_q))
                      || bank_use_i[tbl_table][tbl_bank_q]);
    tbl_accept = tbl_table_ok && tbl_index_ok && !tbl_bank_busy && (apb_req_i.pstrb == 4'hF);
  end

  // READ MUX AND ERRORS
  logic [31:0] shadow_word;
  logic [31:0] rdata;
  logic        known;
  logic        writable;
  logic        write_refused;

  always_comb begin
    shadow_word = mode_read(shadow_q, mode_index);
    if (32'(mode_index) == ModePilotCountWord) begin
      shadow_word[12] = pilot_count_top_q;
    end

    rdata    = '0;
    known    = 1'b1;
    writable = 1'b0;
    write_refused = 1'b0;
    if (page == PageShadow) begin
      known    = mode_index_ok;
      writable = mode_index_ok;
      rdata    = shadow_word;
    end else if (page == PageActive) begin
      known = mode_index_ok;
      rdata = mode_read(active_q, mode_index);
    end else begin
      case (address)
        RegId:          rdata = IdValue;
        RegVersion:     rdata = VersionValue;
        RegCtrl: begin
          writable = 1'b1;
          rdata[0] = capture_en_q;
          rdata[1] = det_en_q;
        end
        RegStatus: begin
          rdata[0] = pending_valid_q;
          rdata[1] = check_busy;
          rdata[2] = job_active_i;
          rdata[3] = desc_error_q;
          rdata[4] = claims_held_i;
          rdata[5] = boundary_i;
        end
        RegCommit:      writable = 1'b1;
        RegCommitStatus: begin
          rdata[2:0]  = commit_result_q;
          rdata[12:8] = commit_rule_q;
        end
        RegIrqStatus: begin
          writable = 1'b1;
          rdata    = 32'(irq_status_q);
        end
        RegIrqEnable: begin
          writable = 1'b1;
          rdata    = 32'(irq_enable_q);
        end
        RegIrqPending:  rdata = 32'(irq_status_q & irq_enable_q);
        RegHealth: begin
          rdata[7:0]  = health_i.dead;
          rdata[15:8] = health_i.clip;
          rdata[16]   = health_i.gap;
          rdata[17]   = health_i.frame_err;
        end
        RegCaptureGaps: rdata = capture_gaps_i;
        RegCommitPtrLo: rdata = commit_ptr_i[31:0];
        RegCommitPtrHi: rdata[15:0] = commit_ptr_i[47:32];
        RegJobStatus: begin
          rdata[1:0]  = job_i.tag;
          rdata[7:4]  = job_i.status;
          rdata[15:8] = job_i.chan_mask;
        end
        RegJobRatioLo:  rdata = job_i.ratio[31:0];
        RegJobRatioHi:  rdata[3:0] = job_i.ratio[35:32];
        RegDescBaseLo: begin
          writable = 1'b1;
          rdata    = desc_base_q[31:0];
        end
        RegDescBaseHi: begin
          writable = 1'b1;
          rdata    = 32'(desc_base_q[39:32]);
        end
        RegDescCount: begin
          writable = 1'b1;
          rdata    = 32'(desc_count_q);
        end
        RegDescHead:    rdata = 32'(desc_head_i);
        RegRefineNoPeak: begin
          rdata = refine_no_peak_q;
        end
        RegDropFrames:  rdata = drop_frames;
        RegDropPackets: rdata = drop_packets;
        RegDescTail: begin
          writable = 1'b1;
          rdata    = 32'(desc_tail_q);
        end
        RegTblSel: begin
          writable     = 1'b1;
          rdata[2:0]   = tbl_table_q;
          rdata[4]     = tbl_bank_q;
          rdata[29:16] = tbl_index_q;
        end
        RegTblData: begin
          writable      = 1'b1;
          write_refused = !tbl_accept;
        end
        default:        known = 1'b0;
      endcase
    end
  end

  logic write_ok;
  logic write_error;
  logic read_error;

  always_comb begin
    write_error = !known || !writable || write_refused;
    read_error  = !known;
    write_ok    = write_en && !pslverr_q;
  end

  // REGISTERED RESPONSE
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= first_cycle;
      pslverr_q <= first_cycle && (apb_req_i.pwrite ? write_error : read_error);
      prdata_q  <= (first_cycle && !apb_req_i.pwrite) ? rdata : '0;
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready_q;
    apb_rsp_o.prdata  = prdata_q;
    apb_rsp_o.pslverr = pslverr_q;
  end

  // COMMIT CHECKER
  assign commit_start = write_ok && (address == RegCommit) && wdata[0] && apb_req_i.pstrb[0];

  eu_regs_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .start_i      (commit_start),
      .mode_i       (shadow_q),
      .pilot_count_i({pilot_count_top_q, shadow_q.pilot_count}),
      .active_i     (active_q),
      .ring_busy_i  (capture_en_q || claims_held_i),
      .busy_o       (check_busy),
      .done_o       (check_done),
      .rule_o       (check_rule)
  );

  // COMMIT AND APPLY
  // A pending set that moves the ring is dropped if capture or a claim appeared
  // after it was accepted, because the writer would overwrite claimed frames.
  logic accept;
  logic refuse;
  logic apply_due;
  logic pending_ring_moves;
  logic drop;
  logic apply;

  always_comb begin
    accept = check_done && (check_rule == RuleNone);
    refuse = check_done && (check_rule != RuleNone);
    apply_due = pending_valid_q && (boundary_i || !det_en_q);
    pending_ring_moves = (pending_q.ring_base != active_q.ring_base)
                       || (pending_q.ring_log2 != active_q.ring_log2);
    drop = apply_due && pending_ring_moves && (capture_en_q || claims_held_i);
    apply = apply_due && !drop;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= ModeReset;
      pending_valid_q <= 1'b0;
      active_q        <= ModeReset;
      commit_result_q <= CommitNone;
      commit_rule_q   <= RuleNone;
    end else begin
      if (accept) begin
        pending_q       <= shadow_q;
        pending_valid_q <= 1'b1;
      end else if (apply_due) begin
        pending_valid_q <= 1'b0;
      end
      if (apply) begin
        active_q <= pending_q;
      end

      if (commit_start) begin
        commit_result_q <= CommitBusy;
        commit_rule_q   <= RuleNone;
      end else if (check_done) begin
        commit_result_q <= accept ? CommitPending : CommitRefused;
        commit_rule_q   <= check_rule;
      end else if (drop) begin
        commit_result_q <= CommitRefused;
        commit_rule_q   <= RuleRingBusy;
      end else if (apply) begin
        commit_result_q <= CommitApplied;
        commit_rule_q   <= RuleNone;
      end
    end
  end

  // SHADOW SET
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q          <= ModeReset;
      pilot_count_top_q <= 1'b0;
    end else if (write_ok && (page == PageShadow)) begin
      shadow_q <= mode_write(
          shadow_q, mode_index, (shadow_word & ~byte_mask) | (wdata & byte_mask)
      );
      if (32'(mode_index) == ModePilotCountWord && apb_req_i.pstrb[1]) begin
        pilot_count_top_q <= wdata[12];
      end
    end
  end

  // CONTROL, DESCRIPTOR RING AND TABLE SELECT
  logic [31:0] merged;
  logic        ctrl_write;

  always_comb begin
    merged     = (rdata & ~byte_mask) | (wdata & byte_mask);
    ctrl_write = write_ok && (address == RegCtrl);
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      capture_en_q <= 1'b0;
      det_en_q     <= 1'b0;
      abort_q      <= 1'b0;
      desc_clear_q <= 1'b0;
      desc_base_q  <= '0;
      desc_count_q <= '0;
      desc_tail_q  <= '0;
      tbl_table_q  <= '0;
      tbl_bank_q   <= 1'b0;
      tbl_index_q  <= '0;
      tbl_wr_q     <= '0;
      irq_enable_q <= '0;
    end else begin
      abort_q        <= ctrl_write && wdata[8] && apb_req_i.pstrb[1];
      desc_clear_q   <= ctrl_write && wdata[9] && apb_req_i.pstrb[1];
      tbl_wr_q.valid <= 1'b0;

      if (ctrl_write) begin
        capture_en_q <= merged[0];
        det_en_q     <= merged[1];
      end

      if (write_ok) begin
        case (address)
          RegIrqEnable:  irq_enable_q <= merged[NumIrq-1:0];
          RegDescBaseLo: desc_base_q[31:0] <= merged;
          RegDescBaseHi: desc_base_q[39:32] <= merged[7:0];
          RegDescCount:  desc_count_q <= merged[15:0];
          RegDescTail:   desc_tail_q <= merged[15:0];
          RegTblSel: begin
            tbl_table_q <= merged[2:0];
            tbl_bank_q  <= merged[4];
            tbl_index_q <= merged[29:16];
          end
          RegTblData: begin
            tbl_wr_q.valid    <= 1'b1;
            tbl_wr_q.table_id <= tbl_table;
            tbl_wr_q.bank     <= tbl_bank_q;
            tbl_wr_q.addr     <= tbl_index_q;
            tbl_wr_q.data     <= wdata;
            tbl_index_q       <= tbl_index_q + 1'b1;
          end
          default:       ;
        endcase
      end
    end
  end

  // INTERRUPT AND STICKY STATUS
  // An event wins over a W1C clear of the same bit in the same cycle.
  irq_vec_t irq_set;
  irq_vec_t irq_clear;

  always_comb begin
    irq_set            = irq_events_i;
    irq_set[IrqCommit] = irq_events_i[IrqCommit] || refuse || drop || apply;
    irq_clear          = '0;
    if (write_ok && (address == RegIrqStatus)) begin
      irq_clear = wdata[NumIrq-1:0] & byte_mask[NumIrq-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q     <= '0;
      irq_q            <= 1'b0;
      desc_error_q     <= 1'b0;
      refine_no_peak_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q);
      if (refine_no_peak_i) begin
        refine_no_peak_q <= refine_no_peak_q + 1'b1;
      end
      if (irq_events_i[IrqDescError]) begin
        desc_error_q <= 1'b1;
      end else if (ctrl_write && wdata[9] && apb_req_i.pstrb[1]) begin
        desc_error_q <= 1'b0;
      end
    end
  end

  // DROP COUNTERS
  eu_regs_count #(
      .Width(32),
      .Step (FramesPerBurst)
  ) u_drop_frames (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .event_i(ring_drop_i),
      .count_o(drop_frames)
  );

  eu_regs_count #(
      .Width     (32),
      .Step      (1),
      .EventWidth(2)
  ) u_drop_packets (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .event_i(packet_drop_i),
      .count_o(drop_packets)
  );

  // SUBCARRIER MAP
  eu_regs_map #(
      .Cfg(Cfg)
  ) u_map (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .tbl_wr_i   (tbl_wr_q),
      .map_req_a_i(map_req_a_i),
      .map_rsp_a_o(map_rsp_a_o),
      .map_req_b_i(map_req_b_i),
      .map_rsp_b_o(map_rsp_b_o)
  );

  // OUTPUTS
  assign mode_o       = active_q;
  assign capture_en_o = capture_en_q;
  assign det_en_o     = det_en_q;
  assign tbl_wr_o     = tbl_wr_q;
  assign desc_base_o  = desc_base_q;
  assign desc_count_o = desc_count_q;
  assign desc_tail_o  = desc_tail_q;
  assign desc_clear_o = desc_clear_q;
  assign abort_o      = abort_q;
  assign irq_o        = irq_q;

  logic unused_inputs;
  assign unused_inputs = ^{apb_req_i.pprot, apb_req_i.paddr[1:0], job_i};

  // ASSERTIONS
  logic psel;
  logic penable;

  assign psel    = apb_req_i.psel;
  assign penable = apb_req_i.penable;

  assert property (@(posedge clk_i) disable iff (!rst_n) psel && penable |-> $past(psel))
  else $error("PENABLE without a setup phase");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   out_of_reset_q && psel && !penable |=> psel && penable)
  else $error("setup phase not followed by an access phase");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   psel && penable && !apb_rsp_o.pready |=>
                   psel && penable && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ) && $stable(
      apb_req_i.pstrb
  ))
  else $error("APB request changed during its access phase");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   access && !apb_rsp_o.pready |=> apb_rsp_o.pready)
  else $error("APB access longer than two cycles");
  assert property (@(posedge clk_i) disable iff (!rst_n) apb_rsp_o.pready |-> access)
  else $error("PREADY outside an access phase");
  assert property (@(posedge clk_i) disable iff (!rst_n) apb_rsp_o.pslverr |-> apb_rsp_o.pready);
  assert property (@(posedge clk_i) !out_of_reset_q |-> !apb_rsp_o.pready)
  else $error("APB transfer accepted in reset");
  assert property (@(posedge clk_i) disable iff (!rst_n) commit_result_q <= CommitRefused);
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   pending_valid_q |-> commit_result_q != CommitNone);
  assert property (@(posedge clk_i) disable iff (!rst_n) abort_q |=> !abort_q);
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0({accept, refuse}));
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   tbl_wr_q.valid |-> 32'(tbl_wr_q.table_id) < NumTables
                   && active_banks[tbl_wr_q.table_id] != tbl_wr_q.bank)
  else $error("table write into a bank of the active set");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   write_ok && (page == PageShadow) |-> !check_busy || check_done)
  else $error("shadow set written while the checker reads it");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   active_q.refine_enable |-> 32'(active_q.refine_win) <= Cfg.RefineWinMax)
  else $error("active refinement window above its maximum");

endmodule
