// Incremental QR of the chosen atoms in floating point, with back substitution.
module eu_omp_qr #(
    parameter  eu_pkg::eu_cfg_t Cfg       = eu_pkg::EuCfgDefault,
    localparam int unsigned     PathWidth = $clog2(Cfg.MaxPaths)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    energy_load_i,
    input  eu_pkg::eu_float_t                       energy_i,
    input  logic                                    gram_we_i,      // u[idx] of the next column
    input  logic                    [PathWidth-1:0] gram_idx_i,
    input  eu_omp_pkg::cplx_float_t                 gram_i,
    input  logic                                    corr_we_i,
    input  eu_omp_pkg::cplx_float_t                 corr_i,
    input  logic                                    start_i,
    input  logic                    [PathWidth-1:0] atom_i,         // column index of the new atom
    input  eu_pkg::eu_float_t                       pilots_i,       // squared norm of every atom
    output logic                                    busy_o,
    output logic                                    done_o,
    output eu_pkg::eu_float_t                       energy_o,
    input  logic                    [PathWidth-1:0] gain_idx_i,
    output eu_omp_pkg::cplx_float_t                 gain_o
);

  import eu_pkg::eu_float_t;
  import eu_omp_pkg::*;

  localparam int unsigned Paths = Cfg.MaxPaths;
  localparam int unsigned RtDepth = Paths * Paths;
  localparam int unsigned RtAddrWidth = 2 * PathWidth;
  localparam int unsigned CountWidth = 6;
  localparam int unsigned SweepGap = 17;  // issue to writeback of one operation

  typedef logic [PathWidth-1:0] path_t;
  typedef logic [RtAddrWidth-1:0] rt_addr_t;

  typedef enum logic [3:0] {
    SrcZero,
    SrcV,
    SrcRt,
    SrcC,
    SrcDinv,
    SrcD2,
    SrcM,
    SrcE,
    SrcDd,
    SrcZt
  } src_e;

  typedef struct packed {
    src_e     a_sel;
    path_t    a_idx;
    logic     a_conj;
    src_e     b_sel;
    path_t    b_idx;
    logic     b_neg;
    src_e     acc_sel;
    path_t    acc_idx;
    src_e     dst_sel;
    path_t    dst_idx;
    rt_addr_t rt_raddr;
    rt_addr_t rt_waddr;
  } op_t;

  typedef struct packed {
    src_e     sel;
    path_t    idx;
    rt_addr_t rt_addr;
  } dst_t;

  typedef struct packed {
    cplx_float_t acc;
    dst_t        dst;
  } mul_tag_t;

  typedef enum logic [2:0] {
    QrIdle,
    QrForward,
    QrRsqrt,
    QrDiag,
    QrProject,
    QrEnergy,
    QrBackward
  } qr_state_e;

  function automatic rt_addr_t rt_at(input path_t row, input path_t col);
    return {row, col};
  endfunction

  // REGISTER FILES
  cplx_float_t                  v_q          [Paths];  // Gram column, then gains
  cplx_float_t                  zt_q         [Paths];  // projections over the diagonal
  eu_float_t                    d2_q         [Paths];  // inverse squared diagonal
  cplx_float_t                  c_q;
  eu_float_t                    dinv_q;
  eu_float_t                    m_q;
  eu_float_t                    e_q;
  eu_float_t                    dd_q;

  // SEQUENCER STATE
  qr_state_e                    state_q;
  path_t                        k_q;
  path_t                        j_q;
  logic        [CountWidth-1:0] n_q;
  logic                         draining_q;
  logic                         rsqrt_sent_q;
  logic        [           5:0] inflight_q;
  logic        [           4:0] sweep_age_q;

  // Current sweep length and operation
  logic        [CountWidth-1:0] sweep_len;
  op_t                          op;
  logic                         last_sweep;

  always_comb begin
    logic [CountWidth-1:0] chain;
    op         = '{a_sel: SrcZero, b_sel: SrcZero, acc_sel: SrcZero, dst_sel: SrcZero, default: '0};
    sweep_len  = '0;
    last_sweep = 1'b1;
    chain      = '0;
    unique case (state_q)
      QrForward: begin
        chain      = (j_q < k_q) ? CountWidth'(k_q - j_q - 1'b1) : '0;
        sweep_len  = chain + CountWidth'(j_q < k_q) + CountWidth'(j_q != '0);
        last_sweep = (j_q == k_q);
        if (n_q < chain) begin
          op.a_sel    = SrcRt;
          op.a_conj   = 1'b1;
          op.rt_raddr = rt_at(j_q, path_t'(j_q + 1'b1 + path_t'(n_q)));
          op.b_sel    = SrcV;
          op.b_idx    = j_q;
          op.acc_sel  = SrcV;
          op.acc_idx  = path_t'(j_q + 1'b1 + path_t'(n_q));
          op.dst_sel  = SrcV;
          op.dst_idx  = op.acc_idx;
        end else if (n_q == chain && j_q < k_q) begin
          op.a_sel    = SrcV;
          op.a_idx    = j_q;
          op.b_sel    = SrcD2;
          op.b_idx    = j_q;
          op.b_neg    = 1'b1;
          op.dst_sel  = SrcRt;
          op.rt_waddr = rt_at(j_q, k_q);
        end else begin
          op.a_sel    = SrcV;
          op.a_idx    = path_t'(j_q - 1'b1);
          op.a_conj   = 1'b1;
          op.b_sel    = SrcRt;
          op.rt_raddr = rt_at(path_t'(j_q - 1'b1), k_q);
          op.acc_sel  = SrcDd;
          op.dst_sel  = SrcDd;
        end
      end
      QrDiag: begin
        sweep_len  = 1;
        op.a_sel   = SrcDinv;
        op.b_sel   = SrcDinv;
        op.b_neg   = 1'b1;
        op.dst_sel = SrcD2;
        op.dst_idx = k_q;
      end
      QrProject: begin
        sweep_len = 2;
        op.a_sel  = SrcC;
        op.b_neg  = 1'b1;
        if (n_q == '0) begin
          op.b_sel   = SrcD2;
          op.b_idx   = k_q;
          op.dst_sel = SrcZt;
          op.dst_idx = k_q;
        end else begin
          op.a_conj  = 1'b1;
          op.b_sel   = SrcC;
          op.dst_sel = SrcM;
        end
      end
      QrEnergy: begin
        sweep_len = CountWidth'(k_q) + CountWidth'(2);
        if (n_q == '0) begin
          op.a_sel   = SrcM;
          op.b_sel   = SrcD2;
          op.b_idx   = k_q;
          op.acc_sel = SrcE;
          op.dst_sel = SrcE;
        end else begin
          op.acc_sel = SrcZt;
          op.acc_idx = path_t'(n_q - 1'b1);
          op.dst_sel = SrcV;
          op.dst_idx = op.acc_idx;
        end
      end
      QrBackward: begin
        sweep_len   = CountWidth'(j_q);
        last_sweep  = (j_q <= path_t'(1));
        op.a_sel    = SrcRt;
        op.rt_raddr = rt_at(path_t'(j_q - 1'b1 - path_t'(n_q)), j_q);
        op.b_sel    = SrcV;
        op.b_idx    = j_q;
        op.acc_sel  = SrcV;
        op.acc_idx  = path_t'(j_q - 1'b1 - path_t'(n_q));
        op.dst_sel  = SrcV;
        op.dst_idx  = op.acc_idx;
      end
      default: ;
    endcase
  end

  // ISSUE
  logic issue;
  logic writeback;
  logic sweep_done;

  assign issue      = !draining_q && (n_q < sweep_len) &&
                      (state_q inside {QrForward, QrDiag, QrProject, QrEnergy, QrBackward});
  assign sweep_done = draining_q && (inflight_q == '0) && !writeback;

  // A substitution sweep only waits for the one value that the next sweep
  // depends on, which its first operation produces. Every other operand of
  // the next sweep is written at least a cycle before it is read.
  logic sweep_next;
  assign sweep_next = (state_q inside {QrForward, QrBackward}) && !last_sweep &&
                      (n_q >= sweep_len) && (sweep_age_q >= 5'(SweepGap));

  // R ABOVE THE DIAGONAL
  // Row j holds R[j][i] / R[j][j] for i > j.
  logic        rt_we;
  rt_addr_t    rt_waddr;
  cplx_float_t rt_wdata;
  cplx_float_t rt_rdata;

  eu_ram_1r1w #(
      .Depth(RtDepth),
      .Width($bits(cplx_float_t))
  ) u_rt (
      .clk_i  (clk_i),
      .we_i   (rt_we),
      .waddr_i(rt_waddr),
      .wdata_i(rt_wdata),
      .re_i   (issue),
      .raddr_i(op.rt_raddr),
      .rdata_o(rt_rdata)
  );

  // OPERANDS
  logic op_valid_q;
  op_t  op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) op_q <= op;
  end

  function automatic cplx_float_t source(input src_e sel, input path_t idx);
    cplx_float_t value;
    value = '0;
    unique case (sel)
      SrcV:    value = v_q[idx];
      SrcRt:   value = rt_rdata;
      SrcC:    value = c_q;
      SrcDinv: value.re = dinv_q;
      SrcD2:   value.re = d2_q[idx];
      SrcM:    value.re = m_q;
      SrcE:    value.re = e_q;
      SrcDd:   value.re = dd_q;
      SrcZt:   value = zt_q[idx];
      default: ;
    endcase
    return value;
  endfunction

  cplx_float_t operand_a;
  cplx_float_t operand_b;
  mul_tag_t    mul_tag;

  always_comb begin
    operand_a = source(op_q.a_sel, op_q.a_idx);
    operand_b = source(op_q.b_sel, op_q.b_idx);
    if (op_q.a_conj) operand_a.im.sign = !operand_a.im.sign;
    if (op_q.b_neg) begin
      operand_b.re.sign = !operand_b.re.sign;
      operand_b.im.sign = !operand_b.im.sign;
    end
    mul_tag.acc = source(op_q.acc_sel, op_q.acc_idx);
    mul_tag.dst = '{sel: op_q.dst_sel, idx: op_q.dst_idx, rt_addr: op_q.rt_waddr};
  end

  // COMPLEX PRODUCT
  logic      prod_valid;
  eu_float_t prod       [4];
  mul_tag_t  prod_tag;

  eu_fp_mul #(
      .tag_t(mul_tag_t)
  ) u_mul_rr (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (op_valid_q),
      .a_i     (operand_a.re),
      .b_i     (operand_b.re),
      .tag_i   (mul_tag),
      .valid_o (prod_valid),
      .result_o(prod[0]),
      .tag_o   (prod_tag)
  );

  for (genvar m = 1; m < 4; m++) begin : g_mul
    eu_fp_mul #(
        .tag_t(logic)
    ) u_mul (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (op_valid_q),
        .a_i     ((m == 2) ? operand_a.re : operand_a.im),
        .b_i     ((m == 3) ? operand_b.re : operand_b.im),
        .tag_i   (1'b0),
        .valid_o (),
        .result_o(prod[m]),
        .tag_o   ()
    );
  end

  // PRODUCT SUMS
  logic        sum_valid;
  cplx_float_t sum;
  mul_tag_t    sum_tag;

  eu_fp_add #(
      .tag_t(mul_tag_t)
  ) u_sum_re (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (prod_valid),
      .a_i     (prod[0]),
      .b_i     (prod[1]),
      .sub_i   (1'b1),
      .tag_i   (prod_tag),
      .valid_o (sum_valid),
      .result_o(sum.re),
      .tag_o   (sum_tag)
  );

  eu_fp_add #(
      .tag_t(logic)
  ) u_sum_im (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (prod_valid),
      .a_i     (prod[2]),
      .b_i     (prod[3]),
      .sub_i   (1'b0),
      .tag_i   (1'b0),
      .valid_o (),
      .result_o(sum.im),
      .tag_o   ()
  );

  // ACCUMULATE
  cplx_float_t result;
  dst_t        result_dst;

  eu_fp_add #(
      .tag_t(dst_t)
  ) u_acc_re (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (sum_valid),
      .a_i     (sum_tag.acc.re),
      .b_i     (sum.re),
      .sub_i   (1'b1),
      .tag_i   (sum_tag.dst),
      .valid_o (writeback),
      .result_o(result.re),
      .tag_o   (result_dst)
  );

  eu_fp_add #(
      .tag_t(logic)
  ) u_acc_im (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (sum_valid),
      .a_i     (sum_tag.acc.im),
      .b_i     (sum.im),
      .sub_i   (1'b1),
      .tag_i   (1'b0),
      .valid_o (),
      .result_o(result.im),
      .tag_o   ()
  );

  assign rt_we    = writeback && (result_dst.sel == SrcRt);
  assign rt_waddr = result_dst.rt_addr;
  assign rt_wdata = result;

  // RECIPROCAL SQUARE ROOT
  logic      rsqrt_valid;
  eu_float_t rsqrt_result;

  eu_fp_rsqrt #(
      .tag_t(logic)
  ) u_rsqrt (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (state_q == QrRsqrt && !rsqrt_sent_q),
      .x_i     (dd_q),
      .tag_i   (1'b0),
      .valid_o (rsqrt_valid),
      .result_o(rsqrt_result),
      .tag_o   ()
  );

  // WRITEBACK
  // The energy is clamped at zero so that rounding never leaves it negative.
  eu_float_t energy_next;
  assign energy_next = result.re.sign ? FloatZero : result.re;

  always_ff @(posedge clk_i) begin
    if (gram_we_i) v_q[gram_idx_i] <= gram_i;
    if (corr_we_i) c_q <= corr_i;
    if (energy_load_i) e_q <= energy_i;
    if (start_i) dd_q <= pilots_i;
    if (rsqrt_valid) dinv_q <= rsqrt_result;
    if (writeback) begin
      unique case (result_dst.sel)
        SrcV:    v_q[result_dst.idx] <= result;
        SrcZt:   zt_q[result_dst.idx] <= result;
        SrcD2:   d2_q[result_dst.idx] <= result.re;
        SrcM:    m_q <= result.re;
        SrcE:    e_q <= energy_next;
        SrcDd:   dd_q <= result.re;
        default: ;
      endcase
    end
  end

  // SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= QrIdle;
      k_q          <= '0;
      j_q          <= '0;
      n_q          <= '0;
      draining_q   <= 1'b0;
      rsqrt_sent_q <= 1'b0;
      inflight_q   <= '0;
      sweep_age_q  <= '0;
      done_o       <= 1'b0;
    end else begin
      done_o <= 1'b0;
      inflight_q <= inflight_q + 6'(issue) - 6'(writeback);
      if (sweep_age_q != '1) sweep_age_q <= sweep_age_q + 1'b1;

      if (issue) begin
        n_q <= n_q + 1'b1;
        if (n_q + 1'b1 == sweep_len) draining_q <= 1'b1;
      end else if (!draining_q && n_q >= sweep_len &&
                   state_q inside {QrForward, QrDiag, QrProject, QrEnergy, QrBackward}) begin
        draining_q <= 1'b1;
      end

      unique case (state_q)
        QrIdle: begin
          if (start_i) begin
            state_q     <= QrForward;
            sweep_age_q <= '0;
            k_q         <= atom_i;
            j_q         <= '0;
            n_q         <= '0;
            draining_q  <= 1'b0;
          end
        end
        QrForward: begin
          if (sweep_done || sweep_next) begin
            n_q         <= '0;
            draining_q  <= 1'b0;
            sweep_age_q <= '0;
            if (last_sweep) begin
              state_q      <= QrRsqrt;
              rsqrt_sent_q <= 1'b0;
            end else begin
              j_q <= j_q + 1'b1;
            end
          end
        end
        QrRsqrt: begin
          rsqrt_sent_q <= 1'b1;
          if (rsqrt_valid) begin
            state_q    <= QrDiag;
            n_q        <= '0;
            draining_q <= 1'b0;
          end
        end
        QrDiag: begin
          if (sweep_done) begin
            state_q    <= QrProject;
            n_q        <= '0;
            draining_q <= 1'b0;
          end
        end
        QrProject: begin
          if (sweep_done) begin
            state_q    <= QrEnergy;
            n_q        <= '0;
            draining_q <= 1'b0;
          end
        end
        QrEnergy: begin
          if (sweep_done) begin
            n_q        <= '0;
            draining_q <= 1'b0;
            j_q        <= k_q;
            if (k_q == '0) begin
              state_q <= QrIdle;
              done_o  <= 1'b1;
            end else begin
              state_q     <= QrBackward;
              sweep_age_q <= '0;
            end
          end
        end
        QrBackward: begin
          if (sweep_done || sweep_next) begin
            n_q         <= '0;
            draining_q  <= 1'b0;
            sweep_age_q <= '0;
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
    end
  end

  assign busy_o   = (state_q != QrIdle);
  assign energy_o = e_q;
  assign gain_o   = v_q[gain_idx_i];

  // ASSERTIONS
`ifndef SYNTHESIS
  eu_float_t energy_before;
  always_ff @(posedge clk_i) begin
    if (writeback && result_dst.sel == SrcE) energy_before <= e_q;
  end

  property p_energy_never_increases;
    @(posedge clk_i) disable iff (!rst_ni) !($past(
        writeback && result_dst.sel == SrcE
    ) && !$past(
        energy_load_i
    )) || ({e_q.exp, e_q.frac} <= {energy_before.exp, energy_before.frac});
  endproperty
  a_energy_never_increases :
  assert property (p_energy_never_increases)
  else $error("residual energy increased");

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i || (state_q == QrIdle))
  else $error("QR started while busy");

  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q < 6'd48)
  else $error("QR pipeline count out of range");
`endif

endmodule
