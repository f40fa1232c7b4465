// Correlator command issue for the preamble, the postamble and the reference energies.
module eu_det_issue
  import eu_pkg::*;
  import eu_det_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      enable_i,
    input  eu_mode_t                  mode_i,
    input  eu_tbl_wr_t                tbl_wr_i,
    input  logic                      ready_valid_i,
    output logic                      ready_take_o,
    input  frame_idx_t                ready_index_i,
    input  logic       [HistLog2-1:0] ready_addr_i,
    input  energy_t                   ready_ex_pre_i,
    input  energy_t                   ready_ex_post_i,
    input  logic                      need_pre_i,       // sample takes a preamble pass
    input  logic                      need_post_i,      // sample takes a postamble pass
    input  logic                      corr_ready_i,
    output logic                      corr_start_o,
    output logic                      corr_bank_o,
    output logic       [LenWidth-1:0] corr_len_o,
    output logic       [HistLog2-1:0] corr_newest_o,
    output det_tag_t                  corr_tag_o
);

  localparam int unsigned MinSpacing = 8;  // cycles between samples, sets the tracker spacing

  typedef enum logic [1:0] {
    IsIdle,
    IsSecond
  } issue_state_e;

  issue_state_e                            issue_q;
  logic         [         3:0]             spacing_q;
  logic         [         1:0]             eref_ok;
  logic         [         1:0][LenWidth:0] eref_sig_q;
  logic         [         1:0]             eref_dirty_q;
  logic         [         1:0][LenWidth:0] eref_sig;
  det_tag_t                                second_tag_q;
  logic         [HistLog2-1:0]             second_newest_q;

  // REFERENCE ENERGIES
  assign eref_sig[0] = {mode_i.pre_bank, mode_i.pre_len};
  assign eref_sig[1] = {mode_i.post_bank, mode_i.post_len};
  assign eref_ok[0]  = (eref_sig_q[0] == eref_sig[0]) && !eref_dirty_q[0];
  assign eref_ok[1]  = (eref_sig_q[1] == eref_sig[1]) && !eref_dirty_q[1];

  // COMMAND
  always_comb begin
    corr_start_o = 1'b0;
    corr_bank_o = mode_i.pre_bank;
    corr_len_o = mode_i.pre_len;
    corr_newest_o = ready_addr_i;
    corr_tag_o = '{
        index: ready_index_i,
        post: 1'b0,
        energy: 1'b0,
        token: 1'b0,
        last: 1'b1,
        ex: ready_ex_pre_i
    };
    ready_take_o = 1'b0;
    if (issue_q == IsSecond) begin
      corr_start_o  = corr_ready_i && enable_i;
      corr_bank_o   = mode_i.post_bank;
      corr_len_o    = mode_i.post_len;
      corr_newest_o = second_newest_q;
      corr_tag_o    = second_tag_q;
    end else if (enable_i && ready_valid_i && corr_ready_i) begin
      if (need_pre_i && !eref_ok[0]) begin
        corr_start_o      = 1'b1;
        corr_tag_o.energy = 1'b1;
      end else if (need_post_i && !eref_ok[1]) begin
        corr_start_o      = 1'b1;
        corr_bank_o       = mode_i.post_bank;
        corr_len_o        = mode_i.post_len;
        corr_tag_o.post   = 1'b1;
        corr_tag_o.energy = 1'b1;
      end else if (spacing_q == '0) begin
        corr_start_o = 1'b1;
        ready_take_o = 1'b1;
        if (need_pre_i) begin
          corr_tag_o.last = !need_post_i;
        end else if (need_post_i) begin
          corr_bank_o     = mode_i.post_bank;
          corr_len_o      = mode_i.post_len;
          corr_tag_o.post = 1'b1;
          corr_tag_o.ex   = ready_ex_post_i;
        end else begin
          corr_len_o       = '0;
          corr_tag_o.token = 1'b1;
        end
      end
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q      <= IsIdle;
      spacing_q    <= '0;
      eref_sig_q   <= '0;
      eref_dirty_q <= '1;
    end else begin
      if (spacing_q != '0) begin
        spacing_q <= spacing_q - 1'b1;
      end
      if (ready_take_o) begin
        spacing_q <= 4'(MinSpacing - 1);
      end
      if (!enable_i) begin
        issue_q <= IsIdle;
      end else if (issue_q == IsSecond) begin
        if (corr_ready_i) begin
          issue_q <= IsIdle;
        end
      end else if (ready_take_o && need_pre_i && need_post_i) begin
        issue_q <= IsSecond;
      end

      for (int which = 0; which < 2; which++) begin
        if (corr_start_o && corr_tag_o.energy && corr_tag_o.post == 1'(which)) begin
          eref_sig_q[which]   <= eref_sig[which];
          eref_dirty_q[which] <= 1'b0;
        end
        if (tbl_wr_i.valid && tbl_wr_i.bank == eref_sig[which][LenWidth]
            && tbl_wr_i.table_id == (which == 0 ? TblPreamble : TblPostamble)) begin
          eref_dirty_q[which] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ready_take_o) begin
      second_tag_q <= '{
          index: ready_index_i,
          post: 1'b1,
          energy: 1'b0,
          token: 1'b0,
          last: 1'b1,
          ex: ready_ex_post_i
      };
      second_newest_q <= ready_addr_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A table write to the bank in use between the two passes of a sample would leave the
  // second pass with a stale reference energy.
  pass_on_current_energy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      corr_start_o && !corr_tag_o.energy && !corr_tag_o.token |-> eref_ok[corr_tag_o.post])
  else $error("correlation pass started without a current reference energy");
  start_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) corr_start_o |-> corr_ready_i)
  else $error("correlator command while the correlator is busy");
`endif

endmodule
