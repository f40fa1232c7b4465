// Incremental QR of the chosen atoms in floating point for two channels, with back substitution.
module eu_omp_qr #(
    parameter  eu_pkg::eu_cfg_t Cfg       = eu_pkg::EuCfgDefault,
    localparam int unsigned     PathWidth = $clog2(Cfg.MaxPaths),
    localparam int unsigned     Contexts  = eu_omp_pkg::Contexts
) (
    input logic clk_i,
    input logic rst_ni,
    input logic energy_load_i,
    input logic energy_ctx_i,
    input eu_pkg::eu_float_t energy_i,
    input logic sum_ctx_i,  // owner of the MAC sums
    input logic gram_we_i,  // u[idx] of the next column
    input logic [PathWidth-1:0] gram_idx_i,
    input eu_omp_pkg::cplx_float_t gram_i,
    input logic corr_we_i,
    input eu_omp_pkg::cplx_float_t corr_i,
    input logic [Contexts-1:0] start_i,
    input logic [Contexts-1:0][PathWidth-1:0] atom_i,  // new column index
    input eu_pkg::eu_float_t pilots_i,  // squared norm of every atom
    output logic [Contexts-1:0] done_o,
    output logic [Contexts-1:0] dependent_o,  // new atom left out, gains as before
    output eu_pkg::eu_float_t [Contexts-1:0] energy_o,
    input logic [Contexts-1:0][PathWidth-1:0] gain_idx_i,
    output eu_omp_pkg::cplx_float_t [Contexts-1:0] gain_o
);

  import eu_pkg::eu_float_t;
  import eu_omp_pkg::*;

  localparam int unsigned Paths = Cfg.MaxPaths;
  localparam int unsigned RtDepth = Contexts * Paths * Paths;
  localparam int unsigned RtAddrWidth = 2 * PathWidth;
  localparam int unsigned CountWidth = 6;
  localparam int unsigned OpCountWidth = 12;  // operations between two drains
  localparam int unsigned SweepGap = 17;  // issue to writeback of one operation
  localparam int unsigned RamAge = SweepGap + 1;  // R is read one cycle before the rest

  typedef logic [PathWidth-1:0] path_t;
  typedef logic [RtAddrWidth-1:0] rt_addr_t;
  typedef logic [OpCountWidth-1:0] op_count_t;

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
    logic     ctx;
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
    QrBackward
  } qr_state_e;

  function automatic rt_addr_t rt_at(input path_t row, input path_t col);
    return {row, col};
  endfunction

  // REGISTER FILES
  cplx_float_t v_q[Contexts][Paths];  // Gram column, then gains
  cplx_float_t zt_q[Contexts][Paths];  // projections over the diagonal
  eu_float_t d2_q[Contexts][Paths];  // inverse squared diagonal
  cplx_float_t c_q[Contexts];
  eu_float_t dinv_q[Contexts];
  eu_float_t m_q[Contexts];
  eu_float_t e_q[Contexts];
  eu_float_t dd_q[Contexts];

  // SEQUENCER STATE
  qr_state_e state_q[Contexts];
  path_t k_q[Contexts];
  path_t j_q[Contexts];
  logic [CountWidth-1:0] n_q[Contexts];
  logic draining_q[Contexts];
  logic rsqrt_sent_q[Contexts];
  logic dependent_q[Contexts];
  logic [5:0] inflight_q[Contexts];

  // Operation counts for the sweep dependency
  op_count_t issued_q[Contexts];
  op_count_t ripe_q[Contexts];  // SweepGap cycles old
  op_count_t ram_ripe_q[Contexts];  // RamAge cycles old
  op_count_t base_prev_q[Contexts];
  op_count_t base_cur_q[Contexts];
  logic [RamAge-1:0] age_q[Contexts];

  // Current sweep length and operation
  logic [CountWidth-1:0] sweep_len[Contexts];
  op_t op[Contexts];
  logic last_sweep[Contexts];

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      logic [CountWidth-1:0] chain;
      path_t k;
      path_t j;
      logic [CountWidth-1:0] n;
      k = k_q[c];
      j = j_q[c];
      n = n_q[c];
      op[c] = '{
          a_sel: SrcZero,
          b_sel: SrcZero,
          acc_sel: SrcZero,
          dst_sel: SrcZero,
          default: '0
      };
      sweep_len[c] = '0;
      last_sweep[c] = 1'b1;
      chain = '0;
      unique case (state_q[c])
        QrForward: begin
          chain         = (j < k) ? CountWidth'(k - j - 1'b1) : '0;
          sweep_len[c]  = chain + CountWidth'(j < k) + CountWidth'(j != '0);
          last_sweep[c] = (j == k);
          if (n < chain) begin
            op[c].a_sel    = SrcRt;
            op[c].a_conj   = 1'b1;
            op[c].rt_raddr = rt_at(j, path_t'(j + 1'b1 + path_t'(n)));
            op[c].b_sel    = SrcV;
            op[c].b_idx    = j;
            op[c].acc_sel  = SrcV;
            op[c].acc_idx  = path_t'(j + 1'b1 + path_t'(n));
            op[c].dst_sel  = SrcV;
            op[c].dst_idx  = op[c].acc_idx;
          end else if (n == chain && j < k) begin
            op[c].a_sel    = SrcV;
            op[c].a_idx    = j;
            op[c].b_sel    = SrcD2;
            op[c].b_idx    = j;
            op[c].b_neg    = 1'b1;
            op[c].dst_sel  = SrcRt;
            op[c].rt_waddr = rt_at(j, k);
          end else begin
            op[c].a_sel    = SrcV;
            op[c].a_idx    = path_t'(j - 1'b1);
            op[c].a_conj   = 1'b1;
            op[c].b_sel    = SrcRt;
            op[c].rt_raddr = rt_at(path_t'(j - 1'b1), k);
            op[c].acc_sel  = SrcDd;
            op[c].dst_sel  = SrcDd;
          end
        end
        // The new diagonal, |c|^2 and the copy of the older projections
        // into v depend on nothing in this phase, so they share one drain.
        QrDiag: begin
          sweep_len[c] = CountWidth'(k) + CountWidth'(2);
          if (dependent_q[c] && n < 2) begin
            op[c].dst_sel = SrcZero;
          end else if (n == '0) begin
            op[c].a_sel   = SrcDinv;
            op[c].b_sel   = SrcDinv;
            op[c].b_neg   = 1'b1;
            op[c].dst_sel = SrcD2;
            op[c].dst_idx = k;
          end else if (n == 1) begin
            op[c].a_sel   = SrcC;
            op[c].a_conj  = 1'b1;
            op[c].b_sel   = SrcC;
            op[c].b_neg   = 1'b1;
            op[c].dst_sel = SrcM;
          end else begin
            op[c].acc_sel = SrcZt;
            op[c].acc_idx = path_t'(n - CountWidth'(2));
            op[c].dst_sel = SrcV;
            op[c].dst_idx = op[c].acc_idx;
          end
        end
        // The new projection goes to zt and v alike, and E drops by |z_k|^2.
        QrProject: begin
          sweep_len[c] = 3;
          if (n == 2) begin
            op[c].a_sel   = SrcM;
            op[c].b_sel   = SrcD2;
            op[c].b_idx   = k;
            op[c].acc_sel = SrcE;
            op[c].dst_sel = SrcE;
          end else begin
            op[c].a_sel   = SrcC;
            op[c].b_sel   = SrcD2;
            op[c].b_idx   = k;
            op[c].b_neg   = 1'b1;
            op[c].dst_sel = (n == '0) ? SrcZt : SrcV;
            op[c].dst_idx = k;
          end
        end
        QrBackward: begin
          sweep_len[c]   = CountWidth'(j);
          last_sweep[c]  = (j <= path_t'(1));
          op[c].a_sel    = SrcRt;
          op[c].rt_raddr = rt_at(path_t'(j - 1'b1 - path_t'(n)), j);
          op[c].b_sel    = SrcV;
          op[c].b_idx    = j;
          op[c].acc_sel  = SrcV;
          op[c].acc_idx  = path_t'(j - 1'b1 - path_t'(n));
          op[c].dst_sel  = SrcV;
          op[c].dst_idx  = op[c].acc_idx;
        end
        default: ;
      endcase
    end
  end

  // ISSUE
  // Operation n of a substitution sweep reads registers that operation n + 1
  // of the sweep before it wrote, and R that operation n wrote. It waits
  // until the first is SweepGap and the second RamAge cycles old, because R
  // is read in the issue cycle and the registers one cycle later. Counting
  // old operations keeps this exact however the two channels share the
  // issue slots.
  logic [Contexts-1:0] ready;
  logic [Contexts-1:0] writeback_ctx;
  logic [Contexts-1:0] sweep_done;
  logic [Contexts-1:0] sweep_next;
  logic                writeback;
  logic                issue;
  logic                issue_ctx;
  logic                issue_last_q;  // context of the last issue

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      op_count_t ripe;
      op_count_t ram_ripe;
      op_count_t needed;
      op_count_t ram_needed;
      ripe       = ripe_q[c] + op_count_t'(age_q[c][SweepGap-1]);
      ram_ripe   = ram_ripe_q[c] + op_count_t'(age_q[c][RamAge-1]);
      needed     = base_prev_q[c] + op_count_t'(n_q[c]) + op_count_t'(2);
      ram_needed = base_prev_q[c] + op_count_t'(n_q[c]) + op_count_t'(1);
      if (needed > base_cur_q[c]) needed = base_cur_q[c];
      if (ram_needed > base_cur_q[c]) ram_needed = base_cur_q[c];
      ready[c] = !draining_q[c] && (n_q[c] < sweep_len[c]) && (ripe >= needed) &&
                 (ram_ripe >= ram_needed) &&
                 (state_q[c] inside {QrForward, QrDiag, QrProject, QrBackward});
      sweep_done[c] = draining_q[c] && (inflight_q[c] == '0) && !writeback_ctx[c];
      sweep_next[c] = (state_q[c] inside {QrForward, QrBackward}) && !last_sweep[c] &&
                      (n_q[c] >= sweep_len[c]);
    end
  end

  assign issue     = |ready;
  assign issue_ctx = (ready == 2'b11) ? !issue_last_q : ready[1];

  // R ABOVE THE DIAGONAL
  // Row j holds R[j][i] / R[j][j] for i > j, one block of rows a channel.
  logic                        rt_we;
  logic        [RtAddrWidth:0] rt_waddr;
  cplx_float_t                 rt_wdata;
  cplx_float_t                 rt_rdata;

  eu_ram_1r1w #(
      .Depth(RtDepth),
      .Width($bits(cplx_float_t))
  ) u_rt (
      .clk_i  (clk_i),
      .we_i   (rt_we),
      .waddr_i(rt_waddr),
      .wdata_i(rt_wdata),
      .re_i   (issue),
      .raddr_i({issue_ctx, op[issue_ctx].rt_raddr}),
      .rdata_o(rt_rdata)
  );

  // OPERANDS
  logic op_valid_q;
  logic op_ctx_q;
  op_t  op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q   <= 1'b0;
      op_ctx_q     <= 1'b0;
      issue_last_q <= 1'b0;
    end else begin
      op_valid_q <= issue;
      if (issue) begin
        op_ctx_q     <= issue_ctx;
        issue_last_q <= issue_ctx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) op_q <= op[issue_ctx];
  end

  function automatic cplx_float_t source(input logic ctx, input src_e sel, input path_t idx);
    cplx_float_t value;
    value = '0;
    unique case (sel)
      SrcV:    value = v_q[ctx][idx];
      SrcRt:   value = rt_rdata;
      SrcC:    value = c_q[ctx];
      SrcDinv: value.re = dinv_q[ctx];
      SrcD2:   value.re = d2_q[ctx][idx];
      SrcM:    value.re = m_q[ctx];
      SrcE:    value.re = e_q[ctx];
      SrcDd:   value.re = dd_q[ctx];
      SrcZt:   value = zt_q[ctx][idx];
      default: ;
    endcase
    return value;
  endfunction

  cplx_float_t operand_a;
  cplx_float_t operand_b;
  mul_tag_t    mul_tag;

  always_comb begin
    operand_a = source(op_ctx_q, op_q.a_sel, op_q.a_idx);
    operand_b = source(op_ctx_q, op_q.b_sel, op_q.b_idx);
    if (op_q.a_conj) operand_a.im.sign = !operand_a.im.sign;
    if (op_q.b_neg) begin
      operand_b.re.sign = !operand_b.re.sign;
      operand_b.im.sign = !operand_b.im.sign;
    end
    mul_tag.acc = source(op_ctx_q, op_q.acc_sel, op_q.acc_idx);
    mul_tag.dst = '{ctx: op_ctx_q, sel: op_q.dst_sel, idx: op_q.dst_idx, rt_addr: op_q.rt_waddr};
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
  assign rt_waddr = {result_dst.ctx, result_dst.rt_addr};
  assign rt_wdata = result;

  always_comb begin
    writeback_ctx = '0;
    writeback_ctx[result_dst.ctx] = writeback;
  end

  // RECIPROCAL SQUARE ROOT
  // The unit is shared, and channel 0 of the pair goes first when both ask.
  logic      [Contexts-1:0] rsqrt_want;
  logic                     rsqrt_ctx;
  logic                     rsqrt_valid;
  logic                     rsqrt_ctx_out;
  eu_float_t                rsqrt_result;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      rsqrt_want[c] = (state_q[c] == QrRsqrt) && !rsqrt_sent_q[c];
    end
  end
  assign rsqrt_ctx = !rsqrt_want[0];

  eu_fp_rsqrt #(
      .tag_t(logic)
  ) u_rsqrt (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (|rsqrt_want),
      .x_i     (dd_q[rsqrt_ctx]),
      .tag_i   (rsqrt_ctx),
      .valid_o (rsqrt_valid),
      .result_o(rsqrt_result),
      .tag_o   (rsqrt_ctx_out)
  );

  // DEPENDENT ATOMS
  // The new diagonal R[k][k]^2 is the energy of the atom orthogonal to the
  // chosen set. Below 2^-DependentLog2 of the atom's own energy P it is mostly
  // the rounding of the 18-bit Gram sums, and its reciprocal square root would
  // blow up the gains, so the atom takes no column and the pursuit stops.
  eu_float_t                dependent_floor;
  logic      [Contexts-1:0] dependent_new;

  always_comb begin
    dependent_floor     = pilots_i;
    dependent_floor.exp = pilots_i.exp - 8'(DependentLog2);
    for (int c = 0; c < Contexts; c++) begin
      dependent_new[c] = dd_q[c].sign || float_less(dd_q[c], dependent_floor);
    end
  end

  // WRITEBACK
  // The energy is clamped at zero so that rounding never leaves it negative.
  eu_float_t energy_next;
  assign energy_next = result.re.sign ? FloatZero : result.re;

  always_ff @(posedge clk_i) begin
    if (gram_we_i) v_q[sum_ctx_i][gram_idx_i] <= gram_i;
    if (corr_we_i) c_q[sum_ctx_i] <= corr_i;
    if (energy_load_i) e_q[energy_ctx_i] <= energy_i;
    for (int c = 0; c < Contexts; c++) begin
      if (start_i[c]) dd_q[c] <= pilots_i;
    end
    if (rsqrt_valid) dinv_q[rsqrt_ctx_out] <= rsqrt_result;
    if (writeback) begin
      unique case (result_dst.sel)
        SrcV:    v_q[result_dst.ctx][result_dst.idx] <= result;
        SrcZt:   zt_q[result_dst.ctx][result_dst.idx] <= result;
        SrcD2:   d2_q[result_dst.ctx][result_dst.idx] <= result.re;
        SrcM:    m_q[result_dst.ctx] <= result.re;
        SrcE:    e_q[result_dst.ctx] <= energy_next;
        SrcDd:   dd_q[result_dst.ctx] <= result.re;
        default: ;
      endcase
    end
  end

  // SEQUENCERS
  logic [Contexts-1:0] issue_here;
  always_comb begin
    issue_here = '0;
    issue_here[issue_ctx] = issue;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Contexts; c++) begin
        state_q[c]      <= QrIdle;
        k_q[c]          <= '0;
        j_q[c]          <= '0;
        n_q[c]          <= '0;
        draining_q[c]   <= 1'b0;
        rsqrt_sent_q[c] <= 1'b0;
        dependent_q[c]  <= 1'b0;
        inflight_q[c]   <= '0;
        issued_q[c]     <= '0;
        ripe_q[c]       <= '0;
        ram_ripe_q[c]   <= '0;
        base_prev_q[c]  <= '0;
        base_cur_q[c]   <= '0;
        age_q[c]        <= '0;
      end
      done_o <= '0;
    end else begin
      done_o <= '0;
      for (int c = 0; c < Contexts; c++) begin
        logic settle;  // after a drain every operation is ripe, so the counts restart
        logic advance;  // next sweep of a substitution
        settle  = 1'b0;
        advance = 1'b0;
        inflight_q[c] <= inflight_q[c] + 6'(issue_here[c]) - 6'(writeback_ctx[c]);
        age_q[c]      <= {age_q[c][RamAge-2:0], issue_here[c]};
        issued_q[c]   <= issued_q[c] + op_count_t'(issue_here[c]);
        ripe_q[c]     <= ripe_q[c] + op_count_t'(age_q[c][SweepGap-1]);
        ram_ripe_q[c] <= ram_ripe_q[c] + op_count_t'(age_q[c][RamAge-1]);

        if (issue_here[c]) begin
          n_q[c] <= n_q[c] + 1'b1;
          if (n_q[c] + 1'b1 == sweep_len[c]) draining_q[c] <= 1'b1;
        end else if (!draining_q[c] && n_q[c] >= sweep_len[c] &&
                     state_q[c] inside {QrForward, QrDiag, QrProject, QrBackward}) begin
          draining_q[c] <= 1'b1;
        end

        unique case (state_q[c])
          QrIdle: begin
            if (start_i[c]) begin
              state_q[c]     <= QrForward;
              k_q[c]         <= atom_i[c];
              j_q[c]         <= '0;
              dependent_q[c] <= 1'b0;
              settle = 1'b1;
            end
          end
          QrForward: begin
            if (sweep_done[c] && last_sweep[c] && dependent_new[c]) begin
              state_q[c]     <= QrDiag;
              dependent_q[c] <= 1'b1;
              settle = 1'b1;
            end else if (sweep_done[c] || sweep_next[c]) begin
              advance = 1'b1;
              if (last_sweep[c]) begin
                state_q[c]      <= QrRsqrt;
                rsqrt_sent_q[c] <= 1'b0;
              end else begin
                j_q[c] <= j_q[c] + 1'b1;
              end
            end
          end
          QrRsqrt: begin
            if (rsqrt_want[c] && rsqrt_ctx == 1'(c)) rsqrt_sent_q[c] <= 1'b1;
            if (rsqrt_valid && rsqrt_ctx_out == 1'(c)) begin
              state_q[c] <= QrDiag;
              settle = 1'b1;
            end
          end
          // A dependent atom leaves E alone, and the back substitution over
          // the older atoms gives their gains back.
          QrDiag: begin
            if (sweep_done[c]) begin
              settle = 1'b1;
              if (!dependent_q[c]) begin
                state_q[c] <= QrProject;
              end else if (k_q[c] <= path_t'(1)) begin
                state_q[c] <= QrIdle;
                done_o[c]  <= 1'b1;
              end else begin
                state_q[c] <= QrBackward;
                j_q[c]     <= path_t'(k_q[c] - 1'b1);
              end
            end
          end
          QrProject: begin
            if (sweep_done[c]) begin
              settle = 1'b1;
              j_q[c] <= k_q[c];
              if (k_q[c] == '0) begin
                state_q[c] <= QrIdle;
                done_o[c]  <= 1'b1;
              end else begin
                state_q[c] <= QrBackward;
              end
            end
          end
          QrBackward: begin
            if (sweep_done[c] || sweep_next[c]) begin
              advance = 1'b1;
              if (last_sweep[c]) begin
                state_q[c] <= QrIdle;
                done_o[c]  <= 1'b1;
              end else begin
                j_q[c] <= j_q[c] - 1'b1;
              end
            end
          end
          default: state_q[c] <= QrIdle;
        endcase

        if (settle) begin
          n_q[c]         <= '0;
          draining_q[c]  <= 1'b0;
          issued_q[c]    <= '0;
          ripe_q[c]      <= '0;
          ram_ripe_q[c]  <= '0;
          age_q[c]       <= '0;
          base_prev_q[c] <= '0;
          base_cur_q[c]  <= '0;
        end
        if (advance) begin
          n_q[c]         <= '0;
          draining_q[c]  <= 1'b0;
          base_prev_q[c] <= base_cur_q[c];
          base_cur_q[c]  <= issued_q[c];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      dependent_o[c] = dependent_q[c];
      energy_o[c] = e_q[c];
      gain_o[c] = v_q[c][gain_idx_i[c]];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  eu_float_t energy_before[Contexts];
  always_ff @(posedge clk_i) begin
    if (writeback && result_dst.sel == SrcE) energy_before[result_dst.ctx] <= e_q[result_dst.ctx];
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_assert
    a_energy_never_increases :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !($past(
        writeback && result_dst.sel == SrcE && result_dst.ctx == 1'(c)
    ) && !$past(
        energy_load_i && energy_ctx_i == 1'(c)
    )) || ({e_q[c].exp, e_q[c].frac} <= {energy_before[c].exp, energy_before[c].frac}))
    else $error("residual energy of context %0d increased", c);

    a_start_when_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i[c] || (state_q[c] == QrIdle))
    else $error("QR of context %0d started while busy", c);

    a_dependent_after_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !dependent_q[c] || (k_q[c] != '0))
    else $error("first atom of context %0d taken as dependent", c);

    a_no_overrun :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q[c] < 6'd48)
    else $error("QR pipeline count of context %0d out of range", c);
  end

  a_rsqrt_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rsqrt_valid || (state_q[rsqrt_ctx_out] == QrRsqrt))
  else $error("reciprocal square root returned to a context that did not ask");
`endif

endmodule
