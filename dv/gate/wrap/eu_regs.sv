// Stand-in for eu_regs that runs its netlist in the top-level bench.
module eu_regs
  import eu_pkg::*;
#(
    parameter eu_cfg_t Cfg = EuCfgDefault,
    parameter type apb_req_t = eu_apb_req_t,
    parameter type apb_rsp_t = eu_apb_rsp_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  apb_req_t           apb_req_i,
    output apb_rsp_t           apb_rsp_o,
    output eu_mode_t           mode_o,
    output logic               capture_en_o,
    output logic               det_en_o,
    input  logic               boundary_i,
    input  logic               claims_held_i,
    input  bank_use_t          bank_use_i,
    output eu_tbl_wr_t         tbl_wr_o,
    input  eu_map_req_t        map_req_a_i,
    output eu_map_rsp_t        map_rsp_a_o,
    input  eu_map_req_t        map_req_b_i,
    output eu_map_rsp_t        map_rsp_b_o,
    output addr_t              desc_base_o,
    output logic        [15:0] desc_count_o,
    output logic        [15:0] desc_tail_o,
    input  logic        [15:0] desc_head_i,
    output logic               desc_clear_o,
    output logic               abort_o,
    input  eu_health_t         health_i,
    input  logic        [31:0] capture_gaps_i,
    input  frame_idx_t         commit_ptr_i,
    input  logic               job_active_i,
    input  eu_job_t            job_i,
    input  logic               refine_no_peak_i,
    input  logic               ring_drop_i,
    input  logic        [ 1:0] packet_drop_i,
    input  irq_vec_t           irq_events_i,
    output logic               irq_o
);

  // The netlist was synthesized from the package's configuration.
  if (Cfg != EuCfgDefault) begin : g_cfg
    $error("eu_regs netlist: instance configuration differs from the synthesized one");
  end

  eu_regs_netlist u_netlist (.*);

  // The top's reset assertion reads each unit's own reset.
  logic rst_n;
  assign rst_n = u_netlist.rst_n;

  // The top's interrupt assertion reads IRQ_ENABLE, which the netlist keeps only in the names of
  // its flops, each holding the inverted bit.
  irq_vec_t irq_enable_q;
  assign irq_enable_q[0]  = ~u_netlist.\irq_enable_q[0]$_DFFE_PN0P_ .QN;
  assign irq_enable_q[1]  = ~u_netlist.\irq_enable_q[1]$_DFFE_PN0P_ .QN;
  assign irq_enable_q[2]  = ~u_netlist.\irq_enable_q[2]$_DFFE_PN0P_ .QN;
  assign irq_enable_q[3]  = ~u_netlist.\irq_enable_q[3]$_DFFE_PN0P_ .QN;
  assign irq_enable_q[4]  = ~u_netlist.\irq_enable_q[4]$_DFFE_PN0P_ .QN;
  assign irq_enable_q[5]  = ~u_netlist.\irq_enable_q[5]$_DFFE_PN0P_ .QN;
  assign irq_enable_q[6]  = ~u_netlist.\irq_enable_q[6]$_DFFE_PN0P_ .QN;
  assign irq_enable_q[7]  = ~u_netlist.\irq_enable_q[7]$_DFFE_PN0P_ .QN;
  assign irq_enable_q[8]  = ~u_netlist.\irq_enable_q[8]$_DFFE_PN0P_ .QN;
  assign irq_enable_q[9]  = ~u_netlist.\irq_enable_q[9]$_DFFE_PN0P_ .QN;
  assign irq_enable_q[10] = ~u_netlist.\irq_enable_q[10]$_DFFE_PN0P_ .QN;

endmodule
