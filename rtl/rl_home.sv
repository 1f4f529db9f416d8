// Home coherence engine

module rl_home
  import rl_pkg::*;
  import rl_onehot_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned Trackers = Cfg.NumTrackers,
    localparam int unsigned TrackerWidth = tracker_width(Cfg),
    localparam int unsigned DomainBits = domain_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Request link
    input  logic      req_valid_i,
    input  mesh_req_t req_i,
    output logic      req_free_o,

    // Snoops
    output logic      snp_valid_o,
    input  logic      snp_ready_i,
    output mesh_snp_t snp_o,

    // Completions out
    output logic          cmp_valid_o,
    input  logic          cmp_ready_i,
    output mesh_cmp_out_t cmp_o,
    input  logic          cmp_sent_i,
    input  home_id_t      cmp_sent_id_i,

    // Completions in
    input  logic         rsp_valid_i,
    output logic         rsp_ready_o,
    input  mesh_cmp_in_t rsp_i,

    // Data in, routed by home_id alone
    input logic         din_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input mesh_dat_in_t din_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Data-out booking and forwarding
    output logic       book_o,
    input  logic       can_book_i,
    output logic       fwd_valid_o,
    input  logic       fwd_ready_i,
    output dout_line_t fwd_o,

    // Tag pipeline
    output logic         op_valid_o,
    input  logic         op_ready_i,
    input  logic         room_i,
    output pipe_op_t     op_o,
    input  logic         result_valid_i,
    input  pipe_result_t result_i,
    input  logic         lbuf_rd_en_i,
    input  home_id_t     lbuf_rd_id_i,
    output line_t        lbuf_rd_data_o,
    input  logic         commit_i,
    input  logic         wq_done_valid_i,
    input  home_id_t     wq_done_id_i,

    // Back-invalidation buffer
    input  logic       binv_op_valid_i,
    output logic       binv_op_ready_o,
    input  pipe_op_t   binv_op_i,
    output line_addr_t binv_query_addr_o,
    input  logic       binv_query_hit_i,
    input  logic       binv_freed_i,
    input  logic       mig_push_valid_i,
    input  line_addr_t mig_push_addr_i,

    // Lines with a tracker that holds them, for which a migration's back-invalidation waits
    input  line_addr_t binv_line_addr_i,
    output logic       binv_line_busy_o,

    // Memory interface
    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output mem_rd_req_t  rd_req_o,
    input  logic         rd_beat_valid_i,
    input  mem_rd_beat_t rd_beat_i,
    output logic         wr_valid_o,
    input  logic         wr_ready_i,
    output mem_wr_req_t  wr_o,
    input  logic         wbb_freed_i,

    // Register file and migration engine
    input  logic       [Cfg.NumDomains-1:0][MaxTrackerWidth-1:0] reservation_i,
    output logic       [Cfg.NumDomains-1:0]                      domain_busy_o,
    output logic       [      Trackers-1:0]                      tracker_active_o,
    output line_addr_t [      Trackers-1:0]                      tracker_addr_o,
    output domain_id_t [      Trackers-1:0]                      tracker_domain_o,
    output logic       [      Trackers-1:0]                      tracker_retire_o,
    output err_event_t                                           err_event_o
);

  // ---------------------------------------------------------------------------
  // Tracker signals
  // ---------------------------------------------------------------------------

  logic       [    Trackers-1:0]                       tracker_active;
  logic       [    Trackers-1:0]                       tracker_holds_line;
  line_addr_t [    Trackers-1:0]                       tracker_addr;
  domain_id_t [    Trackers-1:0]                       tracker_domain;
  logic       [    Trackers-1:0]                       alloc;
  logic       [    Trackers-1:0]                       check_req;
  logic       [    Trackers-1:0]                       check_gnt;
  logic       [    Trackers-1:0]                       issue_req;
  logic       [    Trackers-1:0][IssueFreshCopies-1:0] issue_fresh;
  pipe_op_t   [    Trackers-1:0]                       issue_op;
  logic       [    Trackers-1:0]                       issue_gnt;
  logic       [    Trackers-1:0]                       result_here;
  logic       [    Trackers-1:0]                       wq_done_here;
  logic       [    Trackers-1:0]                       snp_req;
  snp_op_e    [    Trackers-1:0]                       snp_op;
  core_id_t   [    Trackers-1:0]                       snp_core;
  logic       [    Trackers-1:0]                       snp_gnt;
  logic       [    Trackers-1:0]                       rsp_here;
  logic       [    Trackers-1:0]                       din_here;
  logic       [    Trackers-1:0]                       beat_here;
  logic       [    Trackers-1:0]                       rd_req;
  logic       [    Trackers-1:0]                       rd_gnt;
  logic       [    Trackers-1:0]                       cmp_req;
  cmp_op_e    [    Trackers-1:0]                       cmp_op;
  mesi_e      [    Trackers-1:0]                       cmp_state;
  logic       [    Trackers-1:0]                       cmp_gnt;
  logic       [    Trackers-1:0]                       cmp_sent;
  logic       [    Trackers-1:0]                       out_req;
  logic       [    Trackers-1:0]                       out_to_memory;
  logic       [    Trackers-1:0]                       out_from_memory;
  mesi_e      [    Trackers-1:0]                       out_state;
  logic       [    Trackers-1:0]                       out_poison;
  logic       [    Trackers-1:0]                       out_done;
  logic       [    Trackers-1:0]                       retire_req;
  logic       [    Trackers-1:0]                       retire_gnt;

  logic                                                space_freed;
  logic                                                retire_valid;
  logic       [TrackerWidth-1:0]                       retire_index;

  // A retiring tracker frees its line for a refused filter victim
  assign space_freed = wq_done_valid_i || wbb_freed_i || binv_freed_i || retire_valid;

  // Route responses, beats and results by tracker
  for (genvar t = 0; t < Trackers; t++) begin : gen_route
    localparam home_id_t Id = home_id_t'(t);
    assign result_here[t] = result_valid_i && result_i.op.valid && (result_i.op.id == Id);
    assign wq_done_here[t] = wq_done_valid_i && (wq_done_id_i == Id);
    assign rsp_here[t] = rsp_valid_i && (rsp_i.home_id == Id);
    assign din_here[t] = din_valid_i && (din_i.home_id == Id);
    assign cmp_sent[t] = cmp_sent_i && (cmp_sent_id_i == Id);
    assign beat_here[t] = rd_beat_valid_i && (rd_beat_i.tracker == MaxTrackerWidth'(t));
  end

  // ---------------------------------------------------------------------------
  // Request queue and reservations
  // ---------------------------------------------------------------------------

  logic      [Cfg.NumDomains-1:0] can_alloc;
  logic      [Cfg.NumDomains-1:0] under;
  logic      [Cfg.NumDomains-1:0] under_one;
  logic      [Cfg.NumDomains-1:0] alloc_here;
  logic                           open;
  logic                           tracker_free;
  logic      [  TrackerWidth-1:0] alloc_index;
  logic                           pick_valid;
  mesh_req_t                      pick_req;
  logic      [    DomainBits-1:0] pick_domain;

  // Find the lowest idle tracker a cycle ahead, leaving out the one taken in this cycle, so that
  // the queue pick and the reservation counts start from registers. The search is made with and
  // without the tracker that the pick may take, from registers, and the pick only selects.
  logic      [      Trackers-1:0] tracker_idle;
  logic      [      Trackers-1:0] tracker_idle_taken;
  logic                           free_next;
  logic                           free_next_taken;
  logic      [  TrackerWidth-1:0] free_index_next;
  logic      [  TrackerWidth-1:0] free_index_next_taken;

  assign tracker_idle = ~tracker_active;
  assign tracker_idle_taken = ~tracker_active & ~(Trackers'(1) << alloc_index);
  assign free_next = tracker_idle != '0;
  assign free_next_taken = tracker_idle_taken != '0;
  assign free_index_next = rl_onehot#(Trackers)::index(rl_onehot#(Trackers)::lowest(tracker_idle));
  assign free_index_next_taken = rl_onehot#(Trackers)::index(
      rl_onehot#(Trackers)::lowest(tracker_idle_taken)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_free <= 1'b0;
      alloc_index  <= '0;
    end else if (pick_valid) begin
      tracker_free <= free_next_taken;
      alloc_index  <= free_index_next_taken;
    end else begin
      tracker_free <= free_next;
      alloc_index  <= free_index_next;
    end
  end

  assign alloc = pick_valid ? (Trackers'(1) << alloc_index) : '0;

  // Count a retirement in the reservations a cycle late, which only holds a tracker back
  logic                        resv_retire;
  logic       [DomainBits-1:0] resv_retire_domain;
  // Domain IDs are sized for the large build, and a smaller build uses only their low bits
  /* verilator lint_off UNUSEDSIGNAL */
  domain_id_t                  retire_domain;
  /* verilator lint_on UNUSEDSIGNAL */

  rl_onehot_mux #(
      .Count(Trackers),
      .T    (domain_id_t)
  ) u_retire_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(retire_gnt),
      .data_i  (tracker_domain),
      .data_o  (retire_domain)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_retire        <= 1'b0;
      resv_retire_domain <= '0;
    end else begin
      resv_retire        <= retire_valid;
      resv_retire_domain <= retire_domain[DomainBits-1:0];
    end
  end

  // Show the trackers to the migration engine, which waits for a flushed domain's own
  assign tracker_active_o = tracker_active;
  assign tracker_addr_o   = tracker_addr;
  assign tracker_domain_o = tracker_domain;
  assign tracker_retire_o = retire_gnt;

  rl_home_queue #(
      .Cfg(Cfg)
  ) u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (req_valid_i),
      .req_i           (req_i),
      .req_free_o      (req_free_o),
      .tracker_active_i(tracker_active),
      .tracker_addr_i  (tracker_addr),
      .retire_i        (retire_valid),
      .retire_index_i  (retire_index),
      .under_i         (under),
      .under_one_i     (under_one),
      .alloc_here_i    (alloc_here),
      .open_i          (open),
      .can_alloc_i     (can_alloc),
      .tracker_free_i  (tracker_free),
      .alloc_index_i   (alloc_index),
      .pick_valid_o    (pick_valid),
      .pick_req_o      (pick_req),
      .pick_domain_o   (pick_domain)
  );

  rl_home_resv #(
      .Cfg(Cfg)
  ) u_resv (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (pick_valid),
      .alloc_domain_i (pick_domain),
      .retire_i       (resv_retire),
      .retire_domain_i(resv_retire_domain),
      .reservation_i  (reservation_i),
      .can_alloc_o    (can_alloc),
      .domain_busy_o  (domain_busy_o),
      .under_o        (under),
      .under_one_o    (under_one),
      .alloc_here_o   (alloc_here),
      .open_o         (open)
  );

  // ---------------------------------------------------------------------------
  // Trackers
  // ---------------------------------------------------------------------------

  // Register the migration push, so that the trackers' line compares start at flops
  logic       mig_push_valid_q;
  line_addr_t mig_push_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mig_push_valid_q <= 1'b0;
    end else begin
      mig_push_valid_q <= mig_push_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mig_push_valid_i) begin
      mig_push_addr_q <= mig_push_addr_i;
    end
  end

  for (genvar t = 0; t < Trackers; t++) begin : gen_tracker
    rl_home_tracker #(
        .Cfg  (Cfg),
        .Index(t)
    ) u_tracker (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .alloc_i          (alloc[t]),
        .req_i            (pick_req),
        .active_o         (tracker_active[t]),
        .holds_line_o     (tracker_holds_line[t]),
        .addr_o           (tracker_addr[t]),
        .domain_o         (tracker_domain[t]),
        .check_req_o      (check_req[t]),
        .check_gnt_i      (check_gnt[t]),
        .check_hit_i      (binv_query_hit_i),
        .binv_freed_i     (binv_freed_i),
        .mig_push_valid_i (mig_push_valid_q),
        .mig_push_addr_i  (mig_push_addr_q),
        .issue_req_o      (issue_req[t]),
        .issue_fresh_o    (issue_fresh[t]),
        .issue_op_o       (issue_op[t]),
        .issue_gnt_i      (issue_gnt[t]),
        .result_valid_i   (result_here[t]),
        .result_i         (result_i),
        .commit_i         (commit_i),
        .space_freed_i    (space_freed),
        .wq_done_i        (wq_done_here[t]),
        .snp_req_o        (snp_req[t]),
        .snp_op_o         (snp_op[t]),
        .snp_core_o       (snp_core[t]),
        .snp_gnt_i        (snp_gnt[t]),
        .rsp_valid_i      (rsp_here[t]),
        .rsp_i            (rsp_i),
        .din_valid_i      (din_here[t]),
        .mem_beat_valid_i (beat_here[t]),
        .mem_beat_error_i (rd_beat_i.error),
        .rd_req_o         (rd_req[t]),
        .rd_gnt_i         (rd_gnt[t]),
        .cmp_req_o        (cmp_req[t]),
        .cmp_op_o         (cmp_op[t]),
        .cmp_state_o      (cmp_state[t]),
        .cmp_gnt_i        (cmp_gnt[t]),
        .cmp_sent_i       (cmp_sent[t]),
        .out_req_o        (out_req[t]),
        .out_to_memory_o  (out_to_memory[t]),
        .out_from_memory_o(out_from_memory[t]),
        .out_state_o      (out_state[t]),
        .out_poison_o     (out_poison[t]),
        .out_done_i       (out_done[t]),
        .retire_req_o     (retire_req[t]),
        .retire_gnt_i     (retire_gnt[t])
    );
  end

  // ---------------------------------------------------------------------------
  // Line queries
  // ---------------------------------------------------------------------------

  // A back-invalidation waits only for trackers that hold their line. A tracker that waits for
  // that entry itself would otherwise deadlock with it.
  always_comb begin
    binv_line_busy_o = 1'b0;
    for (int t = 0; t < Trackers; t++) begin
      if (tracker_holds_line[t] && tracker_addr[t] == binv_line_addr_i) begin
        binv_line_busy_o = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Back-invalidation order check, one tracker a cycle
  // ---------------------------------------------------------------------------

  // Pick a tracker in one cycle and query its line in the next, so that no path runs from a
  // tracker's phase through the arbiter and the buffer's compare back to the phases. The
  // picked tracker stays in its check phase until the answer comes with its grant.
  logic       [    Trackers-1:0] check_pick;
  logic       [    Trackers-1:0] check_pick_q;
  logic                          check_valid;
  logic                          check_valid_q;
  line_addr_t                    check_addr;
  line_addr_t                    check_addr_q;
  // The check uses the one-hot pick alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [TrackerWidth-1:0] check_index;
  /* verilator lint_on UNUSEDSIGNAL */

  rl_home_arbiter #(
      .Count(Trackers)
  ) u_check_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(check_req & ~check_pick_q),
      .advance_i(1'b1),
      .grant_o  (check_pick),
      .valid_o  (check_valid),
      .index_o  (check_index)
  );

  // Select the picked line
  rl_onehot_mux #(
      .Count(Trackers),
      .T    (line_addr_t)
  ) u_check_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(check_pick),
      .data_i  (tracker_addr),
      .data_o  (check_addr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_pick_q  <= '0;
      check_valid_q <= 1'b0;
      check_addr_q  <= '0;
    end else begin
      check_pick_q  <= check_pick;
      check_valid_q <= check_valid;
      check_addr_q  <= check_addr;
    end
  end

  assign check_gnt = check_pick_q;
  assign binv_query_addr_o = check_valid_q ? check_addr_q : '0;

  // ---------------------------------------------------------------------------
  // Issue arbiter
  // ---------------------------------------------------------------------------

  rl_home_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_req_i    (issue_req),
      .issue_fresh_i  (issue_fresh),
      .issue_op_i     (issue_op),
      .issue_gnt_o    (issue_gnt),
      .binv_op_valid_i(binv_op_valid_i),
      .binv_op_i      (binv_op_i),
      .binv_op_ready_o(binv_op_ready_o),
      .op_valid_o     (op_valid_o),
      .op_ready_i     (op_ready_i),
      .room_i         (room_i),
      .op_o           (op_o),
      .can_book_i     (can_book_i),
      .book_o         (book_o)
  );

  // ---------------------------------------------------------------------------
  // Snoops, completions and memory reads
  // ---------------------------------------------------------------------------

  mesh_snp_t     [Trackers-1:0] snp_offer;
  mesh_cmp_out_t [Trackers-1:0] cmp_offer;
  mem_rd_req_t   [Trackers-1:0] rd_offer;

  // Gather each tracker's offers
  for (genvar t = 0; t < Trackers; t++) begin : gen_offer
    assign snp_offer[t] = '{
            op: snp_op[t],
            addr: tracker_addr[t],
            core: snp_core[t],
            home_id: home_id_t'(t)
        };
    assign cmp_offer[t] = '{
            op: cmp_op[t],
            core: issue_op[t].core,
            txn: issue_op[t].txn,
            state: cmp_state[t],
            home_id: home_id_t'(t)
        };
    assign rd_offer[t] = '{addr: tracker_addr[t], tracker: MaxTrackerWidth'(t)};
  end

  rl_home_channel #(
      .Count(Trackers),
      .T    (mesh_snp_t)
  ) u_snp_channel (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(snp_req),
      .offer_i  (snp_offer),
      .grant_o  (snp_gnt),
      .valid_o  (snp_valid_o),
      .ready_i  (snp_ready_i),
      .data_o   (snp_o)
  );

  rl_home_channel #(
      .Count(Trackers),
      .T    (mesh_cmp_out_t)
  ) u_cmp_channel (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(cmp_req),
      .offer_i  (cmp_offer),
      .grant_o  (cmp_gnt),
      .valid_o  (cmp_valid_o),
      .ready_i  (cmp_ready_i),
      .data_o   (cmp_o)
  );

  rl_home_channel #(
      .Count(Trackers),
      .T    (mem_rd_req_t)
  ) u_rd_channel (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(rd_req),
      .offer_i  (rd_offer),
      .grant_o  (rd_gnt),
      .valid_o  (rd_req_valid_o),
      .ready_i  (rd_req_ready_i),
      .data_o   (rd_req_o)
  );

  // ---------------------------------------------------------------------------
  // Line buffers
  // ---------------------------------------------------------------------------

  logic                     pipe_read;
  logic  [TrackerWidth-1:0] pipe_index;
  logic                     out_read;
  logic  [TrackerWidth-1:0] out_index;
  logic                     out_from_memory_sel;
  logic                     lbuf_read;
  logic  [TrackerWidth-1:0] lbuf_index;
  logic                     lbuf_from_memory;
  line_t                    lbuf_data;

  assign pipe_read  = lbuf_rd_en_i && !lbuf_rd_id_i[HomeIdBinvBit];
  assign pipe_index = lbuf_rd_id_i[TrackerWidth-1:0];

  // Select the sources by one-hot masks, which never read past the last tracker
  logic [Trackers-1:0] pipe_onehot;
  logic                pipe_from_memory;

  assign pipe_onehot = Trackers'(1) << pipe_index;
  assign pipe_from_memory = (out_from_memory & pipe_onehot) != '0;

  // The pipeline read has a fixed stage, so the line-out read waits for a free cycle
  assign lbuf_read = pipe_read || out_read;
  assign lbuf_index = pipe_read ? pipe_index : out_index;
  assign lbuf_from_memory = pipe_read ? pipe_from_memory : out_from_memory_sel;

  rl_home_lbuf #(
      .Cfg(Cfg)
  ) u_lbuf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mem_we_i        (rd_beat_valid_i),
      .mem_beat_i      (rd_beat_i.beat),
      .mem_index_i     (rd_beat_i.tracker[TrackerWidth-1:0]),
      .mem_data_i      (rd_beat_i.data),
      .din_we_i        (din_valid_i),
      .din_beat_i      (din_i.beat),
      .din_index_i     (din_i.home_id[TrackerWidth-1:0]),
      .din_data_i      (din_i.data),
      .rd_i            (lbuf_read),
      .rd_index_i      (lbuf_index),
      .rd_from_memory_i(lbuf_from_memory),
      .rd_data_o       (lbuf_data)
  );

  assign lbuf_rd_data_o = lbuf_data;

  // ---------------------------------------------------------------------------
  // Line out to the requester or to memory
  // ---------------------------------------------------------------------------

  // Read one line while the previous one waits in the output register, so that a line can
  // leave every other cycle. The read waits for a cycle without a pipeline read.
  logic                    read_pending;
  logic [TrackerWidth-1:0] read_index;
  logic                    read_to_memory;
  logic                    hold_valid;
  logic [TrackerWidth-1:0] hold_index;
  logic                    hold_to_memory;
  logic [    Trackers-1:0] out_busy;
  logic [    Trackers-1:0] out_eligible;
  logic [    Trackers-1:0] out_grant;
  logic                    out_any;
  logic                    out_taken;

  // Skip trackers whose line is already in the engine
  assign out_busy = (read_pending ? (Trackers'(1) << read_index) : '0) |
      (hold_valid ? (Trackers'(1) << hold_index) : '0);
  assign out_eligible = out_req & ~out_busy;

  rl_home_arbiter #(
      .Count(Trackers)
  ) u_out_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(out_eligible),
      .advance_i(out_read),
      .grant_o  (out_grant),
      .valid_o  (out_any),
      .index_o  (out_index)
  );

  // Select the winner's fields
  typedef struct packed {
    core_id_t   core;
    txn_id_t    txn;
    mesi_e      state;
    logic       poison;
    logic       to_memory;
    logic       from_memory;
    line_addr_t addr;
    domain_id_t domain;
  } out_fields_t;

  out_fields_t [Trackers-1:0] out_offer;
  out_fields_t                out_selected;

  for (genvar t = 0; t < Trackers; t++) begin : gen_out_offer
    assign out_offer[t] = '{
            core: issue_op[t].core,
            txn: issue_op[t].txn,
            state: out_state[t],
            poison: out_poison[t],
            to_memory: out_to_memory[t],
            from_memory: out_from_memory[t],
            addr: tracker_addr[t],
            domain: tracker_domain[t]
        };
  end

  rl_onehot_mux #(
      .Count(Trackers),
      .T    (out_fields_t)
  ) u_out_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(out_grant),
      .data_i  (out_offer),
      .data_o  (out_selected)
  );

  assign out_from_memory_sel = out_selected.from_memory;
  assign out_taken = hold_valid && (hold_to_memory ? wr_ready_i : fwd_ready_i);
  assign out_read = out_any && !pipe_read && !read_pending && (!hold_valid || out_taken);
  assign out_done = out_taken ? (Trackers'(1) << hold_index) : '0;
  assign fwd_valid_o = hold_valid && !hold_to_memory;
  assign wr_valid_o = hold_valid && hold_to_memory;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending   <= 1'b0;
      read_index     <= '0;
      read_to_memory <= 1'b0;
      hold_valid     <= 1'b0;
      hold_index     <= '0;
      hold_to_memory <= 1'b0;
      fwd_o          <= '0;
      wr_o           <= '0;
    end else begin

      // Read stage: take the fields with the read
      read_pending <= out_read;
      if (out_read) begin
        read_index     <= out_index;
        read_to_memory <= out_selected.to_memory;
        fwd_o.core     <= out_selected.core;
        fwd_o.txn      <= out_selected.txn;
        fwd_o.state    <= out_selected.state;
        fwd_o.home_id  <= home_id_t'(out_index);
        fwd_o.poison   <= out_selected.poison;
        wr_o.addr      <= out_selected.addr;
        wr_o.domain    <= out_selected.domain;
        wr_o.poison    <= 1'b0;
      end

      // Output register: hold the line until it is taken
      if (read_pending) begin
        hold_valid     <= 1'b1;
        hold_index     <= read_index;
        hold_to_memory <= read_to_memory;
        fwd_o.data     <= lbuf_data;
        wr_o.data      <= lbuf_data;
      end else if (out_taken) begin
        hold_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement, one tracker a cycle
  // ---------------------------------------------------------------------------

  rl_home_arbiter #(
      .Count(Trackers)
  ) u_retire_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(retire_req),
      .advance_i(1'b1),
      .grant_o  (retire_gnt),
      .valid_o  (retire_valid),
      .index_o  (retire_index)
  );

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------

  logic result_error;

  assign result_error = result_valid_i && result_i.op.valid && !result_i.op.id[HomeIdBinvBit] &&
      (result_i.action.status >= ResErrSlot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_event_o <= '0;
    end else begin
      err_event_o.valid <= result_error;
      err_event_o.kind <= (result_i.op.req == ReqWriteback && result_i.action.status == ResErrSlot) ?
          ErrWbNonResident : ErrRequest;
      err_event_o.domain <= result_i.op.domain;
      err_event_o.set <= '0;
      err_event_o.way <= '0;
      err_event_o.addr <= result_i.op.addr;
    end
  end

  assign rsp_ready_o = 1'b1;

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Hold every offered flit until it is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fwd_valid_o && !fwd_ready_i |=> fwd_valid_o && $stable(
      fwd_o
  ))
  else $error("rl_home: forwarded line dropped before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ))
  else $error("rl_home: memory write dropped before it was taken");

  // Allocate only an idle tracker
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pick_valid |-> tracker_free && !tracker_active[alloc_index])
  else $error("rl_home: allocation of an active tracker %0d", alloc_index);

  // Report a sent completion only for a tracker
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_sent_i |-> cmp_sent != '0)
  else $error("rl_home: completion sent for home_id %0d, which names no tracker", cmp_sent_id_i);

  // Address responses and data only to active trackers
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rsp_here & ~tracker_active) == '0 && (din_here & ~tracker_active) == '0)
  else $error("rl_home: response or data for an idle tracker");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (beat_here & ~tracker_active) == '0)
  else $error("rl_home: memory beat for an idle tracker");

  // Keep one active tracker a line
  logic [Trackers-1:0] line_shared;

  always_comb begin
    line_shared = '0;
    for (int a = 0; a < Trackers; a++) begin
      for (int b = 0; b < Trackers; b++) begin
        if (a != b && tracker_active[a] && tracker_active[b] && tracker_addr[a] == tracker_addr[b]) begin
          line_shared[a] = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) line_shared == '0)
  else $error("rl_home: two active trackers hold one line (%h)", line_shared);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
