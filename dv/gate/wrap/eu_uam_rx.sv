// Stand-in for eu_uam_rx that runs the block's netlist in the top-level bench.
module eu_uam_rx
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault,
    parameter type apb_req_t = eu_apb_req_t,
    parameter type apb_rsp_t = eu_apb_rsp_t,
    parameter type axi_req_t = eu_axi_req_t,
    parameter type axi_rsp_t = eu_axi_rsp_t,
    parameter type mem_req_t = eu_mem_req_t,
    parameter type mem_rsp_t = eu_mem_rsp_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           tdm_bclk_i,
    input  logic                           tdm_rst_ni,
    input  logic                           tdm_fsync_i,
    input  logic     [Cfg.NumTdmLines-1:0] tdm_data_i,
    input  apb_req_t                       apb_req_i,
    output apb_rsp_t                       apb_rsp_o,
    output axi_req_t                       axi_req_o,
    input  axi_rsp_t                       axi_rsp_i,
    output logic                           irq_o
);

  // The netlist was synthesized from the package's configuration.
  if (Cfg != EuCfgDefault) begin : g_cfg
    $error("eu_uam_rx netlist: instance configuration differs from the synthesized one");
  end

  eu_uam_rx_netlist u_netlist (.*);

endmodule
