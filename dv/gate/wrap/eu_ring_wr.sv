// Stand-in for eu_ring_wr that runs its netlist in the top-level bench.
module eu_ring_wr
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg       = EuCfgDefault,
    parameter type     mem_req_t = eu_mem_req_t,
    parameter type     mem_rsp_t = eu_mem_rsp_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  eu_mode_t     mode_i,
    input  logic         bb_valid_i,
    input  eu_bb_frame_t bb_frame_i,
    output mem_req_t     mem_req_o,
    input  mem_rsp_t     mem_rsp_i,
    output frame_idx_t   commit_ptr_o,
    input  logic         protect_valid_i,
    input  frame_idx_t   protect_ptr_i,
    output logic         drop_o,
    output frame_idx_t   drop_index_o,
    output logic         error_o
);

  // The netlist was synthesized from the package's configuration.
  if (Cfg != EuCfgDefault) begin : g_cfg
    $error("eu_ring_wr netlist: instance configuration differs from the synthesized one");
  end

  eu_ring_wr_netlist u_netlist (.*);

  // The top's reset assertion reads each unit's own reset.
  logic rst_n;
  assign rst_n = u_netlist.rst_n;

endmodule
