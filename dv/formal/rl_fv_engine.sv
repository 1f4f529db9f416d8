// Migration engine under free stimulus

module rl_fv_engine
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgProof,
    // Skip frame counts 4 to 6, which the engine does not use, so that a window takes fewer steps
    parameter bit ShortFrame = 1'b0,
    // Never reset, so that the harness can start the engine from any state it constrains
    parameter bit FreeStart = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_done_i,
    output logic [2:0] frame_o,

    // Commands and register-port requests
    input  logic        cmd_valid_i,
    input  mig_cmd_t    cmd_i,
    output logic        cmd_ready_o,
    output logic        cmd_done_o,
    output cmd_status_e cmd_status_o,
    input  tbl_req_t    tbl_req_i,

    // Tag pipeline
    output mig_op_t   mig_op_o,
    output mig_row_t  mig_wrow_o,
    input  logic      mig_row_valid_i,
    input  mig_row_t  mig_row_i,
    input  logic      mig_line_valid_i,
    input  mig_line_t mig_line_i,
    input  tbl_rsp_t  tbl_rsp_i,

    // Rule checks
    output chunk_idx_t                      owner_query_chunk_o,
    output logic                            owner_query_sf_o,
    input  owner_entry_t [  MaxColumns-1:0] owner_query_row_i,
    input  cam_entry_t   [Cfg.NumSlots-1:0] cam_entries_i,

    // Home, buffers and memory
    input logic       [ Cfg.NumDomains-1:0] domain_busy_i,
    input logic       [Cfg.NumTrackers-1:0] tracker_active_i,
    input domain_id_t [Cfg.NumTrackers-1:0] tracker_domain_i,
    input logic       [Cfg.NumTrackers-1:0] tracker_retire_i,
    input logic                             reserve_free_i,
    input logic                             wr_ready_i,
    input line_addr_t                       evb_query_addr_i
);

  // Hold reset in the first cycle only, or never
  if (FreeStart) begin : g_free_start
    always_comb assume (rst_ni);
  end else begin : g_reset_start
    logic init_q = 1'b1;
    always_ff @(posedge clk_i) init_q <= 1'b0;
    always_comb assume (rst_ni == !init_q);
  end

  // Count the slot frame as the tag pipeline does
  logic [2:0] frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
    end else if (ShortFrame && (frame_q == 3'd3)) begin
      frame_q <= 3'(MigrationSlot);
    end else begin
      frame_q <= frame_q + 3'd1;
    end
  end

  assign frame_o = frame_q;

  // Hold a register-port request until it is taken
  logic     tbl_ready;
  logic     tbl_wait_q;
  tbl_req_t tbl_req_q;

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

  logic        busy;
  logic        window_active;
  logic        window_sf;
  logic [15:0] hold_cycles;
  tbl_rsp_t    tbl_rsp;
  mig_line_t   mig_line;
  logic        mig_push_valid;
  binv_push_t  mig_push;
  logic        wr_valid;
  mem_wr_req_t wr;
  logic        evb_query_hit;
  err_event_t  err_event;

  rl_migrate #(
      .Cfg(Cfg)
  ) u_migrate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_i),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_ready_o        (cmd_ready_o),
      .cmd_i              (cmd_i),
      .cmd_done_o         (cmd_done_o),
      .cmd_status_o       (cmd_status_o),
      .tbl_req_i          (tbl_req_i),
      .tbl_ready_o        (tbl_ready),
      .tbl_rsp_o          (tbl_rsp),
      .busy_o             (busy),
      .window_active_o    (window_active),
      .window_sf_o        (window_sf),
      .hold_cycles_o      (hold_cycles),
      .frame_count_i      (frame_q),
      .mig_op_o           (mig_op_o),
      .mig_line_o         (mig_line),
      .mig_wrow_o         (mig_wrow_o),
      .mig_row_valid_i    (mig_row_valid_i),
      .mig_row_i          (mig_row_i),
      .mig_line_valid_i   (mig_line_valid_i),
      .mig_line_i         (mig_line_i),
      .tbl_rsp_i          (tbl_rsp_i),
      .owner_query_chunk_o(owner_query_chunk_o),
      .owner_query_sf_o   (owner_query_sf_o),
      .owner_query_row_i  (owner_query_row_i),
      .cam_entries_i      (cam_entries_i),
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

endmodule
