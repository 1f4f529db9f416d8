// Netlist in place of the RTL top

module tb_netlist_dut
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          req_valid_i,
    input  mesh_req_t     req_flit_i,
    output logic          req_credit_o,
    output logic          snp_valid_o,
    output mesh_snp_t     snp_flit_o,
    input  logic          snp_credit_i,
    output logic          cmp_valid_o,
    output mesh_cmp_out_t cmp_flit_o,
    input  logic          cmp_credit_i,
    input  logic          rsp_valid_i,
    input  mesh_cmp_in_t  rsp_flit_i,
    output logic          rsp_credit_o,
    input  logic          din_valid_i,
    input  mesh_dat_in_t  din_flit_i,
    output logic          din_credit_o,
    output logic          dout_valid_o,
    output mesh_dat_out_t dout_flit_o,
    input  logic          dout_credit_i,
    output axi_req_t      axi_req_o,
    input  axi_rsp_t      axi_rsp_i,
    input  apb_req_t      apb_req_i,
    output apb_rsp_t      apb_rsp_o,
    output logic          irq_o,
    output obs_t          obs_o
);

  // The netlist's ports are flat vectors of the same widths as the structs
`ifdef RL_SMALL
  rl_llc_small u_netlist (
`else
  rl_llc_large u_netlist (
`endif
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_flit_i   (req_flit_i),
      .req_credit_o (req_credit_o),
      .snp_valid_o  (snp_valid_o),
      .snp_flit_o   (snp_flit_o),
      .snp_credit_i (snp_credit_i),
      .cmp_valid_o  (cmp_valid_o),
      .cmp_flit_o   (cmp_flit_o),
      .cmp_credit_i (cmp_credit_i),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_flit_i   (rsp_flit_i),
      .rsp_credit_o (rsp_credit_o),
      .din_valid_i  (din_valid_i),
      .din_flit_i   (din_flit_i),
      .din_credit_o (din_credit_o),
      .dout_valid_o (dout_valid_o),
      .dout_flit_o  (dout_flit_o),
      .dout_credit_i(dout_credit_i),
      .axi_req_o    (axi_req_o),
      .axi_rsp_i    (axi_rsp_i),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .irq_o        (irq_o),
      .obs_o        (obs_o)
  );

endmodule
