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
    output eu_omp_pkg::cplx_float_t [Contexts-1:0] gain_o,
    // one product for the stop threshold, in a free slot of the first multiplier
    input logic ext_valid_i,
    input eu_pkg::eu_float_t ext_a_i,
    input eu_pkg::eu_float_t ext_b_i,
    input logic ext_ctx_i,
    output logic ext_take_o,
    output logic ext_valid_o,
    output eu_pkg::eu_float_t ext_result_o,
    output logic ext_ctx_o
);

  import eu_pkg::eu_float_t;
  import eu_omp_pkg::*;
  import eu_omp_qr_pkg::*;

  localparam int unsigned Paths = Cfg.MaxPaths;
  localparam int unsigned RamDepth = Contexts * Paths * Paths;
  localparam int unsigned RtAddrWidth = 2 * PathWidth;

  typedef logic [PathWidth-1:0] path_t;
  typedef logic [RtAddrWidth-1:0] rt_addr_t;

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
  } acc_tag_t;

  typedef struct packed {
    logic     ext;  // stop threshold, not an operation
    acc_tag_t op;
  } mul_tag_t;

  // REGISTER FILES
  cplx_float_t v_q[Contexts][Paths];  // Gram column, then gains
  cplx_float_t c_q[Contexts];
  eu_float_t dinv_q[Contexts];
  eu_float_t m_q[Contexts];
  eu_float_t e_q[Contexts];
  eu_float_t dd_q[Contexts];

  // ISSUE
  // The channels take the issue slot in turn when both are ready. An operation
  // that reads the RAM waits while a write is held for the port.
  logic [Contexts-1:0] ready;
  logic [Contexts-1:0] ready_free;
  op_t op[Contexts];
  logic [Contexts-1:0] writeback_ctx;
  logic writeback;
  logic issue;
  logic issue_ctx;
  logic issue_last_q;  // context of the last issue
  logic held_q;  // write waiting for the port

  function automatic logic reads_ram(input src_e a_sel, input src_e b_sel, input src_e acc_sel);
    return (a_sel == SrcRt) || (b_sel == SrcRt) || (b_sel == SrcD2) || (acc_sel == SrcZt);
  endfunction

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      ready_free[c] = ready[c] && !(held_q && reads_ram(op[c].a_sel, op[c].b_sel, op[c].acc_sel));
    end
  end

  assign issue     = |ready_free;
  assign issue_ctx = (ready_free == 2'b11) ? !issue_last_q : ready_free[1];

  // R, PROJECTIONS AND DIAGONALS
  // Row j of a channel's block holds R[j][i] / R[j][j] for i > j. zt[i] takes the diagonal
  // entry (i, i) and the inverse squared diagonal of atom i an entry in the lower left quarter,
  // so the three share one single-port RAM. No operation reads two of them, so one read in the
  // issue cycle serves every operation. A writeback that meets a read is held one cycle, and
  // the reads wait for it, so every entry is still written before any operation reads it.
  localparam int unsigned RamAddrWidth = RtAddrWidth + 1;

  typedef logic [RamAddrWidth-1:0] ram_addr_t;

  function automatic ram_addr_t zt_addr(input logic ctx, input path_t idx);
    return {ctx, idx, idx};
  endfunction

  function automatic ram_addr_t d2_addr(input logic ctx, input path_t idx);
    return {ctx, 1'b1, idx[PathWidth-2:0], PathWidth'(idx[PathWidth-1])};
  endfunction

  op_t         issue_op;
  logic        ram_read;
  logic        ram_write;
  logic        wb_write;
  ram_addr_t   read_addr;
  ram_addr_t   wb_addr;
  ram_addr_t   held_addr_q;
  cplx_float_t held_data_q;
  cplx_float_t result;
  dst_t        result_dst;
  cplx_float_t ram_rdata;

  assign issue_op = op[issue_ctx];
  assign ram_read = issue && reads_ram(issue_op.a_sel, issue_op.b_sel, issue_op.acc_sel);
  assign wb_write = writeback && (result_dst.sel inside {SrcRt, SrcZt, SrcD2});

  always_comb begin
    if (issue_op.acc_sel == SrcZt) read_addr = zt_addr(issue_ctx, issue_op.acc_idx);
    else if (issue_op.b_sel == SrcD2) read_addr = d2_addr(issue_ctx, issue_op.b_idx);
    else read_addr = {issue_ctx, issue_op.rt_raddr};
    unique case (result_dst.sel)
      SrcZt:   wb_addr = zt_addr(result_dst.ctx, result_dst.idx);
      SrcD2:   wb_addr = d2_addr(result_dst.ctx, result_dst.idx);
      default: wb_addr = {result_dst.ctx, result_dst.rt_addr};
    endcase
  end

  assign ram_write = held_q || (wb_write && !ram_read);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= wb_write && (ram_read || held_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_write && (ram_read || held_q)) begin
      held_addr_q <= wb_addr;
      held_data_q <= result;
    end
  end

  eu_ram_sp #(
      .Depth(RamDepth),
      .Width($bits(cplx_float_t))
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_read || ram_write),
      .we_i   (ram_write),
      .addr_i (ram_write ? (held_q ? held_addr_q : wb_addr) : read_addr),
      .wdata_i(held_q ? held_data_q : result),
      .rdata_o(ram_rdata)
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
      SrcRt:   value = ram_rdata;
      SrcC:    value = c_q[ctx];
      SrcDinv: value.re = dinv_q[ctx];
      SrcD2:   value.re = ram_rdata.re;
      SrcM:    value.re = m_q[ctx];
      SrcE:    value.re = e_q[ctx];
      SrcDd:   value.re = dd_q[ctx];
      SrcZt:   value = ram_rdata;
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
    mul_tag.ext = ext_take_o;
    mul_tag.op.acc = source(op_ctx_q, op_q.acc_sel, op_q.acc_idx);
    mul_tag.op.dst = '{
        ctx: op_ctx_q,
        sel: op_q.dst_sel,
        idx: op_q.dst_idx,
        rt_addr: op_q.rt_waddr
    };
    if (ext_take_o) mul_tag.op.dst.ctx = ext_ctx_i;
  end

  // COMPLEX PRODUCT
  // The stop threshold takes the first multiplier in a cycle without an
  // operation, and its product leaves the pipeline there.
  logic      prod_valid;
  logic      op_prod_valid;
  eu_float_t prod          [4];
  mul_tag_t  prod_tag;

  assign ext_take_o = ext_valid_i && !op_valid_q;

  eu_fp_mul #(
      .tag_t(mul_tag_t)
  ) u_mul_rr (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (op_valid_q || ext_take_o),
      .a_i     (ext_take_o ? ext_a_i : operand_a.re),
      .b_i     (ext_take_o ? ext_b_i : operand_b.re),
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

  assign op_prod_valid = prod_valid && !prod_tag.ext;
  assign ext_valid_o   = prod_valid && prod_tag.ext;
  assign ext_result_o  = prod[0];
  assign ext_ctx_o     = prod_tag.op.dst.ctx;

  // PRODUCT SUMS
  logic        sum_valid;
  cplx_float_t sum;
  acc_tag_t    sum_tag;

  eu_fp_add #(
      .tag_t(acc_tag_t)
  ) u_sum_re (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (op_prod_valid),
      .a_i     (prod[0]),
      .b_i     (prod[1]),
      .sub_i   (1'b1),
      .tag_i   (prod_tag.op),
      .valid_o (sum_valid),
      .result_o(sum.re),
      .tag_o   (sum_tag)
  );

  eu_fp_add #(
      .tag_t(logic)
  ) u_sum_im (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (op_prod_valid),
      .a_i     (prod[2]),
      .b_i     (prod[3]),
      .sub_i   (1'b0),
      .tag_i   (1'b0),
      .valid_o (),
      .result_o(sum.im),
      .tag_o   ()
  );

  // ACCUMULATE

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

  for (genvar c = 0; c < Contexts; c++) begin : g_seq
    eu_omp_qr_seq #(
        .Cfg (Cfg),
        .op_t(op_t)
    ) u_seq (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_i        (start_i[c]),
        .atom_i         (atom_i[c]),
        .dependent_new_i(dependent_new[c]),
        .issue_i        (issue_here[c]),
        .writeback_i    (writeback_ctx[c]),
        .rsqrt_take_i   (rsqrt_ctx == 1'(c)),
        .rsqrt_done_i   (rsqrt_valid && rsqrt_ctx_out == 1'(c)),
        .ready_o        (ready[c]),
        .op_o           (op[c]),
        .rsqrt_want_o   (rsqrt_want[c]),
        .done_o         (done_o[c]),
        .dependent_o    (dependent_o[c])
    );
  end

  // OUTPUTS
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      energy_o[c] = e_q[c];
      gain_o[c]   = v_q[c][gain_idx_i[c]];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  eu_float_t energy_before[Contexts];
  always_ff @(posedge clk_i) begin
    if (writeback && result_dst.sel == SrcE) energy_before[result_dst.ctx] <= e_q[result_dst.ctx];
  end

  a_ram_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !issue || $countones(
      {issue_op.a_sel == SrcRt, issue_op.b_sel == SrcRt,
                          issue_op.b_sel == SrcD2, issue_op.acc_sel == SrcZt}
  ) <= 1)
  else $error("operation reads two entries of the QR RAM");

  a_ram_ports :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !issue || !(issue_op.a_sel inside {SrcZt, SrcD2} || issue_op.b_sel == SrcZt ||
                issue_op.acc_sel inside {SrcD2, SrcRt}))
  else $error("zt, the diagonal or R read through another operand");

  // A read in the cycle of a write to the same entry would return the old word.
  a_ram_written_before_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(ram_read && wb_write && wb_addr == read_addr))
  else $error("QR RAM entry read in the cycle of its write");

  a_ram_held_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(held_q && ram_read))
  else $error("QR RAM read while a write is held");

  for (genvar c = 0; c < Contexts; c++) begin : g_assert
    a_energy_never_increases :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !($past(
        writeback && result_dst.sel == SrcE && result_dst.ctx == 1'(c)
    ) && !$past(
        energy_load_i && energy_ctx_i == 1'(c)
    )) || ({e_q[c].exp, e_q[c].frac} <= {energy_before[c].exp, energy_before[c].frac}))
    else $error("residual energy of context %0d increased", c);
  end
`endif

endmodule
