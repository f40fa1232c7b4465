// Capture stop checker, modelling the frames taken and discarded and the outputs they owe.
module capture_stop_chk
  import eu_pkg::*;
#(
    parameter int unsigned MaxLatency = 133  // take to output, core cycles
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             enable_i,
    input logic       [6:0] ratio_i,
    input logic             pop_i,
    input logic             take_i,
    input logic             bb_valid_i,
    input frame_idx_t       bb_index_i,
    input logic             skip_i,
    input frame_idx_t       next_index_i,
    input logic             gap_i
);

  localparam int unsigned MaxReports = 10;

  typedef struct {
    longint unsigned index;    // next index reported with the pulse
    longint unsigned outputs;  // baseband frames out before it
    longint unsigned cycle;
  } stop_t;

  int unsigned     errors = 0;
  int unsigned     skips = 0;
  int unsigned     gap_checks = 0;
  int unsigned     latency_max = 0;
  stop_t           stops                                               [$];

  // MODEL
  // Frame n since the core reset, discarded frames included, owes one output when it is taken and
  // n mod 2R is 2R - 1. The first index that no taken frame owes is then the count of such takes.
  longint unsigned cycle = 0;
  longint unsigned popped;
  longint unsigned owing;
  longint unsigned outputs;
  longint unsigned take_cycle                                          [$];
  bit              armed;  // the next discard is a stop
  bit              skip_due;  // a stop in the cycle before
  longint unsigned index_due;  // owing as it stood in the cycle before

  // Cleared between cases, the count of errors kept.
  function automatic void clear_counts();
    skips       = 0;
    gap_checks  = 0;
    latency_max = 0;
    stops.delete();
  endfunction

  always @(posedge clk_i) begin
    int unsigned two_r;
    bit          discard;
    bit          owes;
    string       problem;

    cycle <= cycle + 1;
    two_r = 2 * ((ratio_i == 0) ? 1 : int'(ratio_i));
    if (!rst_ni) begin
      popped    = 0;
      owing     = 0;
      outputs   = 0;
      armed     = 1'b0;
      skip_due  = 1'b0;
      index_due = 0;
      take_cycle.delete();
    end else begin
      discard = pop_i && !take_i;
      owes    = take_i && (popped % two_r == two_r - 1);
      problem = "";

      // frames and outputs
      if (discard && enable_i) problem = "frame discarded with the enable high";
      if (bb_valid_i) begin
        if (take_cycle.size() == 0) begin
          problem = "output with no taken frame owing it";
        end else begin
          if (cycle - take_cycle[0] > latency_max) latency_max = int'(cycle - take_cycle[0]);
          if (cycle - take_cycle[0] > MaxLatency) problem = "output too late after its take";
          void'(take_cycle.pop_front());
        end
        if (bb_index_i != frame_idx_t'(outputs)) problem = "output index out of order";
      end

      // stop pulse and next index, both one cycle after the cycle they describe
      if (skip_i && !skip_due) problem = "stop pulse without a first discard";
      if (!skip_i && skip_due) problem = "no stop pulse after the first discard";
      if (next_index_i != frame_idx_t'(index_due)) problem = "next index off the model";
      if (problem != "") begin
        errors++;
        if (errors <= MaxReports) begin
          $display("ERROR: %s at cycle %0d, next index %0d against %0d, output index %0d of %0d",
                   problem, cycle, next_index_i, index_due, bb_index_i, outputs);
        end
      end
      if (skip_i) begin
        skips++;
        stops.push_back('{next_index_i, outputs, cycle});
      end
      if (gap_i) gap_checks++;

      // next state
      skip_due  = discard && armed;
      index_due = owing;
      if (enable_i) armed = 1'b1;
      else if (discard) armed = 1'b0;
      if (owes) begin
        owing++;
        take_cycle.push_back(cycle);
      end
      if (bb_valid_i) outputs++;
      if (pop_i) popped++;
    end
  end

endmodule
