// Ownership proof harness: translation tables under the migration engine

module rl_fv_own
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgProof
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     cmd_valid_i,
    input mig_cmd_t cmd_i,
    input tbl_req_t tbl_req_i,

    input logic       home_valid_i,
    input domain_id_t home_domain_i,
    input chunk_idx_t home_llc_lchunk_i,
    input chunk_idx_t home_sf_lchunk_i,

    input logic      mig_row_valid_i,
    input mig_row_t  mig_row_i,
    input logic      mig_line_valid_i,
    input mig_line_t mig_line_i,
    input occ_set_t  llc_occ_set_i,
    input occ_set_t  sf_occ_set_i,

    input logic       [ Cfg.NumDomains-1:0] domain_busy_i,
    input logic       [Cfg.NumTrackers-1:0] tracker_active_i,
    input domain_id_t [Cfg.NumTrackers-1:0] tracker_domain_i,
    input logic       [Cfg.NumTrackers-1:0] tracker_retire_i,

    input logic       reserve_free_i,
    input logic       wr_ready_i,
    input line_addr_t evb_query_addr_i
);

  // Frame, engine and P1 registers, as in the tag pipeline
  logic        [2:0]              frame;
  logic                           init_done;
  logic                           cmd_ready;
  logic                           cmd_done;
  cmd_status_e                    cmd_status;
  mig_op_t                        mig_op;
  mig_op_t                        p1_mig_q;
  logic                           p1_valid_q;
  domain_id_t                     p1_domain_q;
  chunk_idx_t                     p1_llc_lchunk_q;
  chunk_idx_t                     p1_sf_lchunk_q;
  tbl_rsp_t                       xlate_tbl_rsp;
  chunk_idx_t                     owner_query_chunk;
  logic                           owner_query_sf;
  owner_entry_t [MaxColumns-1:0]  owner_query_row;
  cam_entry_t   [Cfg.NumSlots-1:0] cam_entries;

  rl_fv_engine #(
      .Cfg       (Cfg),
      .ShortFrame(1'b1)
  ) u_engine (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done),
      .frame_o            (frame),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_i              (cmd_i),
      .cmd_ready_o        (cmd_ready),
      .cmd_done_o         (cmd_done),
      .cmd_status_o       (cmd_status),
      .tbl_req_i          (tbl_req_i),
      .mig_op_o           (mig_op),
      .mig_row_valid_i    (mig_row_valid_i),
      .mig_row_i          (mig_row_i),
      .mig_line_valid_i   (mig_line_valid_i),
      .mig_line_i         (mig_line_i),
      .tbl_rsp_i          (xlate_tbl_rsp),
      .owner_query_chunk_o(owner_query_chunk),
      .owner_query_sf_o   (owner_query_sf),
      .owner_query_row_i  (owner_query_row),
      .cam_entries_i      (cam_entries),
      .domain_busy_i      (domain_busy_i),
      .tracker_active_i   (tracker_active_i),
      .tracker_domain_i   (tracker_domain_i),
      .tracker_retire_i   (tracker_retire_i),
      .reserve_free_i     (reserve_free_i),
      .wr_ready_i         (wr_ready_i),
      .evb_query_addr_i   (evb_query_addr_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_mig_q   <= '0;
      p1_valid_q <= 1'b0;
    end else begin
      p1_mig_q   <= ((frame == 3'(MigrationSlot)) && init_done) ? mig_op : '0;
      p1_valid_q <= home_valid_i && init_done && (frame != 3'(MigrationSlot));
    end
  end

  always_ff @(posedge clk_i) begin
    p1_domain_q     <= home_domain_i;
    p1_llc_lchunk_q <= home_llc_lchunk_i;
    p1_sf_lchunk_q  <= home_sf_lchunk_i;
  end

  // Owner writes name a domain of the build, because neither the register file nor the tables
  // refuse one outside it
  owner_entry_t tbl_owner;
  assign tbl_owner = owner_entry_t'(tbl_req_i.wdata[$bits(owner_entry_t)-1:0]);
  always_comb
    assume (!(tbl_req_i.valid && tbl_req_i.write &&
              ((tbl_req_i.sel == TblLlcOwner) || (tbl_req_i.sel == TblSfOwner))) ||
            tbl_owner.free || (int'(tbl_owner.domain) < Cfg.NumDomains));

  chunk_idx_t p2_llc_pchunk;
  chunk_idx_t p2_sf_pchunk;
  xlate_res_t p3_res;
  logic       llc_blocks_closed;
  logic       sf_blocks_closed;

  rl_xlate #(
      .Cfg(Cfg)
  ) u_xlate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_o        (init_done),
      .p1_valid_i         (p1_valid_q),
      .p1_domain_i        (p1_domain_q),
      .p1_llc_lchunk_i    (p1_llc_lchunk_q),
      .p1_sf_lchunk_i     (p1_sf_lchunk_q),
      .p2_llc_pchunk_o    (p2_llc_pchunk),
      .p2_sf_pchunk_o     (p2_sf_pchunk),
      .p3_res_o           (p3_res),
      .p1_mig_op_i        (p1_mig_q),
      .tbl_rsp_o          (xlate_tbl_rsp),
      .llc_occ_set_i      (llc_occ_set_i),
      .sf_occ_set_i       (sf_occ_set_i),
      .owner_query_sf_i   (owner_query_sf),
      .owner_query_chunk_i(owner_query_chunk),
      .owner_query_row_o  (owner_query_row),
      .cam_entries_o      (cam_entries),
      .llc_blocks_closed_o(llc_blocks_closed),
      .sf_blocks_closed_o (sf_blocks_closed)
  );

  rl_check_own #(
      .Cfg(Cfg)
  ) u_check_own (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .llc_owner_i (u_xlate.g_array[0].owner_q),
      .sf_owner_i  (u_xlate.g_array[1].owner_q),
      .cmd_taken_i (cmd_valid_i && cmd_ready),
      .cmd_i       (cmd_i),
      .cmd_done_i  (cmd_done),
      .cmd_status_i(cmd_status)
  );

endmodule
