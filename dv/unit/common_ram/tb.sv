// RAM wrappers in flops and in tiled macros against an array model.
module sp_harness #(
    parameter int unsigned Depth    = 100,
    parameter int unsigned Width    = 20,
    parameter bit          UseMacro = 1'b0
) (
    input logic clk,
    input logic run
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                 ce = 1'b0;
  logic                 we = 1'b0;
  logic [AddrWidth-1:0] addr = '0;
  logic [    Width-1:0] wdata = '0;
  logic [    Width-1:0] rdata;
  logic [    Width-1:0] model         [Depth];
  bit                   written       [Depth];  // two-state simulator, so no X marks a fresh word
  logic [    Width-1:0] expected = '0;
  logic                 known = 1'b0;
  logic                 check = 1'b0;
  int                   errors = 0;
  int                   reads = 0;

  eu_ram_sp #(
      .Depth   (Depth),
      .Width   (Width),
      .UseMacro(UseMacro)
  ) dut (
      .clk_i  (clk),
      .ce_i   (ce),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) word = Width'({word, $urandom});
    return word;
  endfunction

  // A hot window of addresses makes reads hit recent writes.
  always @(negedge clk) begin
    ce    <= run && ($urandom_range(99) < 80);
    we    <= ($urandom_range(99) < 50);
    addr  <= AddrWidth'(($urandom_range(3) == 0) ? $urandom_range(Depth - 1) : $urandom_range(7));
    wdata <= random_word();
  end

  initial begin
    for (int i = 0; i < Depth; i++) written[i] = 1'b0;
  end

  always @(posedge clk) begin
    if (check && known) begin
      if (rdata !== expected) begin
        $error("sp %0dx%0d: read %h, expected %h", Depth, Width, rdata, expected);
        errors++;
      end
      reads++;
    end
    if (ce) begin
      expected <= model[addr];
      known    <= written[addr];
      if (we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
    end
    check <= ce || check;  // rdata holds while ce is low
  end

endmodule

module rf_harness #(
    parameter int unsigned Depth    = 64,
    parameter int unsigned Width    = 32,
    parameter bit          UseMacro = 1'b0
) (
    input logic clk,
    input logic run
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic                 we = 1'b0;
  logic                 re = 1'b0;
  logic [AddrWidth-1:0] waddr = '0;
  logic [AddrWidth-1:0] raddr = '0;
  logic [    Width-1:0] wdata = '0;
  logic [    Width-1:0] rdata;
  logic [    Width-1:0] model          [Depth];
  bit                   written        [Depth];  // two-state simulator, so no X marks a fresh word
  logic [    Width-1:0] expected = '0;
  logic                 known = 1'b0;
  logic                 check = 1'b0;
  int                   errors = 0;
  int                   reads = 0;
  int                   collisions = 0;

  eu_ram_1r1w #(
      .Depth   (Depth),
      .Width   (Width),
      .UseMacro(UseMacro)
  ) dut (
      .clk_i  (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) word = Width'({word, $urandom});
    return word;
  endfunction

  always @(negedge clk) begin
    we    <= run && ($urandom_range(99) < 60);
    re    <= run && ($urandom_range(99) < 60);
    waddr <= AddrWidth'(($urandom_range(3) == 0) ? $urandom_range(Depth - 1) : $urandom_range(7));
    raddr <= AddrWidth'(($urandom_range(3) == 0) ? $urandom_range(Depth - 1) : $urandom_range(7));
    wdata <= random_word();
  end

  initial begin
    for (int i = 0; i < Depth; i++) written[i] = 1'b0;
  end

  always @(posedge clk) begin
    if (check && known) begin
      if (rdata !== expected) begin
        $error("1r1w %0dx%0d: read %h, expected %h", Depth, Width, rdata, expected);
        errors++;
      end
      reads++;
    end
    if (re) begin
      expected <= model[raddr];
      known    <= written[raddr];
      if (we && waddr == raddr && written[raddr]) collisions++;
    end
    if (we) begin
      model[waddr]   = wdata;
      written[waddr] = 1'b1;
    end
    check <= re || check;
  end

endmodule

module tb;

  logic clk = 1'b0;
  logic run = 1'b0;
  int   seed = 1;

  always #5 clk = !clk;

  sp_harness #(
      .Depth(100),
      .Width(20),
      .UseMacro(1'b0)
  ) u_sp_flops (
      .*
  );
  sp_harness #(
      .Depth(1000),
      .Width(50),
      .UseMacro(1'b1)
  ) u_sp_tiled (
      .*
  );
  sp_harness #(
      .Depth(8192),
      .Width(36),
      .UseMacro(1'b1)
  ) u_sp_fft (
      .*
  );
  sp_harness #(
      .Depth(40),
      .Width(300),
      .UseMacro(1'b1)
  ) u_sp_wide (
      .*
  );
  sp_harness #(
      .Depth(4160),
      .Width(20),
      .UseMacro(1'b1)
  ) u_sp_prototype (
      .*
  );
  rf_harness #(
      .Depth(64),
      .Width(32),
      .UseMacro(1'b0)
  ) u_rf_flops (
      .*
  );
  rf_harness #(
      .Depth(300),
      .Width(70),
      .UseMacro(1'b1)
  ) u_rf_tiled (
      .*
  );
  rf_harness #(
      .Depth(2048),
      .Width(64),
      .UseMacro(1'b1)
  ) u_rf_deep (
      .*
  );

  // DEFAULT MACRO CHOICE
  // Idle wrappers on either side of the 1,024-bit limit, left to their default.
  eu_ram_sp #(
      .Depth(32),
      .Width(32)
  ) u_sp_at_limit (
      .clk_i  (clk),
      .ce_i   (1'b0),
      .we_i   (1'b0),
      .addr_i ('0),
      .wdata_i('0),
      .rdata_o()
  );
  eu_ram_sp #(
      .Depth(33),
      .Width(32)
  ) u_sp_past_limit (
      .clk_i  (clk),
      .ce_i   (1'b0),
      .we_i   (1'b0),
      .addr_i ('0),
      .wdata_i('0),
      .rdata_o()
  );
  eu_ram_1r1w #(
      .Depth(64),
      .Width(16)
  ) u_rf_at_limit (
      .clk_i  (clk),
      .we_i   (1'b0),
      .waddr_i('0),
      .wdata_i('0),
      .re_i   (1'b0),
      .raddr_i('0),
      .rdata_o()
  );
  eu_ram_1r1w #(
      .Depth(40),
      .Width(30)
  ) u_rf_past_limit (
      .clk_i  (clk),
      .we_i   (1'b0),
      .waddr_i('0),
      .wdata_i('0),
      .re_i   (1'b0),
      .raddr_i('0),
      .rdata_o()
  );

  // Expected shapes come from a separate evaluation of the rule (fewest tiles within 10% of the
  // smallest footprint, shapes under 4,096 bits left out), not from the wrappers.
  task automatic check_shape(input string name, input int depth, input int width,
                             input int want_depth, input int want_width, inout int errors);
    $display("%s tiles of %0dx%0d", name, depth, width);
    if (depth != want_depth || width != want_width) begin
      $display("ERROR: %s took tiles of %0dx%0d, expected %0dx%0d", name, depth, width, want_depth,
               want_width);
      errors++;
    end
  endtask

  eu_tb_watchdog #(.DefaultLimit(150_000)) u_watchdog (.clk_i(clk));

  initial begin
    int errors;
    int reads;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    run <= 1'b1;
    repeat (40000) @(posedge clk);
    run <= 1'b0;
    repeat (3) @(posedge clk);

    errors = u_sp_flops.errors + u_sp_tiled.errors + u_sp_fft.errors + u_sp_wide.errors
             + u_sp_prototype.errors + u_rf_flops.errors + u_rf_tiled.errors + u_rf_deep.errors;
    check_shape("sp 1000x50", u_sp_tiled.dut.g_macros.MacroDepth,
                u_sp_tiled.dut.g_macros.MacroWidth, 256, 64, errors);
    check_shape("sp 8192x36", u_sp_fft.dut.g_macros.MacroDepth, u_sp_fft.dut.g_macros.MacroWidth,
                2048, 39, errors);
    check_shape("sp 40x300", u_sp_wide.dut.g_macros.MacroDepth, u_sp_wide.dut.g_macros.MacroWidth,
                128, 64, errors);
    check_shape("sp 4160x20", u_sp_prototype.dut.g_macros.MacroDepth,
                u_sp_prototype.dut.g_macros.MacroWidth, 256, 32, errors);
    check_shape("sp 33x32", u_sp_past_limit.g_macros.MacroDepth,
                u_sp_past_limit.g_macros.MacroWidth, 128, 64, errors);
    check_shape("1r1w 300x70", u_rf_tiled.dut.g_macros.MacroDepth,
                u_rf_tiled.dut.g_macros.MacroWidth, 128, 64, errors);
    check_shape("1r1w 2048x64", u_rf_deep.dut.g_macros.MacroDepth,
                u_rf_deep.dut.g_macros.MacroWidth, 128, 64, errors);
    check_shape("1r1w 40x30", u_rf_past_limit.g_macros.MacroDepth,
                u_rf_past_limit.g_macros.MacroWidth, 64, 64, errors);
    if (u_sp_at_limit.UseMacro || u_rf_at_limit.UseMacro) begin
      $display("ERROR: a 1,024-bit array took macros by default");
      errors++;
    end
    reads = u_sp_flops.reads;
    if (u_sp_tiled.reads < reads) reads = u_sp_tiled.reads;
    if (u_sp_fft.reads < reads) reads = u_sp_fft.reads;
    if (u_sp_prototype.reads < reads) reads = u_sp_prototype.reads;
    if (u_rf_tiled.reads < reads) reads = u_rf_tiled.reads;
    if (u_rf_deep.reads < reads) reads = u_rf_deep.reads;
    $display("fewest checked reads %0d, 1r1w collisions %0d", reads, u_rf_tiled.collisions);
    if (errors == 0 && reads > 10000 && u_rf_tiled.collisions > 100) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
