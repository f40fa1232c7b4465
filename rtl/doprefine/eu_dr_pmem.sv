// One profile memory, a one-port RAM of 2 RefineWinMax words and a register for the last lag.
module eu_dr_pmem #(
    parameter  int unsigned Depth     = 2049,
    parameter  int unsigned Width     = 30,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // The window has 2 W + 1 lags, so a RAM of all of them would be one word past a macro and
  // take a second row of tiles. The last lag is kept in a register instead.
  localparam int unsigned RamDepth = Depth - 1;
  localparam int unsigned RamAddrWidth = (RamDepth > 1) ? $clog2(RamDepth) : 1;

  logic             in_ram;
  logic             top_sel_q;  // the last access went to the register
  logic [Width-1:0] top_q;
  logic [Width-1:0] ram_rdata;

  assign in_ram = 32'(addr_i) < RamDepth;

  eu_ram_sp #(
      .Depth(RamDepth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ce_i && in_ram),
      .we_i   (we_i),
      .addr_i (RamAddrWidth'(addr_i)),
      .wdata_i(wdata_i),
      .rdata_o(ram_rdata)
  );

  // LAST LAG
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_sel_q <= 1'b0;
      top_q     <= '0;
    end else if (ce_i) begin
      top_sel_q <= !in_ram;
      if (we_i && !in_ram) begin
        top_q <= wdata_i;
      end
    end
  end

  // A read of the register returns its word after the edge, as the RAM does. Only a write
  // changes it, and no read result is used after a write.
  assign rdata_o = top_sel_q ? top_q : ram_rdata;

  // ASSERTIONS
  address_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ce_i |-> 32'(addr_i) < Depth)
  else $error("eu_dr_pmem address %0d past %0d lags", addr_i, Depth);

endmodule
