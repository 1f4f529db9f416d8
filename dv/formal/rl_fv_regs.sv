// Register-file owner-write proof harness

module rl_fv_regs
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgProof,
    parameter int unsigned NumErrSources = 9
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input apb_req_t apb_req_i,

    input logic        cmd_ready_i,
    input logic        cmd_done_i,
    input cmd_status_e cmd_status_i,
    input logic        tbl_ready_i,
    input tbl_rsp_t    tbl_rsp_i,
    input logic        mig_busy_i,
    input logic        window_active_i,
    input logic [15:0] hold_cycles_i,

    input logic        snap_rd_ready_i,
    input logic        snap_rd_rsp_valid_i,
    input logic [31:0] snap_rd_data_i,
    input logic        interval_end_i,

    input err_event_t [NumErrSources-1:0] err_events_i
);

  localparam int unsigned LlcChunks = llc_chunks(Cfg);
  localparam int unsigned SfChunks = sf_chunks(Cfg);
  localparam int unsigned LlcColumns = llc_columns(Cfg);
  localparam int unsigned SfColumns = sf_columns(Cfg);

  // Hold reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb assume (rst_ni == !init_q);

  apb_rsp_t                                       apb_rsp;
  logic                                           irq;
  logic                                           cmd_valid;
  mig_cmd_t                                       cmd;
  tbl_req_t                                       tbl_req;
  logic     [Cfg.NumDomains-1:0][MaxTrackerWidth-1:0] reservation;
  logic                                           prof_enable;
  logic     [31:0]                                prof_interval;
  logic                                           snap_rd_valid;
  domain_id_t                                     snap_rd_domain;
  logic     [3:0]                                 snap_rd_counter;

  rl_regs #(
      .Cfg          (Cfg),
      .NumErrSources(NumErrSources)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_i),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (apb_rsp),
      .irq_o              (irq),
      .cmd_valid_o        (cmd_valid),
      .cmd_ready_i        (cmd_ready_i),
      .cmd_o              (cmd),
      .cmd_done_i         (cmd_done_i),
      .cmd_status_i       (cmd_status_i),
      .tbl_req_o          (tbl_req),
      .tbl_ready_i        (tbl_ready_i),
      .tbl_rsp_i          (tbl_rsp_i),
      .mig_busy_i         (mig_busy_i),
      .window_active_i    (window_active_i),
      .hold_cycles_i      (hold_cycles_i),
      .reservation_o      (reservation),
      .prof_enable_o      (prof_enable),
      .prof_interval_o    (prof_interval),
      .snap_rd_valid_o    (snap_rd_valid),
      .snap_rd_domain_o   (snap_rd_domain),
      .snap_rd_counter_o  (snap_rd_counter),
      .snap_rd_ready_i    (snap_rd_ready_i),
      .snap_rd_rsp_valid_i(snap_rd_rsp_valid_i),
      .snap_rd_data_i     (snap_rd_data_i),
      .interval_end_i     (interval_end_i),
      .err_events_i       (err_events_i)
  );

  // Owner writes that reach the tables name a domain of the build or FREE
  owner_entry_t owner;
  logic         owner_write;

  assign owner = owner_entry_t'(tbl_req.wdata[$bits(owner_entry_t)-1:0]);
  assign owner_write = tbl_req.valid && tbl_req.write
      && ((tbl_req.sel == TblLlcOwner) || (tbl_req.sel == TblSfOwner));

  assert property (@(posedge clk_i) !rst_ni || !owner_write || owner.free
                   || (int'(owner.domain) < Cfg.NumDomains));

  // Owner writes that reach the tables name a block of the build
  logic block_in_range;

  assign block_in_range = (tbl_req.sel == TblSfOwner) ?
      ((int'(tbl_req.index) < SfChunks) && (int'(tbl_req.column) < SfColumns)) :
      ((int'(tbl_req.index) < LlcChunks) && (int'(tbl_req.column) < LlcColumns));

  assert property (@(posedge clk_i) !rst_ni || !owner_write || block_in_range);

  // Reach an owner write that gives a block to a domain
  cover property (@(posedge clk_i) rst_ni && owner_write && !owner.free);

endmodule
