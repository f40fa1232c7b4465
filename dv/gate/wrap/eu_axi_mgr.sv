// Stand-in for eu_axi_mgr that runs its netlist in the top-level bench.
module eu_axi_mgr
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault,
    parameter type mem_req_t = eu_mem_req_t,
    parameter type mem_rsp_t = eu_mem_rsp_t,
    parameter type axi_req_t = eu_axi_req_t,
    parameter type axi_rsp_t = eu_axi_rsp_t,
    parameter int unsigned WrOrderDepth = 8
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  mem_req_t [NumMemPorts-1:0] mem_req_i,
    output mem_rsp_t [NumMemPorts-1:0] mem_rsp_o,
    output axi_req_t                   axi_req_o,
    input  axi_rsp_t                   axi_rsp_i
);

  // The netlist was synthesized from the package's configuration and the default depth.
  if (Cfg != EuCfgDefault || WrOrderDepth != 8) begin : g_cfg
    $error("eu_axi_mgr netlist: instance parameters differ from the synthesized ones");
  end

  eu_axi_mgr_netlist u_netlist (.*);

  // The top's reset assertion reads each unit's own reset.
  logic rst_n;
  assign rst_n = u_netlist.rst_n;

endmodule
