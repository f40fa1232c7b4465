// Sequential restoring divider, one quotient bit per cycle.
module eu_div #(
    parameter int unsigned NumWidth = 32,
    parameter int unsigned DenWidth = 32,
    parameter int unsigned QuoWidth = 32
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,
    input  logic [NumWidth-1:0] num_i,
    input  logic [DenWidth-1:0] den_i,
    output logic                busy_o,
    output logic                done_o,
    output logic [QuoWidth-1:0] quo_o,
    output logic [DenWidth-1:0] rem_o,
    output logic                div_zero_o
);

  // The quotient is limited to its QuoWidth low bits. A quotient that does
  // not fit, and a zero divisor, give all ones and leave rem_o undefined.
  localparam int unsigned HighWidth = (NumWidth > QuoWidth) ? NumWidth - QuoWidth : 1;
  localparam int unsigned RemWidth = ((HighWidth > DenWidth) ? HighWidth : DenWidth) + 1;
  localparam int unsigned StepWidth = $clog2(QuoWidth + 1);

  typedef enum logic [1:0] {
    StIdle,
    StRun,
    StDone
  } state_e;

  state_e                 state_q;
  logic   [StepWidth-1:0] step_q;
  // The guard bit of the partial remainder never reaches rem_o.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [ RemWidth-1:0] rem_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [ QuoWidth-1:0] quo_q;  // dividend bits shift out as quotient bits shift in
  logic   [ DenWidth-1:0] den_q;
  logic                   overflow_q;
  logic                   zero_q;
  logic   [ RemWidth-1:0] rem_shift;
  logic   [ RemWidth-1:0] rem_diff;
  logic                   fits;
  logic   [ RemWidth-1:0] start_rem;
  logic   [ QuoWidth-1:0] start_low;

  // OPERAND SPLIT
  if (NumWidth > QuoWidth) begin : g_high
    assign start_rem = RemWidth'(num_i[NumWidth-1:QuoWidth]);
    assign start_low = num_i[QuoWidth-1:0];
  end else begin : g_low
    assign start_rem = '0;
    assign start_low = QuoWidth'(num_i);
  end

  // RESTORING STEP
  assign rem_shift = {rem_q[RemWidth-2:0], quo_q[QuoWidth-1]};
  assign rem_diff  = rem_shift - RemWidth'(den_q);
  assign fits      = (rem_shift >= RemWidth'(den_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      step_q     <= '0;
      overflow_q <= 1'b0;
      zero_q     <= 1'b0;
    end else begin
      case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q    <= StRun;
            step_q     <= StepWidth'(QuoWidth - 1);
            zero_q     <= (den_i == '0);
            overflow_q <= (start_rem >= RemWidth'(den_i));
          end
        end
        StRun: begin
          if (step_q == '0) begin
            state_q <= StDone;
          end
          step_q <= step_q - 1'b1;
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      rem_q <= start_rem;
      quo_q <= start_low;
      den_q <= den_i;
    end else if (state_q == StRun) begin
      rem_q <= fits ? rem_diff : rem_shift;
      quo_q <= {quo_q[QuoWidth-2:0], fits};
    end
  end

  assign busy_o     = (state_q != StIdle);
  assign done_o     = (state_q == StDone);
  assign quo_o      = (overflow_q || zero_q) ? '1 : quo_q;
  assign rem_o      = rem_q[DenWidth-1:0];
  assign div_zero_o = zero_q;

  // ASSERTIONS
  no_start_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && busy_o))
  else $error("eu_div started while busy");
  done_after_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !($past(done_o) && done_o))
  else $error("eu_div done is not a single pulse");

endmodule
