// Rurutu-LLC slice top

module rl_llc_top
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    parameter type req_flit_t = mesh_req_t,
    parameter type snp_flit_t = mesh_snp_t,
    parameter type cmp_flit_t = mesh_cmp_out_t,
    parameter type rsp_flit_t = mesh_cmp_in_t,
    parameter type din_flit_t = mesh_dat_in_t,
    parameter type dout_flit_t = mesh_dat_out_t,
    parameter type axi_req_t = rl_pkg::axi_req_t,
    parameter type axi_rsp_t = rl_pkg::axi_rsp_t,
    parameter type apb_req_t = rl_pkg::apb_req_t,
    parameter type apb_rsp_t = rl_pkg::apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Request link
    input  logic      req_valid_i,
    input  req_flit_t req_flit_i,
    output logic      req_credit_o,

    // Snoop link
    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o,
    input  logic      snp_credit_i,

    // Outbound completion link
    output logic      cmp_valid_o,
    output cmp_flit_t cmp_flit_o,
    input  logic      cmp_credit_i,

    // Inbound completion link
    input  logic      rsp_valid_i,
    input  rsp_flit_t rsp_flit_i,
    output logic      rsp_credit_o,

    // Inbound data link
    input  logic      din_valid_i,
    input  din_flit_t din_flit_i,
    output logic      din_credit_o,

    // Outbound data link
    output logic       dout_valid_o,
    output dout_flit_t dout_flit_o,
    input  logic       dout_credit_i,

    // Memory controller
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // Hypervisor
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    // Observation
    output obs_t obs_o
);

  localparam int unsigned WbCountWidth = $clog2(Cfg.WbEntries + 1);
  localparam int unsigned NumErrSources = 9;

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------

  // Initialization
  logic pipe_init_done;
  logic prof_init_done;
  logic init_done;

  // Mesh port and home
  logic req_valid;
  mesh_req_t req;
  logic req_free;
  logic home_snp_valid;
  logic home_snp_ready;
  mesh_snp_t home_snp;
  logic binv_snp_valid;
  logic binv_snp_ready;
  mesh_snp_t binv_snp;
  logic home_cmp_valid;
  logic home_cmp_ready;
  mesh_cmp_out_t home_cmp;
  logic home_cmp_sent;
  home_id_t home_cmp_sent_id;
  logic home_rsp_valid;
  logic home_rsp_ready;
  logic binv_rsp_valid;
  logic binv_rsp_ready;
  mesh_cmp_in_t rsp;
  logic din_valid;
  mesh_dat_in_t din;
  logic book;
  logic can_book;
  logic unbook;
  logic fwd_valid;
  logic fwd_ready;
  dout_line_t fwd;
  logic pipe_dout_valid;
  dout_line_t pipe_dout;

  // Home and pipeline
  logic op_valid;
  logic op_ready;
  logic room;
  pipe_op_t op;
  logic [2:0] frame_count;
  logic result_valid;
  pipe_result_t result;
  logic lbuf_rd_en;
  home_id_t lbuf_rd_id;
  logic lbuf_rd_binv;
  line_t lbuf_rd_data;
  line_t home_lbuf_rd_data;
  line_t binv_lbuf_rd_data;
  logic wq_done_valid;
  home_id_t wq_done_id;
  logic commit;

  // Back-invalidation buffer
  logic binv_push_valid;
  binv_push_t binv_push;
  logic [MaxBinvWidth-1:0] binv_push_id;
  logic binv_avail;
  logic mig_push_valid;
  binv_push_t mig_push;
  logic reserve_free;
  logic binv_op_valid;
  logic binv_op_ready;
  pipe_op_t binv_op;
  line_addr_t binv_query_addr;
  logic binv_query_hit;
  logic binv_freed;
  line_addr_t tracker_query_addr;
  logic tracker_query_hit;

  // Memory interface
  logic rd_req_valid;
  logic rd_req_ready;
  mem_rd_req_t rd_req;
  logic rd_beat_valid;
  mem_rd_beat_t rd_beat;
  logic vwb_valid;
  mem_wr_req_t vwb;
  logic [WbCountWidth-1:0] wbb_free;
  logic wbb_freed;
  logic home_wr_valid;
  logic home_wr_ready;
  mem_wr_req_t home_wr;
  logic binv_wr_valid;
  logic binv_wr_ready;
  mem_wr_req_t binv_wr;
  logic evb_wr_valid;
  logic evb_wr_ready;
  mem_wr_req_t evb_wr;
  line_addr_t evb_query_addr;
  logic evb_query_hit;

  // Migration engine
  mig_op_t mig_op;
  mig_line_t mig_line;
  mig_row_t mig_wrow;
  logic mig_row_valid;
  mig_row_t mig_row;
  logic mig_line_valid;
  mig_line_t mig_line_out;
  tbl_rsp_t pipe_tbl_rsp;
  chunk_idx_t owner_query_chunk;
  logic owner_query_sf;
  owner_entry_t [MaxColumns-1:0] owner_query_row;
  cam_entry_t [Cfg.NumSlots-1:0] cam_entries;
  logic llc_blocks_closed;
  logic sf_blocks_closed;
  logic [Cfg.NumDomains-1:0] domain_busy;
  logic [Cfg.NumTrackers-1:0] tracker_active;
  line_addr_t [Cfg.NumTrackers-1:0] tracker_addr;
  domain_id_t [Cfg.NumTrackers-1:0] tracker_domain;
  logic [Cfg.NumTrackers-1:0] tracker_retire;

  // Register file
  logic cmd_valid;
  logic cmd_ready;
  mig_cmd_t cmd;
  logic cmd_done;
  cmd_status_e cmd_status;
  tbl_req_t tbl_req;
  logic tbl_ready;
  tbl_rsp_t tbl_rsp;
  logic mig_busy;
  logic window_active;
  logic [15:0] hold_cycles;
  logic [Cfg.NumDomains-1:0][MaxTrackerWidth-1:0] reservation;

  // Profiling
  prof_event_t prof_event;
  logic prof_enable;
  logic [31:0] prof_interval;
  logic snap_rd_valid;
  domain_id_t snap_rd_domain;
  logic [3:0] snap_rd_counter;
  logic snap_rd_ready;
  logic snap_rd_rsp_valid;
  logic [31:0] snap_rd_data;
  logic interval_end;

  // Errors
  err_event_t err_tag;
  err_event_t err_sf;
  err_event_t err_data;
  err_event_t err_home;
  err_event_t err_mem_read;
  err_event_t err_mem_write;
  err_event_t err_mem_poison;
  err_event_t err_migrate;
  err_event_t [NumErrSources-1:0] err_events;

  // ---------------------------------------------------------------------------
  // Shared glue
  // ---------------------------------------------------------------------------

  assign init_done = pipe_init_done & prof_init_done;

  // Select the line-buffer owner one cycle after the P4 read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lbuf_rd_binv <= 1'b0;
    end else begin
      lbuf_rd_binv <= lbuf_rd_id[HomeIdBinvBit];
    end
  end

  assign lbuf_rd_data = lbuf_rd_binv ? binv_lbuf_rd_data : home_lbuf_rd_data;

  // The back-invalidation buffer reports no errors of its own
  err_event_t err_none;
  assign err_none = '0;

  // Gather error sources in the register file's order
  assign err_events = {
    err_mem_poison,
    err_mem_write,
    err_migrate,
    err_none,
    err_mem_read,
    err_home,
    err_sf,
    err_data,
    err_tag
  };

  // Array of the window in its hold, kept by the engine past the next command's acceptance
  logic window_sf;

  // Register the observation port, so that no input reaches an output through the issue
  // arbiter. Every field shows the cycle before the one in which it is seen.
  obs_t obs_next;

  always_comb begin
    obs_next = '0;
    obs_next.issue_valid = op_valid && op_ready;
    obs_next.issue_first = op.first;
    obs_next.issue_kind = op.kind;
    obs_next.issue_req = op.req;
    obs_next.issue_core = op.core;
    obs_next.issue_txn = op.txn;
    obs_next.issue_domain = op.domain;
    obs_next.llc_blocks_closed = window_active && !window_sf;
    obs_next.sf_blocks_closed = window_active && window_sf;
    obs_next.llc_any_closed = llc_blocks_closed;
    obs_next.sf_any_closed = sf_blocks_closed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_o <= '0;
    end else begin
      obs_o <= obs_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  rl_mesh_port #(
      .Cfg(Cfg),
      .req_flit_t(req_flit_t),
      .snp_flit_t(snp_flit_t),
      .cmp_flit_t(cmp_flit_t),
      .rsp_flit_t(rsp_flit_t),
      .din_flit_t(din_flit_t),
      .dout_flit_t(dout_flit_t)
  ) u_mesh_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done),
      .req_valid_i     (req_valid_i),
      .req_flit_i      (req_flit_i),
      .req_credit_o    (req_credit_o),
      .snp_valid_o     (snp_valid_o),
      .snp_flit_o      (snp_flit_o),
      .snp_credit_i    (snp_credit_i),
      .cmp_valid_o     (cmp_valid_o),
      .cmp_flit_o      (cmp_flit_o),
      .cmp_credit_i    (cmp_credit_i),
      .rsp_valid_i     (rsp_valid_i),
      .rsp_flit_i      (rsp_flit_i),
      .rsp_credit_o    (rsp_credit_o),
      .din_valid_i     (din_valid_i),
      .din_flit_i      (din_flit_i),
      .din_credit_o    (din_credit_o),
      .dout_valid_o    (dout_valid_o),
      .dout_flit_o     (dout_flit_o),
      .dout_credit_i   (dout_credit_i),
      .req_valid_o     (req_valid),
      .req_o           (req),
      .req_free_i      (req_free),
      .home_snp_valid_i(home_snp_valid),
      .home_snp_ready_o(home_snp_ready),
      .home_snp_i      (home_snp),
      .binv_snp_valid_i(binv_snp_valid),
      .binv_snp_ready_o(binv_snp_ready),
      .binv_snp_i      (binv_snp),
      .cmp_valid_i     (home_cmp_valid),
      .cmp_ready_o     (home_cmp_ready),
      .cmp_i           (home_cmp),
      .cmp_sent_o      (home_cmp_sent),
      .cmp_sent_id_o   (home_cmp_sent_id),
      .home_rsp_valid_o(home_rsp_valid),
      .home_rsp_ready_i(home_rsp_ready),
      .binv_rsp_valid_o(binv_rsp_valid),
      .binv_rsp_ready_i(binv_rsp_ready),
      .rsp_o           (rsp),
      .din_valid_o     (din_valid),
      .din_o           (din),
      .book_i          (book),
      .can_book_o      (can_book),
      .unbook_i        (unbook),
      .dout_valid_i    (pipe_dout_valid),
      .dout_i          (pipe_dout),
      .fwd_valid_i     (fwd_valid),
      .fwd_ready_o     (fwd_ready),
      .fwd_i           (fwd)
  );

  rl_home #(
      .Cfg(Cfg)
  ) u_home (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .req_free_o       (req_free),
      .snp_valid_o      (home_snp_valid),
      .snp_ready_i      (home_snp_ready),
      .snp_o            (home_snp),
      .cmp_valid_o      (home_cmp_valid),
      .cmp_ready_i      (home_cmp_ready),
      .cmp_o            (home_cmp),
      .cmp_sent_i       (home_cmp_sent),
      .cmp_sent_id_i    (home_cmp_sent_id),
      .rsp_valid_i      (home_rsp_valid),
      .rsp_ready_o      (home_rsp_ready),
      .rsp_i            (rsp),
      .din_valid_i      (din_valid && !din.home_id[HomeIdBinvBit]),
      .din_i            (din),
      .book_o           (book),
      .can_book_i       (can_book),
      .fwd_valid_o      (fwd_valid),
      .fwd_ready_i      (fwd_ready),
      .fwd_o            (fwd),
      .op_valid_o       (op_valid),
      .op_ready_i       (op_ready),
      .room_i           (room),
      .op_o             (op),
      .result_valid_i   (result_valid),
      .result_i         (result),
      .lbuf_rd_en_i     (lbuf_rd_en),
      .lbuf_rd_id_i     (lbuf_rd_id),
      .lbuf_rd_data_o   (home_lbuf_rd_data),
      .commit_i         (commit),
      .wq_done_valid_i  (wq_done_valid),
      .wq_done_id_i     (wq_done_id),
      .binv_op_valid_i  (binv_op_valid),
      .binv_op_ready_o  (binv_op_ready),
      .binv_op_i        (binv_op),
      .binv_query_addr_o(binv_query_addr),
      .binv_query_hit_i (binv_query_hit),
      .binv_freed_i     (binv_freed),
      .mig_push_valid_i (mig_push_valid),
      .mig_push_addr_i  (mig_push.addr),
      .binv_line_addr_i (tracker_query_addr),
      .binv_line_busy_o (tracker_query_hit),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_beat_valid_i  (rd_beat_valid),
      .rd_beat_i        (rd_beat),
      .wr_valid_o       (home_wr_valid),
      .wr_ready_i       (home_wr_ready),
      .wr_o             (home_wr),
      .wbb_freed_i      (wbb_freed),
      .reservation_i    (reservation),
      .domain_busy_o    (domain_busy),
      .tracker_active_o (tracker_active),
      .tracker_addr_o   (tracker_addr),
      .tracker_domain_o (tracker_domain),
      .tracker_retire_o (tracker_retire),
      .err_event_o      (err_home)
  );

  rl_tag_pipe #(
      .Cfg(Cfg)
  ) u_tag_pipe (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_o        (pipe_init_done),
      .op_valid_i         (op_valid),
      .op_i               (op),
      .op_ready_o         (op_ready),
      .frame_count_o      (frame_count),
      .room_o             (room),
      .result_valid_o     (result_valid),
      .result_o           (result),
      .lbuf_rd_en_o       (lbuf_rd_en),
      .lbuf_rd_id_o       (lbuf_rd_id),
      .lbuf_rd_data_i     (lbuf_rd_data),
      .wq_done_valid_o    (wq_done_valid),
      .wq_done_id_o       (wq_done_id),
      .mig_op_i           (mig_op),
      .mig_line_i         (mig_line),
      .mig_wrow_i         (mig_wrow),
      .mig_row_valid_o    (mig_row_valid),
      .mig_row_o          (mig_row),
      .mig_line_valid_o   (mig_line_valid),
      .mig_line_o         (mig_line_out),
      .tbl_rsp_o          (pipe_tbl_rsp),
      .commit_o           (commit),
      .owner_query_chunk_i(owner_query_chunk),
      .owner_query_sf_i   (owner_query_sf),
      .owner_query_row_o  (owner_query_row),
      .cam_entries_o      (cam_entries),
      .llc_blocks_closed_o(llc_blocks_closed),
      .sf_blocks_closed_o (sf_blocks_closed),
      .unbook_o           (unbook),
      .dout_valid_o       (pipe_dout_valid),
      .dout_o             (pipe_dout),
      .vwb_valid_o        (vwb_valid),
      .vwb_o              (vwb),
      .wbb_free_i         (wbb_free),
      .binv_push_valid_o  (binv_push_valid),
      .binv_push_o        (binv_push),
      .binv_avail_i       (binv_avail),
      .binv_push_id_i     (binv_push_id),
      .prof_event_o       (prof_event),
      .err_tag_o          (err_tag),
      .err_sf_o           (err_sf),
      .err_data_o         (err_data),
      .tracker_active_i   (tracker_active),
      .tracker_addr_i     (tracker_addr)
  );

  rl_binv_buf #(
      .Cfg(Cfg)
  ) u_binv_buf (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .push_valid_i        (binv_push_valid),
      .push_i              (binv_push),
      .push_id_o           (binv_push_id),
      .binv_avail_o        (binv_avail),
      .mig_push_valid_i    (mig_push_valid),
      .mig_push_i          (mig_push),
      .reserve_free_o      (reserve_free),
      .snp_valid_o         (binv_snp_valid),
      .snp_ready_i         (binv_snp_ready),
      .snp_o               (binv_snp),
      .rsp_valid_i         (binv_rsp_valid),
      .rsp_ready_o         (binv_rsp_ready),
      .rsp_i               (rsp),
      .din_valid_i         (din_valid && din.home_id[HomeIdBinvBit]),
      .din_i               (din),
      .op_valid_o          (binv_op_valid),
      .op_ready_i          (binv_op_ready),
      .op_o                (binv_op),
      .lbuf_rd_en_i        (lbuf_rd_en),
      .lbuf_rd_id_i        (lbuf_rd_id),
      .lbuf_rd_data_o      (binv_lbuf_rd_data),
      .result_valid_i      (result_valid),
      .result_i            (result),
      .commit_i            (commit),
      .wr_valid_o          (binv_wr_valid),
      .wr_ready_i          (binv_wr_ready),
      .wr_o                (binv_wr),
      .query_addr_i        (binv_query_addr),
      .query_hit_o         (binv_query_hit),
      .freed_o             (binv_freed),
      .tracker_query_addr_o(tracker_query_addr),
      .tracker_query_hit_i (tracker_query_hit)
  );

  rl_mem_if #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_mem_if (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axi_req_o       (axi_req_o),
      .axi_rsp_i       (axi_rsp_i),
      .rd_req_valid_i  (rd_req_valid),
      .rd_req_ready_o  (rd_req_ready),
      .rd_req_i        (rd_req),
      .rd_beat_valid_o (rd_beat_valid),
      .rd_beat_o       (rd_beat),
      .vwb_valid_i     (vwb_valid),
      .vwb_i           (vwb),
      .wbb_free_o      (wbb_free),
      .wbb_freed_o     (wbb_freed),
      .home_wr_valid_i (home_wr_valid),
      .home_wr_ready_o (home_wr_ready),
      .home_wr_i       (home_wr),
      .binv_wr_valid_i (binv_wr_valid),
      .binv_wr_ready_o (binv_wr_ready),
      .binv_wr_i       (binv_wr),
      .evict_wr_valid_i(evb_wr_valid),
      .evict_wr_ready_o(evb_wr_ready),
      .evict_wr_i      (evb_wr),
      .evb_query_addr_o(evb_query_addr),
      .evb_query_hit_i (evb_query_hit),
      .err_read_o      (err_mem_read),
      .err_write_o     (err_mem_write),
      .err_poison_o    (err_mem_poison)
  );

  rl_migrate #(
      .Cfg(Cfg)
  ) u_migrate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done),
      .cmd_valid_i        (cmd_valid),
      .cmd_ready_o        (cmd_ready),
      .cmd_i              (cmd),
      .cmd_done_o         (cmd_done),
      .cmd_status_o       (cmd_status),
      .tbl_req_i          (tbl_req),
      .tbl_ready_o        (tbl_ready),
      .tbl_rsp_o          (tbl_rsp),
      .busy_o             (mig_busy),
      .window_active_o    (window_active),
      .window_sf_o        (window_sf),
      .hold_cycles_o      (hold_cycles),
      .frame_count_i      (frame_count),
      .mig_op_o           (mig_op),
      .mig_line_o         (mig_line),
      .mig_wrow_o         (mig_wrow),
      .mig_row_valid_i    (mig_row_valid),
      .mig_row_i          (mig_row),
      .mig_line_valid_i   (mig_line_valid),
      .mig_line_i         (mig_line_out),
      .tbl_rsp_i          (pipe_tbl_rsp),
      .owner_query_chunk_o(owner_query_chunk),
      .owner_query_sf_o   (owner_query_sf),
      .owner_query_row_i  (owner_query_row),
      .cam_entries_i      (cam_entries),
      .domain_busy_i      (domain_busy),
      .tracker_active_i   (tracker_active),
      .tracker_domain_i   (tracker_domain),
      .tracker_retire_i   (tracker_retire),
      .mig_push_valid_o   (mig_push_valid),
      .mig_push_o         (mig_push),
      .reserve_free_i     (reserve_free),
      .wr_valid_o         (evb_wr_valid),
      .wr_ready_i         (evb_wr_ready),
      .wr_o               (evb_wr),
      .evb_query_addr_i   (evb_query_addr),
      .evb_query_hit_o    (evb_query_hit),
      .err_event_o        (err_migrate)
  );

  rl_profile #(
      .Cfg(Cfg)
  ) u_profile (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_o        (prof_init_done),
      .prof_event_i       (prof_event),
      .prof_enable_i      (prof_enable),
      .prof_interval_i    (prof_interval),
      .snap_rd_valid_i    (snap_rd_valid),
      .snap_rd_domain_i   (snap_rd_domain),
      .snap_rd_counter_i  (snap_rd_counter),
      .snap_rd_ready_o    (snap_rd_ready),
      .snap_rd_rsp_valid_o(snap_rd_rsp_valid),
      .snap_rd_data_o     (snap_rd_data),
      .interval_end_o     (interval_end)
  );

  rl_regs #(
      .Cfg(Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .NumErrSources(NumErrSources)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (apb_rsp_o),
      .irq_o              (irq_o),
      .cmd_valid_o        (cmd_valid),
      .cmd_ready_i        (cmd_ready),
      .cmd_o              (cmd),
      .cmd_done_i         (cmd_done),
      .cmd_status_i       (cmd_status),
      .tbl_req_o          (tbl_req),
      .tbl_ready_i        (tbl_ready),
      .tbl_rsp_i          (tbl_rsp),
      .mig_busy_i         (mig_busy),
      .window_active_i    (window_active),
      .hold_cycles_i      (hold_cycles),
      .reservation_o      (reservation),
      .prof_enable_o      (prof_enable),
      .prof_interval_o    (prof_interval),
      .snap_rd_valid_o    (snap_rd_valid),
      .snap_rd_domain_o   (snap_rd_domain),
      .snap_rd_counter_o  (snap_rd_counter),
      .snap_rd_ready_i    (snap_rd_ready),
      .snap_rd_rsp_valid_i(snap_rd_rsp_valid),
      .snap_rd_data_i     (snap_rd_data),
      .interval_end_i     (interval_end),
      .err_events_i       (err_events)
  );

