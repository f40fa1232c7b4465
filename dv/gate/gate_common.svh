// Included in the body of every gate-level bench, ahead of its design and checks. The bench
// defines check_outputs, which is called at every sample point.

localparam realtime Period = 3.0ns;  // 333 MHz core clock
localparam int unsigned HoldCycles = 4;  // rising edges with the reset asserted
localparam int unsigned ErrorLimit = 20;  // errors printed in full
localparam int unsigned WatchdogCycles = 200_000;

// Errors are counted by kind, so that the runner can tell an unknown output from a transfer
// accepted in reset and from a wrong result.
typedef enum int unsigned {
  KindUnknown,
  KindReset,
  KindResult
} kind_e;

// CLOCK AND RESET
logic clk = 1'b0;
logic rst_n = 1'b1;
logic in_reset = 1'b1;  // from the start until the edge on which the design leaves reset
logic released = 1'b0;  // rst_n has risen
logic no_reset = 1'b0;  // negative control: the reset is never asserted
int unsigned cycle = 0;
int unsigned errors = 0;
int unsigned kind_errors[3] = '{0, 0, 0};
int unsigned checked = 0;  // samples taken after the exit edge

always #(Period / 2) clk = ~clk;
always @(posedge clk) cycle <= cycle + 1;

// The reset falls shortly after time zero, so every flop starts at X and sees a falling edge. It
// rises at a falling clock edge, away from the edge that the design's reset flop samples.
task automatic reset_sequence(input int unsigned exit_edges);
  no_reset = $test$plusargs("no_reset");
  #(Period / 8);
  if (!no_reset) rst_n = 1'b0;
  repeat (HoldCycles) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  released = 1'b1;
  repeat (exit_edges) @(posedge clk);
  in_reset = 1'b0;
endtask

initial begin
  #(Period * WatchdogCycles);
  report(KindResult, "watchdog expired");
  finish("watchdog");
end

// SAMPLING
// Outputs are sampled a quarter period after each clock edge, so every input change driven on
// an edge has settled.
always @(clk) begin
  #(Period / 4);
  check_outputs();
  if (!in_reset) check_macros();
  if (!in_reset) checked++;
end

task automatic report(input kind_e kind, input string what);
  errors++;
  kind_errors[kind]++;
  if (errors <= ErrorLimit && in_reset) $display("gate: %s at cycle %0d in reset", what, cycle);
  if (errors <= ErrorLimit && !in_reset) $display("gate: %s at cycle %0d after reset", what, cycle);
  // The negative control only needs its first error.
  if (no_reset) finish("without reset");
endtask

// CHECKS
// Icarus 13 gave $isunknown true on a known concatenation, so a reduction finds X and Z instead.
`define GATE_UNKNOWN(sig) ((^(sig)) === 1'bx)
`define GATE_RESET(sig) \
  if (`GATE_UNKNOWN(sig)) report(KindUnknown, $sformatf("%s is %b in reset", `"sig`", (sig))); \
  else if ((sig) != '0) report(KindReset, $sformatf("%s is %b, must be 0", `"sig`", (sig)));
`define GATE_KNOWN(sig) \
  if (`GATE_UNKNOWN(sig)) \
    report(KindUnknown, $sformatf("%s is %b, must be known", `"sig`", (sig)));
`define GATE_KNOWN_IF(qual, sig) \
  if ((qual) === 1'b1 && `GATE_UNKNOWN(sig)) \
    report(KindUnknown, $sformatf("%s is %b while %s", `"sig`", (sig), `"qual`"));
`define GATE_EQUAL(value, expected) \
  if ((value) !== (expected)) \
    report(KindResult, $sformatf("%s is %h, expected %h", `"value`", (value), (expected)));

// The runner writes check_macros from the netlist's macro instances.
`include "gate_macros.svh"

// Waits for a condition at the falling edges, for at most a number of cycles. A condition on a
// ready that holds there completes its handshake on the next rising edge.
`define GATE_WAIT(cond, limit) \
  begin \
    int unsigned waited; \
    waited = 0; \
    @(negedge clk); \
    while ((cond) !== 1'b1 && waited < (limit)) begin \
      @(negedge clk); \
      waited++; \
    end \
    if ((cond) !== 1'b1) \
      report(KindResult, $sformatf("time-out after %0d cycles on %s", limit, `"cond`")); \
  end

// Inputs change an eighth of a period after the rising edge, and models of the neighbours take
// their handshakes at the falling edge, to avoid a race with the design's flops.
task automatic next_cycle();
  @(posedge clk);
  #(Period / 8);
endtask

// One line per kind of error, which the runner reads.
task automatic finish(input string name);
  if (checked == 0) begin
    errors++;
    kind_errors[KindResult]++;
    $display("gate: no sample after reset");
  end
  $display("gate: %0d samples checked after reset, %0d cycles", checked, cycle);
  $display("gate: errors unknown %0d reset %0d result %0d", kind_errors[KindUnknown],
           kind_errors[KindReset], kind_errors[KindResult]);
  if (errors == 0) $display("gate: PASS %s", name);
  else $display("gate: FAIL %s, %0d errors", name, errors);
  $finish;
endtask
