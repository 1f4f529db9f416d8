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

  localparam int unsigned Chunks = llc_chunks(Cfg);
  localparam int unsigned Columns = llc_columns(Cfg);
  localparam int unsigned ChunkWidth = llc_chunk_width(Cfg);
  localparam int unsigned ColumnWidth = (Columns > 1) ? $clog2(Columns) : 1;
  localparam int unsigned SlotWidth = slot_width(Cfg);

  // Hold reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb assume (rst_ni == !init_q);

  // Slot frame and P1 registers, as in the tag pipeline. The frame skips counts 3 to 6, which
  // the engine does not use, so that a window takes half the steps.
  logic       [2:0] frame_q;
  logic             init_done;
  mig_op_t          mig_op;
  mig_op_t          p1_mig_q;
  logic             p1_valid_q;
  domain_id_t       p1_domain_q;
  chunk_idx_t       p1_llc_lchunk_q;
  chunk_idx_t       p1_sf_lchunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q    <= '0;
      p1_mig_q   <= '0;
      p1_valid_q <= 1'b0;
    end else begin
      frame_q    <= (frame_q == 3'd2) ? 3'(MigrationSlot) : frame_q + 3'd1;
      p1_mig_q   <= ((frame_q == 3'(MigrationSlot)) && init_done) ? mig_op : '0;
      p1_valid_q <= home_valid_i && init_done && (frame_q != 3'(MigrationSlot));
    end
  end

  always_ff @(posedge clk_i) begin
    p1_domain_q     <= home_domain_i;
    p1_llc_lchunk_q <= home_llc_lchunk_i;
    p1_sf_lchunk_q  <= home_sf_lchunk_i;
  end

  // Register-port requests stay up until taken
  logic     tbl_ready;
  tbl_req_t tbl_req_q;
  logic     tbl_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_wait_q <= 1'b0;
      tbl_req_q  <= '0;
    end else begin
      tbl_wait_q <= tbl_req_i.valid && !tbl_ready;
      tbl_req_q  <= tbl_req_i;
    end
  end
  always_comb assume (!tbl_wait_q || (tbl_req_i == tbl_req_q));

  // Owner writes name a domain of the build, because neither the register file nor the tables
  // refuse one outside it
  owner_entry_t tbl_owner;
  assign tbl_owner = owner_entry_t'(tbl_req_i.wdata[$bits(owner_entry_t)-1:0]);
  always_comb
    assume (!(tbl_req_i.valid && tbl_req_i.write &&
              ((tbl_req_i.sel == TblLlcOwner) || (tbl_req_i.sel == TblSfOwner))) ||
            tbl_owner.free || (int'(tbl_owner.domain) < Cfg.NumDomains));

  logic                                         cmd_ready;
  logic                                         cmd_done;
  cmd_status_e                                  cmd_status;
  tbl_rsp_t                                     tbl_rsp;
  tbl_rsp_t                                     xlate_tbl_rsp;
  chunk_idx_t                                   owner_query_chunk;
  logic                                         owner_query_sf;
  owner_entry_t [MaxColumns-1:0]                owner_query_row;
  cam_entry_t   [Cfg.NumSlots-1:0]              cam_entries;
  chunk_idx_t                                   p2_llc_pchunk;
  chunk_idx_t                                   p2_sf_pchunk;
  xlate_res_t                                   p3_res;
  logic                                         llc_blocks_closed;
  logic                                         sf_blocks_closed;
  logic                                         busy;
  logic                                         window_active;
  logic                                         window_sf;
  logic         [15:0]                          hold_cycles;
  mig_line_t                                    mig_line;
  mig_row_t                                     mig_wrow;
  logic                                         mig_push_valid;
  binv_push_t                                   mig_push;
  logic                                         wr_valid;
  mem_wr_req_t                                  wr;
  logic                                         evb_query_hit;
  err_event_t                                   err_event;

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

  rl_migrate #(
      .Cfg(Cfg)
  ) u_migrate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_ready_o        (cmd_ready),
      .cmd_i              (cmd_i),
      .cmd_done_o         (cmd_done),
      .cmd_status_o       (cmd_status),
      .tbl_req_i          (tbl_req_i),
      .tbl_ready_o        (tbl_ready),
      .tbl_rsp_o          (tbl_rsp),
      .busy_o             (busy),
      .window_active_o    (window_active),
      .window_sf_o        (window_sf),
      .hold_cycles_o      (hold_cycles),
      .frame_count_i      (frame_q),
      .mig_op_o           (mig_op),
      .mig_line_o         (mig_line),
      .mig_wrow_o         (mig_wrow),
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
      .mig_push_valid_o   (mig_push_valid),
      .mig_push_o         (mig_push),
      .reserve_free_i     (reserve_free_i),
      .wr_valid_o         (wr_valid),
      .wr_ready_i         (wr_ready_i),
      .wr_o               (wr),
      .evb_query_addr_i   (evb_query_addr_i),
      .evb_query_hit_o    (evb_query_hit),
      .err_event_o        (err_event)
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
