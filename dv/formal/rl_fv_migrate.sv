// Migration engine proof harness

module rl_fv_migrate
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgProof
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input logic     cmd_valid_i,
    input mig_cmd_t cmd_i,
    input tbl_req_t tbl_req_i,

    input logic      mig_row_valid_i,
    input mig_row_t  mig_row_i,
    input logic      mig_line_valid_i,
    input mig_line_t mig_line_i,
    input tbl_rsp_t  tbl_rsp_i,

    input owner_entry_t [  MaxColumns-1:0] owner_query_row_i,
    input cam_entry_t   [Cfg.NumSlots-1:0] cam_entries_i,

    input logic       [ Cfg.NumDomains-1:0] domain_busy_i,
    input logic       [Cfg.NumTrackers-1:0] tracker_active_i,
    input domain_id_t [Cfg.NumTrackers-1:0] tracker_domain_i,
    input logic       [Cfg.NumTrackers-1:0] tracker_retire_i,

    input logic       reserve_free_i,
    input logic       wr_ready_i,
    input line_addr_t evb_query_addr_i
);

  logic [2:0]  frame;
  logic        cmd_ready;
  logic        cmd_done;
  cmd_status_e cmd_status;
  mig_op_t     mig_op;
  chunk_idx_t  owner_query_chunk;
  logic        owner_query_sf;

  rl_fv_engine #(
      .Cfg(Cfg)
  ) u_engine (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_i),
      .frame_o            (frame),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_i              (cmd_i),
      .cmd_ready_o        (cmd_ready),
      .cmd_done_o         (cmd_done),
      .cmd_status_o       (cmd_status),
      .tbl_req_i          (tbl_req_i),
      .mig_op_o           (mig_op),
      .mig_wrow_o         (),
      .mig_row_valid_i    (mig_row_valid_i),
      .mig_row_i          (mig_row_i),
      .mig_line_valid_i   (mig_line_valid_i),
      .mig_line_i         (mig_line_i),
      .tbl_rsp_i          (tbl_rsp_i),
      .owner_query_chunk_o(owner_query_chunk),
      .owner_query_sf_o   (owner_query_sf),
      .owner_query_row_i  (owner_query_row_i),
      .cam_entries_i      (cam_entries_i),
      .domain_busy_i      (domain_busy_i),
      .tracker_active_i   (tracker_active_i),
      .tracker_domain_i   (tracker_domain_i),
      .tracker_retire_i   (tracker_retire_i),
      .reserve_free_i     (reserve_free_i),
      .wr_ready_i         (wr_ready_i),
      .evb_query_addr_i   (evb_query_addr_i)
  );

  rl_check_window #(
      .Cfg(Cfg)
  ) u_check_window (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_count_i(frame),
      .op_i         (mig_op)
  );

endmodule
