// eu_regs unit bench, every test compiled in and chosen by +test=NAME.
module tb;
  `include "regs_env.svh"

  if (1) begin : g_banks
    `include "regs_banks/test.svh"
  end

  if (1) begin : g_commit
    `include "regs_commit/test.svh"
  end

  if (1) begin : g_drop
    `include "regs_drop/test.svh"

    // The counter instances stay here, because verible parses no parameterized instance
    // at the top level of an include file.
    eu_regs_count #(
        .Width(NarrowWidth),
        .Step (8)
    ) u_narrow_frames (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .event_i(narrow_event),
        .count_o(narrow_frames)
    );

    eu_regs_count #(
        .Width(NarrowWidth),
        .Step (1)
    ) u_narrow_packets (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .event_i(narrow_event),
        .count_o(narrow_packets)
    );

    eu_regs_count #(
        .Width(OddWidth),
        .Step (OddStep)
    ) u_odd (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .event_i(narrow_event),
        .count_o(odd_count)
    );

    // Counters that take up to three events a cycle, as DROP_PACKETS takes two.
    eu_regs_count #(
        .Width     (NarrowWidth),
        .Step      (1),
        .EventWidth(2)
    ) u_narrow_counted (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .event_i(narrow_count),
        .count_o(narrow_counted)
    );

    eu_regs_count #(
        .Width     (OddWidth),
        .Step      (OddStep),
        .EventWidth(2)
    ) u_odd_counted (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .event_i(narrow_count),
        .count_o(odd_counted)
    );
  end

  if (1) begin : g_header
    `include "regs_header/test.svh"
  end

  if (1) begin : g_irq
    `include "regs_irq/test.svh"
  end

  if (1) begin : g_map
    `include "regs_map/test.svh"
  end

  if (1) begin : g_refine
    `include "regs_refine/test.svh"
  end

  if (1) begin : g_reset
    `include "regs_reset/test.svh"
  end

  if (1) begin : g_rules
    `include "regs_rules/test.svh"
  end

endmodule