`ifndef SYNTHESIS
  // The home and the back-invalidation buffer share the pipeline's result bus
  a_lbuf_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lbuf_rd_en |-> lbuf_rd_id[HomeIdBinvBit] || (lbuf_rd_id < HomeIdWidth'(Cfg.NumTrackers)));

  // No operation enters the pipeline before every sweep is done
  a_no_issue_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid && op_ready |-> init_done);

  // Push no filter victim whose line had an active tracker when the victim was picked at P4
  logic       [Cfg.NumTrackers-1:0] p4_tracker_active;
  line_addr_t [Cfg.NumTrackers-1:0] p4_tracker_addr;
  logic       [Cfg.NumTrackers-1:0] push_tracker_line;

  always_ff @(posedge clk_i) begin
    p4_tracker_active <= tracker_active;
    p4_tracker_addr   <= tracker_addr;
  end

  always_comb begin
    for (int t = 0; t < Cfg.NumTrackers; t++) begin
      push_tracker_line[t] = p4_tracker_active[t] && (p4_tracker_addr[t] == binv_push.addr);
    end
  end

  a_push_not_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    binv_push_valid |-> push_tracker_line == '0);

  // A first pass that is not turned back had no busy back-invalidation entry of its line in the
  // cycle before its issue. This queries the buffer's entries a second time, apart from the
  // order check and the trackers' flags. An entry made in that cycle or later waits for the pass.
  localparam int unsigned BinvEntries = Cfg.BinvShared + Cfg.BinvReserve;

  logic [   BinvEntries-1:0] binv_busy_q;
  logic [2**HomeIdWidth-1:0] first_behind_entry;
  logic                      issue_line_busy;

  always_comb begin
    issue_line_busy = 1'b0;
    for (int entry = 0; entry < BinvEntries; entry++) begin
      if (binv_busy_q[entry] && u_binv_buf.addr_q[entry] == op.addr) begin
        issue_line_busy = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    binv_busy_q <= ~u_binv_buf.is_free;
    if (op_valid && op_ready && !op.id[HomeIdBinvBit] && op.first) begin
      first_behind_entry[op.id] <= issue_line_busy;
    end
  end

  a_first_pass_behind_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid && result.op.valid && !result.op.id[HomeIdBinvBit] && result.op.first &&
    !res_turned_back(result.action.status)
    |-> !first_behind_entry[result.op.id])
  else
    $error(
        "rl_llc_top: first pass of home_id %0d not turned back behind a busy entry of %h",
        $sampled(result.op.id),
        $sampled(result.op.addr)
    );
`endif

endmodule
