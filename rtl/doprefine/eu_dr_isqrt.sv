// Pipelined integer square root, two result bits per stage.
module eu_dr_isqrt #(
    parameter  int unsigned RootWidth = 24,
    localparam int unsigned InWidth   = 2 * RootWidth
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  logic [  InWidth-1:0] value_i,
    output logic                 valid_o,  // RootWidth / 2 cycles after valid_i
    output logic [RootWidth-1:0] root_o    // floor of the root
);

  localparam int unsigned Stages = RootWidth / 2;
  localparam int unsigned RemWidth = RootWidth + 2;

  if (RootWidth % 2 != 0) begin : g_width_check
    $error("eu_dr_isqrt takes an even root width");
  end

  logic [Stages:0] valid_q;
  logic [InWidth-1:0] value_q[Stages+1];
  logic [RemWidth-1:0] rem_q[Stages+1];
  logic [RootWidth-1:0] root_q[Stages+1];

  always_comb begin
    valid_q[0] = valid_i;
    value_q[0] = value_i;
    rem_q[0]   = '0;
    root_q[0]  = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[Stages:1] <= '0;
    end else begin
      valid_q[Stages:1] <= valid_q[Stages-1:0];
    end
  end

  // DIGIT STAGES
  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    always_ff @(posedge clk_i) begin
      logic [  InWidth-1:0] value;
      logic [ RemWidth-1:0] rem;
      logic [RootWidth-1:0] root;
      logic [ RemWidth-1:0] trial;
      value = value_q[stage];
      rem   = rem_q[stage];
      root  = root_q[stage];
      for (int digit = 0; digit < 2; digit++) begin
        rem   = {rem[RemWidth-3:0], value[InWidth-1-:2]};
        value = value << 2;
        trial = {root, 2'b01};
        if (rem >= trial) begin
          rem  = rem - trial;
          root = {root[RootWidth-2:0], 1'b1};
        end else begin
          root = {root[RootWidth-2:0], 1'b0};
        end
      end
      value_q[stage+1] <= value;
      rem_q[stage+1]   <= rem;
      root_q[stage+1]  <= root;
    end
  end

  assign valid_o = valid_q[Stages];
  assign root_o  = root_q[Stages];

  // ASSERTIONS
`ifndef SYNTHESIS
  typedef logic [2*InWidth-1:0] wide_t;

  logic  [InWidth-1:0] check_value_q[Stages];
  wide_t               root_square;
  wide_t               next_square;

  always_ff @(posedge clk_i) begin
    check_value_q[0] <= value_i;
    for (int stage = 1; stage < Stages; stage++) begin
      check_value_q[stage] <= check_value_q[stage-1];
    end
  end

  assign root_square = wide_t'(root_o) * wide_t'(root_o);
  assign next_square = root_square + 2 * wide_t'(root_o) + 1;

  root_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> root_square <= wide_t'(check_value_q[Stages-1])
      && next_square > wide_t'(check_value_q[Stages-1]))
  else $error("%m: square root out of range");
`endif

endmodule
