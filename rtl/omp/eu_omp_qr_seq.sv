// Sweeps and operations of the incremental QR for one channel.
module eu_omp_qr_seq
  import eu_omp_qr_pkg::*;
#(
    parameter  eu_pkg::eu_cfg_t Cfg       = eu_pkg::EuCfgDefault,
    parameter  type             op_t      = logic,
    localparam int unsigned     PathWidth = $clog2(Cfg.MaxPaths)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic [PathWidth-1:0] atom_i,           // new column index
    input  logic                 dependent_new_i,  // new diagonal below the dependence floor
    input  logic                 issue_i,          // operation of this channel issued
    input  logic                 writeback_i,      // operation of this channel written back
    input  logic                 rsqrt_take_i,     // shared unit takes this channel's request
    input  logic                 rsqrt_done_i,
    output logic                 ready_o,
    output op_t                  op_o,
    output logic                 rsqrt_want_o,
    output logic                 done_o,
    output logic                 dependent_o
);

  localparam int unsigned RtAddrWidth = 2 * PathWidth;
  localparam int unsigned CountWidth = 6;
  localparam int unsigned OpCountWidth = 12;  // operations between two drains
  localparam int unsigned SweepGap = 17;  // issue to writeback of one operation
  localparam int unsigned RamAge = SweepGap + 1;  // R is read one cycle before the rest

  typedef logic [PathWidth-1:0] path_t;
  typedef logic [RtAddrWidth-1:0] rt_addr_t;
  typedef logic [OpCountWidth-1:0] op_count_t;

  typedef enum logic [2:0] {
    QrIdle,
    QrForward,
    QrRsqrt,
    QrDiag,
    QrProject,
    QrBackward
  } qr_state_e;

  function automatic rt_addr_t rt_at(input path_t row, input path_t col);
    return {row, col};
  endfunction

  // STATE
  qr_state_e                  state_q;
  path_t                      k_q;
  path_t                      j_q;
  logic      [CountWidth-1:0] n_q;
  logic                       draining_q;
  logic                       rsqrt_sent_q;
  logic                       dependent_q;
  logic      [           5:0] inflight_q;

  // Operation counts for the sweep dependency
  op_count_t                  issued_q;
  op_count_t                  ripe_q;  // SweepGap cycles old
  op_count_t                  ram_ripe_q;  // RamAge cycles old
  op_count_t                  base_prev_q;
  op_count_t                  base_cur_q;
  logic      [    RamAge-1:0] age_q;

  // OPERATION
  logic      [CountWidth-1:0] sweep_len;
  logic                       last_sweep;
  logic                       sweep_done;
  logic                       sweep_next;

  always_comb begin
    logic [CountWidth-1:0] chain;
    path_t k;
    path_t j;
    logic [CountWidth-1:0] n;
    k = k_q;
    j = j_q;
    n = n_q;
    op_o = '{a_sel: SrcZero, b_sel: SrcZero, acc_sel: SrcZero, dst_sel: SrcZero, default: '0};
    sweep_len = '0;
    last_sweep = 1'b1;
    chain = '0;
    unique case (state_q)
      QrForward: begin
        chain      = (j < k) ? CountWidth'(k - j - 1'b1) : '0;
        sweep_len  = chain + CountWidth'(j < k) + CountWidth'(j != '0);
        last_sweep = (j == k);
        if (n < chain) begin
          op_o.a_sel    = SrcRt;
          op_o.a_conj   = 1'b1;
          op_o.rt_raddr = rt_at(j, path_t'(j + 1'b1 + path_t'(n)));
          op_o.b_sel    = SrcV;
          op_o.b_idx    = j;
          op_o.acc_sel  = SrcV;
          op_o.acc_idx  = path_t'(j + 1'b1 + path_t'(n));
          op_o.dst_sel  = SrcV;
          op_o.dst_idx  = op_o.acc_idx;
        end else if (n == chain && j < k) begin
          op_o.a_sel    = SrcV;
          op_o.a_idx    = j;
          op_o.b_sel    = SrcD2;
          op_o.b_idx    = j;
          op_o.b_neg    = 1'b1;
          op_o.dst_sel  = SrcRt;
          op_o.rt_waddr = rt_at(j, k);
        end else begin
          op_o.a_sel    = SrcV;
          op_o.a_idx    = path_t'(j - 1'b1);
          op_o.a_conj   = 1'b1;
          op_o.b_sel    = SrcRt;
          op_o.rt_raddr = rt_at(path_t'(j - 1'b1), k);
          op_o.acc_sel  = SrcDd;
          op_o.dst_sel  = SrcDd;
        end
      end
      // The new diagonal, |c|^2 and the copy of the older projections
      // into v depend on nothing in this phase, so they share one drain.
      QrDiag: begin
        sweep_len = CountWidth'(k) + CountWidth'(2);
        if (dependent_q && n < 2) begin
          op_o.dst_sel = SrcZero;
        end else if (n == '0) begin
          op_o.a_sel   = SrcDinv;
          op_o.b_sel   = SrcDinv;
          op_o.b_neg   = 1'b1;
          op_o.dst_sel = SrcD2;
          op_o.dst_idx = k;
        end else if (n == 1) begin
          op_o.a_sel   = SrcC;
          op_o.a_conj  = 1'b1;
          op_o.b_sel   = SrcC;
          op_o.b_neg   = 1'b1;
          op_o.dst_sel = SrcM;
        end else begin
          op_o.acc_sel = SrcZt;
          op_o.acc_idx = path_t'(n - CountWidth'(2));
          op_o.dst_sel = SrcV;
          op_o.dst_idx = op_o.acc_idx;
        end
      end
      // The new projection goes to zt and v alike, and E drops by |z_k|^2.
      QrProject: begin
        sweep_len = 3;
        if (n == 2) begin
          op_o.a_sel   = SrcM;
          op_o.b_sel   = SrcD2;
          op_o.b_idx   = k;
          op_o.acc_sel = SrcE;
          op_o.dst_sel = SrcE;
        end else begin
          op_o.a_sel   = SrcC;
          op_o.b_sel   = SrcD2;
          op_o.b_idx   = k;
          op_o.b_neg   = 1'b1;
          op_o.dst_sel = (n == '0) ? SrcZt : SrcV;
          op_o.dst_idx = k;
        end
      end
      QrBackward: begin
        sweep_len     = CountWidth'(j);
        last_sweep    = (j <= path_t'(1));
        op_o.a_sel    = SrcRt;
        op_o.rt_raddr = rt_at(path_t'(j - 1'b1 - path_t'(n)), j);
        op_o.b_sel    = SrcV;
        op_o.b_idx    = j;
        op_o.acc_sel  = SrcV;
        op_o.acc_idx  = path_t'(j - 1'b1 - path_t'(n));
        op_o.dst_sel  = SrcV;
        op_o.dst_idx  = op_o.acc_idx;
      end
      default: ;
    endcase
  end

  // ISSUE
  // Operation n of a substitution sweep reads registers that operation n + 1
  // of the sweep before it wrote, and R that operation n wrote. It waits
  // until the first is SweepGap and the second RamAge cycles old, because R
  // is read in the issue cycle and the registers one cycle later. Counting
  // old operations keeps this exact however the two channels share the
  // issue slots.
  always_comb begin
    op_count_t ripe;
    op_count_t ram_ripe;
    op_count_t needed;
    op_count_t ram_needed;
    ripe       = ripe_q + op_count_t'(age_q[SweepGap-1]);
    ram_ripe   = ram_ripe_q + op_count_t'(age_q[RamAge-1]);
    needed     = base_prev_q + op_count_t'(n_q) + op_count_t'(2);
    ram_needed = base_prev_q + op_count_t'(n_q) + op_count_t'(1);
    if (needed > base_cur_q) needed = base_cur_q;
    if (ram_needed > base_cur_q) ram_needed = base_cur_q;
    ready_o = !draining_q && (n_q < sweep_len) && (ripe >= needed) && (ram_ripe >= ram_needed) &&
        (state_q inside {QrForward, QrDiag, QrProject, QrBackward});
    sweep_done = draining_q && (inflight_q == '0) && !writeback_i;
    sweep_next = (state_q inside {QrForward, QrBackward}) && !last_sweep && (n_q >= sweep_len);
  end

  assign rsqrt_want_o = (state_q == QrRsqrt) && !rsqrt_sent_q;

  // SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= QrIdle;
      k_q          <= '0;
      j_q          <= '0;
      n_q          <= '0;
      draining_q   <= 1'b0;
      rsqrt_sent_q <= 1'b0;
      dependent_q  <= 1'b0;
      inflight_q   <= '0;
      issued_q     <= '0;
      ripe_q       <= '0;
      ram_ripe_q   <= '0;
      base_prev_q  <= '0;
      base_cur_q   <= '0;
      age_q        <= '0;
      done_o       <= '0;
    end else begin
      logic settle;  // after a drain every operation is ripe, so the counts restart
      logic advance;  // next sweep of a substitution
      settle  = 1'b0;
      advance = 1'b0;
      done_o     <= '0;
      inflight_q <= inflight_q + 6'(issue_i) - 6'(writeback_i);
      age_q      <= {age_q[RamAge-2:0], issue_i};
      issued_q   <= issued_q + op_count_t'(issue_i);
      ripe_q     <= ripe_q + op_count_t'(age_q[SweepGap-1]);
      ram_ripe_q <= ram_ripe_q + op_count_t'(age_q[RamAge-1]);

      if (issue_i) begin
        n_q <= n_q + 1'b1;
        if (n_q + 1'b1 == sweep_len) draining_q <= 1'b1;
      end else if (!draining_q && n_q >= sweep_len &&
                   state_q inside {QrForward, QrDiag, QrProject, QrBackward}) begin
        draining_q <= 1'b1;
      end

      unique case (state_q)
        QrIdle: begin
          if (start_i) begin
            state_q     <= QrForward;
            k_q         <= atom_i;
            j_q         <= '0;
            dependent_q <= 1'b0;
            settle = 1'b1;
          end
        end
        QrForward: begin
          if (sweep_done && last_sweep && dependent_new_i) begin
            state_q     <= QrDiag;
            dependent_q <= 1'b1;
            settle = 1'b1;
          end else if (sweep_done || sweep_next) begin
            advance = 1'b1;
            if (last_sweep) begin
              state_q      <= QrRsqrt;
              rsqrt_sent_q <= 1'b0;
            end else begin
              j_q <= j_q + 1'b1;
            end
          end
        end
        QrRsqrt: begin
          if (rsqrt_want_o && rsqrt_take_i) rsqrt_sent_q <= 1'b1;
          if (rsqrt_done_i) begin
            state_q <= QrDiag;
            settle = 1'b1;
          end
        end
        // A dependent atom leaves E alone, and the back substitution over
        // the older atoms gives their gains back.
        QrDiag: begin
          if (sweep_done) begin
            settle = 1'b1;
            if (!dependent_q) begin
              state_q <= QrProject;
            end else if (k_q <= path_t'(1)) begin
              state_q <= QrIdle;
              done_o  <= 1'b1;
            end else begin
              state_q <= QrBackward;
              j_q     <= path_t'(k_q - 1'b1);
            end
          end
        end
        QrProject: begin
          if (sweep_done) begin
            settle = 1'b1;
            j_q <= k_q;
            if (k_q == '0) begin
              state_q <= QrIdle;
              done_o  <= 1'b1;
            end else begin
              state_q <= QrBackward;
            end
          end
        end
        QrBackward: begin
          if (sweep_done || sweep_next) begin
            advance = 1'b1;
            if (last_sweep) begin
              state_q <= QrIdle;
              done_o  <= 1'b1;
            end else begin
              j_q <= j_q - 1'b1;
            end
          end
        end
        default: state_q <= QrIdle;
      endcase

      if (settle) begin
        n_q         <= '0;
        draining_q  <= 1'b0;
        issued_q    <= '0;
        ripe_q      <= '0;
        ram_ripe_q  <= '0;
        age_q       <= '0;
        base_prev_q <= '0;
        base_cur_q  <= '0;
      end
      if (advance) begin
        n_q         <= '0;
        draining_q  <= 1'b0;
        base_prev_q <= base_cur_q;
        base_cur_q  <= issued_q;
      end
    end
  end

  assign dependent_o = dependent_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i || (state_q == QrIdle))
  else $error("QR started while busy");

  a_dependent_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dependent_q || (k_q != '0))
  else $error("first atom taken as dependent");

  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q < 6'd48)
  else $error("QR pipeline count out of range");

  a_rsqrt_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rsqrt_done_i || (state_q == QrRsqrt))
  else $error("reciprocal square root returned to a channel that did not ask");
`endif

endmodule
