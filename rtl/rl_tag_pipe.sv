// Tag pipeline

module rl_tag_pipe
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned WbCountWidth = $clog2(Cfg.WbEntries + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Home issue (P0)
    input  logic           op_valid_i,
    input  pipe_op_t       op_i,
    output logic           op_ready_o,
    output logic     [2:0] frame_count_o,
    output logic           room_o,

    // Pass result (P5)
    output logic         result_valid_o,
    output pipe_result_t result_o,

    // Line buffers (P4 read, P5 data)
    output logic     lbuf_rd_en_o,
    output home_id_t lbuf_rd_id_o,
    input  line_t    lbuf_rd_data_i,

    // Write-queue completion
    output logic     wq_done_valid_o,
    output home_id_t wq_done_id_o,

    // Migration engine
    input  mig_op_t   mig_op_i,
    input  mig_line_t mig_line_i,
    input  mig_row_t  mig_wrow_i,
    output logic      mig_row_valid_o,
    output mig_row_t  mig_row_o,
    output logic      mig_line_valid_o,
    output mig_line_t mig_line_o,
    output tbl_rsp_t  tbl_rsp_o,
    output logic      commit_o,

    // Translation side port
    input  chunk_idx_t                      owner_query_chunk_i,
    input  logic                            owner_query_sf_i,
    output owner_entry_t [  MaxColumns-1:0] owner_query_row_o,
    output cam_entry_t   [Cfg.NumSlots-1:0] cam_entries_o,
    output logic                            llc_blocks_closed_o,
    output logic                            sf_blocks_closed_o,

    // Mesh port
    output logic       unbook_o,
    output logic       dout_valid_o,
    output dout_line_t dout_o,

    // Memory interface
    output logic                           vwb_valid_o,
    output mem_wr_req_t                    vwb_o,
    input  logic        [WbCountWidth-1:0] wbb_free_i,

    // Back-invalidation buffer
    output logic                          binv_push_valid_o,
    output binv_push_t                    binv_push_o,
    input  logic                          binv_avail_i,
    input  logic       [MaxBinvWidth-1:0] binv_push_id_i,

    // Active trackers, which the filter victim must not hold (P4)
    input logic       [Cfg.NumTrackers-1:0] tracker_active_i,
    input line_addr_t [Cfg.NumTrackers-1:0] tracker_addr_i,

    // Profiling and errors
    output prof_event_t prof_event_o,
    output err_event_t  err_tag_o,
    output err_event_t  err_sf_o,
    output err_event_t  err_data_o
);

  localparam int unsigned OffsetWidth = offset_width(Cfg);
  localparam int unsigned LlcChunkWidth = llc_chunk_width(Cfg);
  localparam int unsigned SfChunkWidth = sf_chunk_width(Cfg);
  localparam int unsigned WqFreeWidth = $clog2(Cfg.WqEntries + 1);

  // Data-path state of a pass after P5
  typedef struct packed {
    logic       core;
    logic       victim;
    logic       move;
    core_id_t   requester;
    txn_id_t    txn;
    mesi_e      grant;
    home_id_t   id;
    domain_id_t domain;
    set_idx_t   set;
    way_idx_t   way;
    line_addr_t addr;
  } data_stage_t;

  // Status values that turn a pass back with no write
  function automatic logic writes_allowed(res_status_e status);
    return !(res_turned_back(status) ||
             status inside {ResErrSlot, ResErrMap, ResErrOwner, ResErrPoison, ResErrClosing});
  endfunction

  // Frame count
  logic [2:0] frame_count;
  logic       bubble_req;
  logic       bubble_hold;
  logic       init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_count <= '0;
      bubble_hold <= 1'b0;
    end else begin
      frame_count <= frame_count + 1'b1;
      bubble_hold <= bubble_req;
    end
  end

  assign frame_count_o = frame_count;
  assign op_ready_o = init_done && frame_count != 3'(MigrationSlot) && !bubble_hold;

  // Stage registers P1 to P5
  pipe_op_t p1_op;
  pipe_op_t p2_op;
  pipe_op_t p3_op;
  pipe_op_t p4_op;
  pipe_op_t p5_op;
  mig_op_t  p1_mig;
  mig_op_t  p2_mig;
  mig_op_t  p3_mig;
  mig_op_t  p4_mig;
  mig_op_t  p5_mig;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_op  <= '0;
      p2_op  <= '0;
      p3_op  <= '0;
      p4_op  <= '0;
      p5_op  <= '0;
      p1_mig <= '0;
      p2_mig <= '0;
      p3_mig <= '0;
      p4_mig <= '0;
      p5_mig <= '0;
    end else begin
      p1_op <= op_i;
      p1_op.valid <= op_valid_i && op_ready_o;
      p1_mig <= (frame_count == 3'(MigrationSlot) && init_done) ? mig_op_i : '0;
      p2_op <= p1_op;
      p3_op <= p2_op;
      p4_op <= p3_op;
      p5_op <= p4_op;
      p2_mig <= p1_mig;
      p3_mig <= p2_mig;
      p4_mig <= p3_mig;
      p5_mig <= p4_mig;
    end
  end

  // Passes at P1 to P4 that booked buffer room
  logic       p1_booked;
  logic [2:0] booked_count;
  logic       wq_room_one;
  logic       wq_room_two;

  assign p1_booked = p1_op.valid && p1_op.books_room;
  assign booked_count = 3'(p1_booked) + 3'(p2_op.valid && p2_op.books_room)
      + 3'(p3_op.valid && p3_op.books_room) + 3'(p4_op.valid && p4_op.books_room);

  // Translation (P1 to P3)
  // A smaller build ties the upper chunk bits to zero
  /* verilator lint_off UNUSEDSIGNAL */
  chunk_idx_t p2_llc_pchunk;
  chunk_idx_t p2_sf_pchunk;
  /* verilator lint_on UNUSEDSIGNAL */
  xlate_res_t p3_res;
  occ_set_t   llc_occ_set;
  occ_set_t   sf_occ_set;
  logic       xlate_init_done;

  rl_xlate #(
      .Cfg(Cfg)
  ) u_xlate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_o        (xlate_init_done),
      .p1_valid_i         (p1_op.valid),
      .p1_domain_i        (p1_op.domain),
      .p1_llc_lchunk_i    (chunk_idx_t'(p1_op.addr[OffsetWidth+:LlcChunkWidth])),
      .p1_sf_lchunk_i     (chunk_idx_t'(p1_op.addr[OffsetWidth+:SfChunkWidth])),
      .p2_llc_pchunk_o    (p2_llc_pchunk),
      .p2_sf_pchunk_o     (p2_sf_pchunk),
      .p3_res_o           (p3_res),
      .p1_mig_op_i        (p1_mig),
      .tbl_rsp_o          (tbl_rsp_o),
      .llc_occ_set_i      (llc_occ_set),
      .sf_occ_set_i       (sf_occ_set),
      .owner_query_sf_i   (owner_query_sf_i),
      .owner_query_chunk_i(owner_query_chunk_i),
      .owner_query_row_o  (owner_query_row_o),
      .cam_entries_o      (cam_entries_o),
      .llc_blocks_closed_o(llc_blocks_closed_o),
      .sf_blocks_closed_o (sf_blocks_closed_o)
  );

  // Form the physical sets (P2)
  logic     p2_mig_llc;
  logic     p2_mig_sf;
  logic     p2_llc_read;
  set_idx_t p2_llc_set;
  set_idx_t p2_sf_set;

  assign p2_mig_llc = p2_mig.valid && !p2_mig.sf
      && p2_mig.kind inside {MigRowRead, MigMoveRead, MigMoveWrite, MigRowWrite};
  assign p2_mig_sf = p2_mig.valid && p2_mig.sf && p2_mig.kind == MigRowRead;
  assign p2_llc_read = p2_op.valid || p2_mig_llc;

  always_comb begin
    p2_llc_set = set_idx_t'({p2_llc_pchunk[LlcChunkWidth-1:0], p2_op.addr[OffsetWidth-1:0]});
    p2_sf_set  = set_idx_t'({p2_sf_pchunk[SfChunkWidth-1:0], p2_op.addr[OffsetWidth-1:0]});
    if (p2_mig.valid) begin
      p2_llc_set = p2_mig.set;
      p2_sf_set  = p2_mig.set;
    end
  end

  // P3 to P5 sets and translation
  set_idx_t   p3_llc_set;
  set_idx_t   p4_llc_set;
  set_idx_t   p5_llc_set;
  // The physical chunks of the translation are used at P2 already
  /* verilator lint_off UNUSEDSIGNAL */
  xlate_res_t p4_res;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    p3_llc_set <= p2_llc_set;
    p4_llc_set <= p3_llc_set;
    p5_llc_set <= p4_llc_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_res <= '0;
    end else begin
      p4_res <= p3_res;
    end
  end

  // LLC tags
  pipe_lookup_t lookup;
  pipe_action_t action;
  pipe_lookup_t p5_lookup;
  pipe_action_t p5_action;
  logic         p5_allow;
  mig_row_t     llc_mig_row;
  mig_row_t     sf_mig_row;
  logic         llc_init_done;
  logic         sf_init_done;
  logic         sf_mig_row_valid;

  rl_tag_pipe_llc #(
      .Cfg(Cfg)
  ) u_llc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_o      (llc_init_done),
      .p2_read_i        (p2_llc_read),
      .p2_lookup_i      (p2_op.valid),
      .p2_set_i         (p2_llc_set),
      .p2_domain_i      (p2_op.domain),
      .p4_lookup_i      (p4_op.valid),
      .p4_domain_i      (p4_op.domain),
      .p4_addr_i        (p4_op.addr),
      .p4_columns_i     (p4_res.llc_columns),
      .p4_mig_i         (p4_mig),
      .p4_hit_o         (lookup.llc_hit),
      .p4_hit_way_o     (lookup.llc_hit_way),
      .p4_hit_dirty_o   (lookup.llc_hit_dirty),
      .p4_victim_ok_o   (lookup.llc_victim_ok),
      .p4_victim_way_o  (lookup.llc_victim_way),
      .p4_victim_valid_o(lookup.llc_victim_valid),
      .p4_victim_dirty_o(lookup.llc_victim_dirty),
      .p4_victim_addr_o (lookup.llc_victim_addr),
      .p4_marked_o      (lookup.llc_marked),
      .p4_mig_row_o     (llc_mig_row),
      .p5_action_i      (p5_action),
      .p5_allow_i       (p5_allow),
      .occ_set_o        (llc_occ_set),
      .err_o            (err_tag_o)
  );

  // Snoop filter
  rl_snoop_filter #(
      .Cfg(Cfg)
  ) u_sf (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_o        (sf_init_done),
      .p2_valid_i         (p2_op.valid),
      .p2_set_i           (p2_sf_set),
      .p2_domain_i        (p2_op.domain),
      .p2_mig_row_read_i  (p2_mig_sf),
      .p3_res_i           (p3_res),
      .p4_op_i            (p4_op),
      .p4_mig_op_i        (p4_mig),
      .p4_hit_o           (lookup.sf_hit),
      .p4_hit_way_o       (lookup.sf_hit_way),
      .p4_hit_excl_o      (lookup.sf_hit_excl),
      .p4_hit_sharers_o   (lookup.sf_hit_sharers),
      .p4_victim_ok_o     (lookup.sf_victim_ok),
      .p4_victim_way_o    (lookup.sf_victim_way),
      .p4_victim_valid_o  (lookup.sf_victim_valid),
      .p4_victim_excl_o   (lookup.sf_victim_excl),
      .p4_victim_addr_o   (lookup.sf_victim_addr),
      .p4_victim_sharers_o(lookup.sf_victim_sharers),
      .p4_marked_o        (lookup.sf_marked),
      .mig_row_valid_o    (sf_mig_row_valid),
      .mig_row_o          (sf_mig_row),
      .tracker_active_i   (tracker_active_i),
      .tracker_addr_i     (tracker_addr_i),
      .p5_op_i            (p5_op),
      .p5_action_i        (p5_action),
      .p5_allow_i         (p5_allow),
      .p5_mig_op_i        (p5_mig),
      .p5_mig_row_i       (mig_wrow_i),
      .binv_push_valid_o  (binv_push_valid_o),
      .binv_push_o        (binv_push_o),
      .sf_occ_set_o       (sf_occ_set),
      .err_o              (err_sf_o)
  );

  assign init_done   = xlate_init_done && llc_init_done && sf_init_done;
  assign init_done_o = init_done;

  // Victims still on their way to the write-back buffer
  logic                   p6_victim;
  logic                   p7_victim;
  logic                   p5_victim;
  logic [WqFreeWidth-1:0] wq_free;
  logic                   p5_push;

  // Lookup at P4
  always_comb begin
    lookup.err_no_slot = !p4_res.slot_hit;
    lookup.err_map = p4_res.slot_hit && !(p4_res.llc_map_valid && p4_res.sf_map_valid);
    lookup.llc_unowned = p4_res.llc_columns == '0;
    lookup.sf_unowned = p4_res.sf_columns == '0;
    lookup.llc_closed = |p4_res.llc_closed;
    lookup.sf_closed = |p4_res.sf_closed;
    lookup.domain_closed = p4_res.domain_closed;
    lookup.group = p4_res.group;
    lookup.slot = p4_res.slot;
    lookup.binv_avail = binv_avail_i;
  end

  // Decode each outcome of the filter victim beside the pick, and select by the victim's ok and
  // valid bits, which settle last. The valid bit counts only with a victim, because the decode
  // never takes the victim way without one. A valid victim is decoded with and without a free
  // back-invalidation entry, because that answer counts the push of the pass at P5.
  localparam int unsigned VictimOutcomes = 4;

  pipe_action_t [VictimOutcomes-1:0] outcome_action;

  for (genvar outcome = 0; outcome < VictimOutcomes; outcome++) begin : g_decode
    pipe_lookup_t outcome_lookup;

    always_comb begin
      outcome_lookup = lookup;
      outcome_lookup.sf_victim_ok = (outcome != 0);
      outcome_lookup.sf_victim_valid = (outcome >= 2);
      outcome_lookup.binv_avail = (outcome == 3);
    end

    rl_pipe_decode #(
        .Cfg(Cfg)
    ) u_decode (
        .op_i    (p4_op),
        .lookup_i(outcome_lookup),
        .action_o(outcome_action[outcome])
    );
  end

  always_comb begin
    action = outcome_action[0];
    if (lookup.sf_victim_ok) begin
      action = outcome_action[1];
      if (lookup.sf_victim_valid) begin
        action = lookup.binv_avail ? outcome_action[3] : outcome_action[2];
      end
    end
  end

  logic p4_allow;

  assign p4_allow = p4_op.valid && writes_allowed(action.status);
  assign unbook_o = p4_op.valid && p4_op.books_data && !action.data_read_core;
  // Read the line buffer for every pass that carries data, before the action is known, to keep
  // the read address off the lookup and decode path. A pass that writes nothing drops the data.
  assign lbuf_rd_en_o = p4_op.valid && (p4_op.data_src != DataSrcNone);
  assign lbuf_rd_id_o = p4_op.id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_lookup <= '0;
      p5_action <= '0;
      p5_allow  <= 1'b0;
    end else begin
      p5_lookup <= lookup;
      p5_action <= action;
      p5_allow  <= p4_allow;
    end
  end

  // Data access at P5
  logic     data_read;
  logic     data_write;
  logic     mig_move_read;
  logic     mig_move_write;
  way_idx_t read_way;
  way_idx_t write_way;
  logic     rd_valid;
  set_idx_t rd_set;
  way_idx_t rd_way;
  logic     wr_valid;
  line_t    wr_data;
  logic     wr_poison;
  way_idx_t wr_way;

  assign mig_move_read = p5_mig.valid && !p5_mig.sf && p5_mig.kind == MigMoveRead;
  assign mig_move_write = p5_mig.valid && !p5_mig.sf && p5_mig.kind == MigMoveWrite;
  assign data_read = p5_allow && (p5_action.data_read_core || p5_action.victim_wb);
  assign data_write = p5_allow && p5_action.data_write;
  assign read_way = p5_action.victim_wb ? p5_lookup.llc_victim_way : p5_lookup.llc_hit_way;
  assign write_way = (p5_action.llc_way_sel == WaySelVictim) ? p5_lookup.llc_victim_way
      : p5_lookup.llc_hit_way;
  assign p5_victim = p5_allow && p5_action.victim_wb;
  assign p5_push = data_read && data_write;

  assign rd_valid = data_read || mig_move_read;
  assign rd_set = p5_llc_set;
  assign rd_way = mig_move_read ? p5_mig.way : read_way;
  assign wr_valid = data_write || mig_move_write;
  assign wr_way = mig_move_write ? p5_mig.way : write_way;
  assign wr_data = mig_move_write ? mig_line_i.data : lbuf_rd_data_i;
  assign wr_poison = mig_move_write ? mig_line_i.poison : p5_op.flags[PopFlagPoison];

  line_t data_line;
  logic  data_valid;
  logic  data_poison;
  logic  data_corrected;

  rl_data_array #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_valid_i     (rd_valid),
      .rd_core_i      (data_read && p5_action.data_read_core),
      .rd_take_i      (mig_move_read),
      .rd_set_i       (rd_set),
      .rd_way_i       (rd_way),
      .wr_valid_i     (wr_valid),
      .wr_queue_i     (data_read && data_write),
      .wr_set_i       (p5_llc_set),
      .wr_way_i       (wr_way),
      .wr_data_i      (wr_data),
      .wr_poison_i    (wr_poison),
      .wr_tracked_i   (data_write),
      .wr_id_i        (p5_op.id),
      .booked_i       (booked_count),
      .wq_free_o      (wq_free),
      .room_one_o     (wq_room_one),
      .room_two_o     (wq_room_two),
      .rd_valid_o     (data_valid),
      .rd_data_o      (data_line),
      .rd_poison_o    (data_poison),
      .rd_corrected_o (data_corrected),
      .bubble_req_o   (bubble_req),
      .wq_done_valid_o(wq_done_valid_o),
      .wq_done_id_o   (wq_done_id_o)
  );

  // Carry the pass to P7
  data_stage_t p5_data;
  data_stage_t p6_data;
  data_stage_t p7_data;

  always_comb begin
    p5_data           = '0;
    p5_data.core      = data_read && p5_action.data_read_core;
    p5_data.victim    = p5_victim;
    p5_data.move      = mig_move_read;
    p5_data.requester = p5_op.core;
    p5_data.txn       = p5_op.txn;
    p5_data.grant     = p5_action.grant;
    p5_data.id        = p5_op.id;
    p5_data.domain    = mig_move_read ? p5_mig.domain : p5_op.domain;
    p5_data.set       = rd_set;
    p5_data.way       = rd_way;
    p5_data.addr      = p5_action.victim_wb ? p5_lookup.llc_victim_addr : p5_op.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p6_data <= '0;
      p7_data <= '0;
    end else begin
      p6_data <= p5_data;
      p7_data <= p6_data;
    end
  end

  assign p6_victim = p6_data.victim;
  assign p7_victim = p7_data.victim;

  // Write-back buffer claims of the next cycle at P2 to P7: bookings now at P1 to P4 (the one at
  // P4 stands for a victim at P5) and victims now at P5 and P6. At most one entry is taken in
  // this cycle, by the victim at P7 or by another writer while more than the reserve are free.
  logic [2:0] wbb_claims;
  logic       wbb_take;
  logic [1:0] wbb_room_q;

  assign wbb_claims = booked_count + 3'(p5_victim) + 3'(p6_victim);
  assign wbb_take   = p7_victim || (32'(wbb_free_i) > WbVictimReserve);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbb_room_q <= '0;
    end else begin
      wbb_room_q[0] <= 32'(wbb_free_i) >= 32'(wbb_take) + 32'(wbb_claims) + 1;
      wbb_room_q[1] <= 32'(wbb_free_i) >= 32'(wbb_take) + 32'(wbb_claims) + 2;
    end
  end

  // A pass that books room may issue when both buffers have an entry for it, beside the one
  // booked at P1
  assign room_o = p1_booked ? (wq_room_two && wbb_room_q[1]) : (wq_room_one && wbb_room_q[0]);

  // Victim line and moved line at P7
  always_comb begin
    vwb_o        = '0;
    vwb_o.addr   = p7_data.addr;
    vwb_o.domain = p7_data.domain;
    vwb_o.poison = data_poison;
    vwb_o.data   = data_line;
  end

  assign vwb_valid_o = p7_data.victim;
  assign mig_line_valid_o = p7_data.move;
  assign mig_line_o.poison = data_poison;
  assign mig_line_o.data = data_line;

  always_comb begin
    err_data_o        = '0;
    err_data_o.valid  = data_valid && (data_poison || data_corrected);
    err_data_o.kind   = data_poison ? ErrDataUncorrected : ErrDataCorrected;
    err_data_o.domain = p7_data.domain;
    err_data_o.set    = p7_data.set;
    err_data_o.way    = p7_data.way;
    err_data_o.addr   = p7_data.move ? '0 : p7_data.addr;
  end

  // Line to the mesh port at P8
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dout_valid_o <= 1'b0;
    end else begin
      dout_valid_o <= p7_data.core;
    end
  end

  always_ff @(posedge clk_i) begin
    dout_o.core    <= p7_data.requester;
    dout_o.txn     <= p7_data.txn;
    dout_o.state   <= p7_data.grant;
    dout_o.home_id <= p7_data.id;
    dout_o.poison  <= data_poison;
    dout_o.data    <= data_line;
  end

  // Result and events at P5
  assign result_valid_o = p5_op.valid;

  always_comb begin
    result_o             = '0;
    result_o.op          = p5_op;
    result_o.lookup      = p5_lookup;
    result_o.action      = p5_action;
    result_o.binv_pushed = binv_push_valid_o;
    result_o.binv_id     = binv_push_valid_o ? binv_push_id_i : '0;
  end

  always_comb begin
    prof_event_o        = '0;
    prof_event_o.valid  = p5_op.valid && p5_action.count_access;
    prof_event_o.domain = p5_op.domain;
    prof_event_o.group  = p5_lookup.group;
    prof_event_o.miss   = p5_action.count_miss;
  end

  // Wake passes turned back by a closed block whenever a slot operation reopens blocks
  assign commit_o = p5_mig.valid && (p5_mig.kind inside {MigCommit, MigOpen, MigOwnerWrite});

  // Rows for the migration engine at P4
  assign mig_row_valid_o = p4_mig.valid && p4_mig.kind == MigRowRead;
  assign mig_row_o = p4_mig.sf ? sf_mig_row : llc_mig_row;

`ifndef SYNTHESIS
  // The reset only disables these assertions, so its synchronous use is intended
  // verilator lint_off SYNCASYNCNET

  // The migration slot takes no home pass
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_count == 3'(MigrationSlot) |-> !op_ready_o)
  else $error("rl_tag_pipe: home pass offered in the migration slot");

  // Two passes of one domain never enter in adjacent cycles, so the lookup at P4 needs no write
  // of the pass at P5
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p4_op.valid && p5_op.valid |-> p4_op.domain != p5_op.domain)
  else $error("rl_tag_pipe: two passes of domain %0d at P4 and P5", p4_op.domain);

  // A home pass and a migration operation never share a stage
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(p1_op.valid && p1_mig.valid))
  else $error("rl_tag_pipe: home pass and migration operation in one slot");

  // One data RAM access at P5
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(p5_allow && p5_action.data_read_core && p5_action.victim_wb))
  else $error("rl_tag_pipe: core read and victim read in one pass");

  // Keep an entry of each buffer for every booked pass
  logic p5_booked;

  assign p5_booked = p5_op.valid && p5_op.books_room;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(wq_free) >= 32'(booked_count) + 32'(p5_booked))
  else $error("rl_tag_pipe: write queue holds fewer free entries than booked passes");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(wbb_free_i) >= 32'(booked_count) + 32'(p5_victim) + 32'(p6_victim) + 32'(p7_victim)
      && 32'(booked_count) + 32'(p5_victim) + 32'(p6_victim) + 32'(p7_victim)
      <= WbVictimReserve)
  else $error("rl_tag_pipe: write-back buffer holds fewer free entries than booked passes");

  // A queued write and a victim write-back belong to a pass that booked room
  assert property (@(posedge clk_i) disable iff (!rst_ni) (p5_push || p5_victim) |-> p5_booked)
  else $error("rl_tag_pipe: queued write or victim of a pass that booked no room");

  // A read hit reaches the mesh port exactly at P8
  assert property (@(posedge clk_i) disable iff (!rst_ni) p7_data.core |=> dout_valid_o)
  else $error("rl_tag_pipe: read data missed P8");

  // The migration row answers a row read
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mig_row_valid_o && p4_mig.sf |-> sf_mig_row_valid)
  else $error("rl_tag_pipe: filter row read without a row");

  // A data write reads its line at P4
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p4_allow && action.data_write |-> lbuf_rd_en_o)
  else $error("rl_tag_pipe: data write without a line-buffer read");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
