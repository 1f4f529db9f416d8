// Home engine testbench

module tb_home #(
    parameter bit TurnOnly  = 1'b0,
    parameter bit SlotsOnly = 1'b0,
    parameter bit PushOnly  = 1'b0,
    parameter bit PushTwice = 1'b0
);
  import rl_pkg::*;

  // Run the small build unless told otherwise
`ifdef RL_LARGE
  localparam rl_cfg_t Cfg = RlCfgLarge;
`else
  localparam rl_cfg_t Cfg = RlCfgSmall;
`endif
  localparam int unsigned Cores = Cfg.NumCores;
  localparam int unsigned Domains = Cfg.NumDomains;
  localparam int unsigned Lines = 64;
  localparam int unsigned MemoryLatency = 20;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned BinvSlots = 4;
  localparam int unsigned BacklogDepth = 10;
  localparam int unsigned ReadBase = 41;
  localparam int unsigned WritebackBase = ReadBase + BacklogDepth;

  // Line index of the test addresses
  function automatic int line_index(line_addr_t addr);
    return int'(addr[5:0]);
  endfunction

  function automatic line_addr_t line_addr(int index);
    return line_addr_t'(32'h1000 + index);
  endfunction

  // Memory's initial line, a pattern of the index
  function automatic line_t initial_line(int index);
    line_t line;
    for (int word = 0; word < 16; word++) begin
      line[word*32+:32] = 32'hA500_0000 | (index << 8) | word;
    end
    return line;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL watchdog after %0d cycles", cycle);
    end
  end

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("Error: check failed at cycle %0d: %s", cycle, message);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                                             req_valid;
  mesh_req_t                                        req;
  logic                                             req_free;
  logic                                             snp_valid;
  mesh_snp_t                                        snp;
  logic                                             cmp_valid;
  mesh_cmp_out_t                                    cmp;
  logic                                             rsp_valid;
  logic                                             rsp_ready;
  mesh_cmp_in_t                                     rsp;
  logic                                             din_valid;
  mesh_dat_in_t                                     din;
  logic                                             book;
  logic                                             can_book;
  logic                                             fwd_valid;
  dout_line_t                                       fwd;
  logic                                             op_valid;
  logic                                             op_ready;
  pipe_op_t                                         op;
  logic                                             result_valid;
  pipe_result_t                                     result;
  logic                                             lbuf_rd_en;
  home_id_t                                         lbuf_rd_id;
  line_t                                            lbuf_rd_data;
  logic                                             commit;
  logic                                             snp_ready;
  logic                                             cmp_ready;
  logic                                             cmp_sent;
  home_id_t                                         cmp_sent_id;
  logic                                             fwd_ready;
  logic                                             rd_req_ready;
  logic                                             wr_ready;
  line_addr_t                                       line_probe;
  logic                                             wq_done_valid;
  home_id_t                                         wq_done_id;
  logic                                             binv_op_valid;
  pipe_op_t                                         binv_op;
  logic                                             binv_op_ready;
  line_addr_t                                       binv_query_addr;
  logic                                             binv_query_hit;
  logic                                             binv_freed;
  logic                                             binv_line_busy;
  logic                                             home_query_hit;
  logic                                             home_freed;
  line_addr_t                                       home_line_addr;
  logic                                             mig_push_valid;
  line_addr_t                                       mig_push_addr;
  logic          [Cfg.NumTrackers-1:0]              tracker_active;
  line_addr_t    [Cfg.NumTrackers-1:0]              tracker_addr;
  logic                                             probe_held;
  logic                                             rd_req_valid;
  mem_rd_req_t                                      rd_req;
  logic                                             rd_beat_valid;
  mem_rd_beat_t                                     rd_beat;
  logic                                             wr_valid;
  mem_wr_req_t                                      wr;
  logic          [Domains-1:0][MaxTrackerWidth-1:0] reservation;
  logic          [Domains-1:0]                      domain_busy;
  err_event_t                                       err_event;

  rl_home #(
      .Cfg(Cfg)
  ) u_home (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .req_free_o       (req_free),
      .snp_valid_o      (snp_valid),
      .snp_ready_i      (snp_ready),
      .snp_o            (snp),
      .cmp_valid_o      (cmp_valid),
      .cmp_ready_i      (cmp_ready),
      .cmp_o            (cmp),
      .cmp_sent_i       (cmp_sent),
      .cmp_sent_id_i    (cmp_sent_id),
      .rsp_valid_i      (rsp_valid),
      .rsp_ready_o      (rsp_ready),
      .rsp_i            (rsp),
      .din_valid_i      (din_valid),
      .din_i            (din),
      .book_o           (book),
      .can_book_i       (can_book),
      .fwd_valid_o      (fwd_valid),
      .fwd_ready_i      (fwd_ready),
      .fwd_o            (fwd),
      .op_valid_o       (op_valid),
      .op_ready_i       (op_ready),
      .room_i           (1'b1),
      .op_o             (op),
      .result_valid_i   (result_valid),
      .result_i         (result),
      .lbuf_rd_en_i     (lbuf_rd_en),
      .lbuf_rd_id_i     (lbuf_rd_id),
      .lbuf_rd_data_o   (lbuf_rd_data),
      .commit_i         (commit),
      .wq_done_valid_i  (wq_done_valid),
      .wq_done_id_i     (wq_done_id),
      .binv_op_valid_i  (binv_op_valid),
      .binv_op_ready_o  (binv_op_ready),
      .binv_op_i        (binv_op),
      .binv_query_addr_o(binv_query_addr),
      .binv_query_hit_i (home_query_hit),
      .binv_freed_i     (home_freed),
      .mig_push_valid_i (mig_push_valid),
      .mig_push_addr_i  (mig_push_addr),
      .binv_line_addr_i (home_line_addr),
      .binv_line_busy_o (binv_line_busy),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_beat_valid_i  (rd_beat_valid),
      .rd_beat_i        (rd_beat),
      .wr_valid_o       (wr_valid),
      .wr_ready_i       (wr_ready),
      .wr_o             (wr),
      .wbb_freed_i      (1'b0),
      .reservation_i    (reservation),
      .domain_busy_o    (domain_busy),
      .tracker_active_o (tracker_active),
      .tracker_addr_o   (tracker_addr),
      .err_event_o      (err_event)
  );

  // Find the probed line among the active trackers, as the filter does for its victims
  always_comb begin
    probe_held = 1'b0;
    for (int t = 0; t < Cfg.NumTrackers; t++) begin
      if (tracker_active[t] && tracker_addr[t] == line_probe) begin
        probe_held = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Model state: LLC, filter, memory, cores
  // ---------------------------------------------------------------------------

  bit       llc_valid      [  Lines];
  bit       llc_dirty      [  Lines];
  line_t    llc_data       [  Lines];
  bit       sf_valid       [  Lines];
  bit       sf_excl        [  Lines];
  sharers_t sf_sharers     [  Lines];
  bit       closed         [  Lines];
  line_t    memory         [  Lines];
  line_t    golden         [  Lines];
  int       memory_reads   [  Lines];
  bit       read_error     [  Lines];
  bit       nonresident    [Domains];
  bit       closing        [Domains];
  bit       sf_pressure;
  bit       llc_pressure;
  bit       binv_avail;
  bit       sf_no_way;

  mesi_e    core_state     [  Cores] [Lines];
  line_t    core_data      [  Cores] [Lines];
  bit       core_wb        [  Cores] [Lines];
  bit       core_wb_snooped[  Cores] [Lines];
  line_t    core_wb_data   [  Cores] [Lines];
  bit       hold_ack       [  Cores];

  // Transactions of each core, by txn
  bit       txn_done       [  Cores] [  256];
  bit       txn_error      [  Cores] [  256];
  bit       txn_poison     [  Cores] [  256];
  bit       txn_data       [  Cores] [  256];
  mesi_e    txn_state      [  Cores] [  256];
  int       txn_issue      [  Cores] [  256];
  int       txn_ack        [  Cores] [  256];
  home_id_t txn_home       [  Cores] [  256];
  bit       txn_ack_owed   [  Cores] [  256];
  bit       txn_pulled     [  Cores] [  256];

  int       snoops_to      [  Cores];
  core_id_t requester_of   [    256];
  int       credits;
  int       issues_of_kind [     16];

  // ---------------------------------------------------------------------------
  // Reference protocol table
  // ---------------------------------------------------------------------------

  // Filter entry write into the hit way or a victim way
  function automatic pipe_action_t write_filter(pipe_action_t action, pipe_lookup_t lookup,
                                                bit excl, sharers_t sharers);
    action.sf_we          = 1'b1;
    action.sf_way_sel     = lookup.sf_hit ? WaySelHit : WaySelVictim;
    action.sf_new_valid   = sharers != '0;
    action.sf_new_excl    = excl && sharers != '0;
    action.sf_new_sharers = sharers;
    action.sf_touch       = 1'b1;
    action.sf_victim_binv = !lookup.sf_hit && lookup.sf_victim_valid;
    action.sf_lfsr_step   = !lookup.sf_hit;
    return action;
  endfunction

  // LLC line write, placed on a miss
  function automatic pipe_action_t write_llc(pipe_action_t action, pipe_lookup_t lookup, bit dirty);
    action.llc_tag_we    = 1'b1;
    action.llc_way_sel   = lookup.llc_hit ? WaySelHit : WaySelVictim;
    action.llc_new_valid = 1'b1;
    action.llc_new_dirty = dirty || (lookup.llc_hit && lookup.llc_hit_dirty);
    action.data_write    = 1'b1;
    action.llc_touch     = 1'b1;
    action.llc_lfsr_step = !lookup.llc_hit;
    action.victim_wb     = !lookup.llc_hit && lookup.llc_victim_valid && lookup.llc_victim_dirty;
    return action;
  endfunction

  function automatic pipe_action_t reference_action(pipe_op_t pass, pipe_lookup_t lookup);
    pipe_action_t action;
    sharers_t     me;
    sharers_t     listed;
    sharers_t     others;
    bit           after_snoop;
    bit           filter_room;
    res_status_e  filter_full;
    bit           upgrade_row;
    bit           shared_row;
    bit           needs_snoop;
    bit           new_excl;
    sharers_t     new_list;
    mesi_e        new_grant;
    bit           partition_error;

    action = '0;
    action.status = ResDone;
    me = sharers_t'(1) << pass.core;
    listed = lookup.sf_hit ? lookup.sf_hit_sharers : '0;
    others = listed & ~me;
    after_snoop = pass.flags[PopFlagSnoopDone];
    filter_room     = lookup.sf_hit ||
        (lookup.sf_victim_ok && (!lookup.sf_victim_valid || lookup.binv_avail));
    filter_full = lookup.sf_victim_ok ? ResNoBuffer : ResNoWay;
    partition_error = lookup.err_no_slot || lookup.err_map || lookup.llc_unowned ||
        lookup.sf_unowned;

    unique case (pass.kind)
      PopRead, PopUpgrade: begin
        upgrade_row = (pass.kind == PopUpgrade) && ((listed & me) != '0);
        shared_row  = !upgrade_row && (pass.req == ReqRdShared);
        if (upgrade_row) begin
          needs_snoop = others != '0;
          new_excl    = 1'b1;
          new_list    = me;
          new_grant   = MesiM;
        end else if (shared_row) begin
          needs_snoop = lookup.sf_hit && lookup.sf_hit_excl && others != '0;
          new_excl    = !after_snoop && others == '0;
          new_list    = new_excl ? me : (listed | me);
          new_grant   = new_excl ? MesiE : MesiS;
        end else begin
          needs_snoop = others != '0;
          new_excl    = 1'b1;
          new_list    = me;
          new_grant   = MesiM;
        end

        if (lookup.err_no_slot) action.status = ResErrSlot;
        else if (lookup.err_map) action.status = ResErrMap;
        else if (lookup.llc_unowned || lookup.sf_unowned) action.status = ResErrOwner;
        else if (lookup.domain_closed) action.status = ResErrClosing;
        else if ((lookup.llc_marked && !lookup.llc_hit) || (lookup.sf_marked && !lookup.sf_hit))
          action.status = ResErrPoison;
        else if (lookup.llc_closed || lookup.sf_closed) action.status = ResClosed;
        else if (needs_snoop && !after_snoop) action.status = ResSnoop;
        else if (upgrade_row) begin
          action        = write_filter(action, lookup, new_excl, new_list);
          action.grant  = MesiM;
          action.status = ResDone;
        end else if (lookup.llc_hit) begin
          action.grant          = new_grant;
          action.data_read_core = 1'b1;
          action.llc_way_sel    = WaySelHit;
          action.llc_touch      = 1'b1;
          if (filter_room) begin
            action        = write_filter(action, lookup, new_excl, new_list);
            action.status = ResDataSent;
          end else begin
            action.status = ResSfPending;
          end
        end else if (filter_room) begin
          action        = write_filter(action, lookup, new_excl, new_list);
          action.grant  = new_grant;
          action.status = ResMiss;
        end else begin
          action.status = filter_full;
        end
      end

      PopWriteback: begin
        if (lookup.err_no_slot) action.status = ResErrSlot;
        else if (lookup.err_map) action.status = ResErrMap;
        else if (lookup.llc_unowned || lookup.sf_unowned) action.status = ResErrOwner;
        else if (lookup.sf_marked && !lookup.sf_hit) action.status = ResErrPoison;
        else if (lookup.llc_closed || lookup.sf_closed) action.status = ResClosed;
        else if (!(lookup.sf_hit && lookup.sf_hit_excl && listed == me)) action.status = ResStale;
        else if (!lookup.llc_hit && (lookup.domain_closed || lookup.llc_marked))
          action.status = ResMiss;
        else action = write_llc(action, lookup, 1'b1);
        if (action.status inside {ResDone, ResMiss}) begin
          action = write_filter(action, lookup, 1'b0, others);
        end
      end

      PopSnoopData: begin
        if (lookup.llc_closed || lookup.sf_closed) action.status = ResClosed;
        else if (lookup.sf_marked && !lookup.sf_hit) begin
          if (pass.req == ReqRdShared) action = write_llc(action, lookup, 1'b1);
        end else if (!filter_room) action.status = filter_full;
        else if (pass.req == ReqRdShared) begin
          action       = write_llc(action, lookup, 1'b1);
          action       = write_filter(action, lookup, 1'b0, listed | me);
          action.grant = MesiS;
        end else begin
          action       = write_filter(action, lookup, 1'b1, me);
          action.grant = MesiM;
        end
      end

      PopSfUpdate: begin
        if (lookup.sf_closed) action.status = ResClosed;
        else if (lookup.sf_marked && !lookup.sf_hit) action.status = ResDone;
        else if (!filter_room) action.status = filter_full;
        else if (pass.flags[PopFlagExclusive]) action = write_filter(action, lookup, 1'b1, me);
        else action = write_filter(action, lookup, 1'b0, listed | me);
      end

      PopFill: begin
        if (partition_error || lookup.llc_closed || lookup.domain_closed || lookup.llc_hit ||
            pass.flags[PopFlagPoison])
          action.status = ResStale;
        else action = write_llc(action, lookup, 1'b0);
      end

      default: action.status = ResDone;
    endcase

    // A flagged first pass is turned back before anything else
    if (pass.first && pass.recheck) begin
      action = '0;
      action.status = ResRecheck;
    end
    return action;
  endfunction

  // Lookup of the model, as the pipeline forms it at P4
  function automatic pipe_lookup_t model_lookup(pipe_op_t pass);
    pipe_lookup_t lookup;
    int           index;
    index = line_index(pass.addr);
    lookup = '0;
    lookup.err_no_slot = (int'(pass.domain) >= Domains) || nonresident[int'(pass.domain)%Domains];
    lookup.domain_closed = closing[int'(pass.domain)%Domains];
    lookup.llc_closed = closed[index];
    lookup.sf_closed = closed[index];
    lookup.llc_hit = llc_valid[index];
    lookup.llc_hit_dirty = llc_dirty[index];
    lookup.llc_victim_ok = 1'b1;
    lookup.llc_victim_valid = llc_pressure;
    lookup.llc_victim_dirty = llc_pressure;
    lookup.llc_victim_addr = line_addr(62);
    lookup.sf_hit = sf_valid[index];
    lookup.sf_hit_excl = sf_excl[index];
    lookup.sf_hit_sharers = sf_sharers[index];
    lookup.sf_victim_ok = !sf_no_way;
    lookup.sf_victim_valid = sf_pressure;
    lookup.sf_victim_addr = line_addr(63);
    lookup.sf_victim_sharers = sf_pressure ? sharers_t'(1) : '0;
    lookup.binv_avail = binv_avail;
    return lookup;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline stand-in
  // ---------------------------------------------------------------------------

  logic [2:0] frame;
  pipe_op_t stage_1;
  pipe_op_t stage_2;
  pipe_op_t stage_3;
  pipe_op_t stage_4;

  bit hold_issue;
  bit credit_open;
  bit credit_shut;
  int issue_from;

  assign op_ready = rst_n && (frame != 3'd7) && !hold_issue && (cycle >= issue_from);

  // Withhold data-out credits and stall the outbound links now and then
  always @(posedge clk) begin
    can_book     <= !credit_shut && (credit_open || ($urandom_range(0, 3) != 0));
    snp_ready    <= ($urandom_range(0, 3) != 0);
    fwd_ready    <= ($urandom_range(0, 3) != 0);
    rd_req_ready <= ($urandom_range(0, 3) != 0);
    wr_ready     <= ($urandom_range(0, 3) != 0);
  end
  assign lbuf_rd_en = stage_4.valid && (stage_4.data_src == DataSrcTracker);
  assign lbuf_rd_id = stage_4.id;

  // Independent decode of the same lookup, compared with the reference at P5
  pipe_action_t decoded;

  rl_pipe_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .op_i    (result.op),
      .lookup_i(result.lookup),
      .action_o(decoded)
  );

  typedef struct {
    int       due;
    core_id_t core;
    txn_id_t  txn;
    mesi_e    state;
    home_id_t home_id;
    line_t    data;
  } delivery_t;

  delivery_t dout_queue[$];

  // Queued writes finish a fixed time after their pass
  localparam int unsigned WriteQueueDelay = 40;

  typedef struct {
    int       due;
    home_id_t id;
  } queued_write_t;

  queued_write_t wq_queue     [$];
  int            last_wq_done;

  always @(posedge clk) begin
    if (rst_n && wq_queue.size() != 0 && wq_queue[0].due <= cycle) begin
      wq_done_valid <= 1'b1;
      wq_done_id    <= wq_queue[0].id;
      last_wq_done = cycle;
      void'(wq_queue.pop_front());
    end else begin
      wq_done_valid <= 1'b0;
    end
  end

  int decode_compares;

  task automatic compare_decode();
    pipe_action_t expected;
    expected = result.action;
    decode_compares++;
    // A replay carries no grant, so its grant field is not compared
    if (decoded.status != expected.status ||
        (decoded.grant != expected.grant &&
         !(expected.status inside {ResClosed, ResNoWay, ResNoBuffer, ResRecheck})) ||
        decoded.data_read_core != expected.data_read_core || decoded.sf_we != expected.sf_we ||
        (expected.sf_we && (decoded.sf_new_valid != expected.sf_new_valid ||
                            decoded.sf_new_excl != expected.sf_new_excl ||
                            decoded.sf_new_sharers != expected.sf_new_sharers)) ||
        decoded.llc_tag_we != expected.llc_tag_we || decoded.data_write != expected.data_write ||
        (expected.llc_tag_we && decoded.llc_new_dirty != expected.llc_new_dirty)) begin
      errors++;
      $display("Error: decode differs from the reference for kind %s: status %s/%s grant %s/%s",
               result.op.kind.name(), decoded.status.name(), expected.status.name(),
               decoded.grant.name(), expected.grant.name());
    end
  endtask

  // Issue order with both backlogs, from the arbiter rule
  bit read_last_cycle;
  bit backlog_check;
  bit backlog_one_domain;
  int backlog_cycle;
  int backlog_passes;
  int backlog_reads;
  int backlog_writebacks;
  int backlog_mismatches;
  string backlog_order;

  always @(posedge clk) begin
    if (rst_n && backlog_check && backlog_cycle < 16 && (backlog_cycle >= 0 || frame == 3'd0)) begin
      bit issued;
      bit read;
      bit expect_read;

      // Expect a write-back in the cycle after a read, and a read in any other cycle
      issued = op_valid && op_ready;
      read = op.kind inside {PopRead, PopUpgrade};
      expect_read = !read_last_cycle;
      if (backlog_cycle < 0) backlog_cycle = 0;
      if (frame == 3'd7) begin
        if (issued) begin
          backlog_mismatches++;
          $display("Error: pass issued in the migration slot at cycle %0d", cycle);
        end
      end else if (backlog_one_domain && frame[0]) begin
        if (issued) begin
          backlog_mismatches++;
          $display("Error: pass issued at cycle %0d (slot %0d) right after its domain's pass",
                   cycle, frame);
        end
      end else if (!issued) begin
        backlog_mismatches++;
        $display("Error: no pass issued at cycle %0d (slot %0d) with both backlogs", cycle, frame);
      end else if (read != expect_read || !(op.kind inside {PopRead, PopUpgrade, PopWriteback})) begin
        backlog_mismatches++;
        $display("Error: %s issued at cycle %0d (slot %0d), expected a %s", op.kind.name(), cycle,
                 frame, expect_read ? "read" : "write-back");
      end
      backlog_order = {backlog_order, !issued ? "-" : read ? "R" : "W"};
      if (issued) begin
        backlog_passes++;
        if (read) backlog_reads++;
        if (op.kind == PopWriteback) backlog_writebacks++;
        check(op.books_data == read, $sformatf(
              "%s issued with books_data %0d", op.kind.name(), op.books_data));
      end
      backlog_cycle++;
    end
    if (rst_n) begin
      read_last_cycle = op_valid && op_ready && op.kind inside {PopRead, PopUpgrade};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      frame        <= '0;
      stage_1      <= '0;
      stage_2      <= '0;
      stage_3      <= '0;
      stage_4      <= '0;
      result_valid <= 1'b0;
      result       <= '0;
    end else begin
      int index;
      pipe_lookup_t lookup;

      frame <= frame + 1'b1;

      // Carry out the pass at P5 first, so that the P4 lookup sees its writes
      if (result_valid) begin
        compare_decode();
        index = line_index(result.op.addr);
        if (result.action.data_read_core) begin
          dout_queue.push_back('{cycle + 3, result.op.core, result.op.txn, result.action.grant,
                               result.op.id, llc_data[index]});
        end
        if (result.action.sf_we) begin
          sf_valid[index]   = result.action.sf_new_valid;
          sf_excl[index]    = result.action.sf_new_excl;
          sf_sharers[index] = result.action.sf_new_sharers;
        end
        if (result.action.llc_tag_we) begin
          llc_valid[index] = result.action.llc_new_valid;
          llc_dirty[index] = result.action.llc_new_dirty;
        end
        if (result.action.data_write) begin
          llc_data[index] = lbuf_rd_data;
          if (result.action.data_read_core || result.action.victim_wb) begin
            wq_queue.push_back('{cycle + WriteQueueDelay, result.op.id});
          end
        end
      end

      // Look up at P4. A back-invalidation pass answers to its buffer, not to the home.
      if (stage_4.valid && stage_4.kind != PopBinvData) begin
        lookup = model_lookup(stage_4);
        result_valid <= 1'b1;
        result.op <= stage_4;
        result.lookup <= lookup;
        result.action <= reference_action(stage_4, lookup);
      end else begin
        result_valid <= 1'b0;
        result <= '0;
      end

      stage_4 <= stage_3;
      stage_3 <= stage_2;
      stage_2 <= stage_1;
      if (op_valid && op_ready) begin
        stage_1 <= op;
        issues_of_kind[op.kind]++;
        requester_of[op.id] = op.core;
        if (op.first && txn_issue[op.core][op.txn] < 0) begin
          txn_issue[op.core][op.txn] = cycle;
        end
      end else begin
        stage_1 <= '0;
      end
    end
  end

  // Results of the home's passes, in order
  typedef struct {
    int          cycle;
    pipe_op_t    op;
    res_status_e status;
  } seen_result_t;

  seen_result_t seen_results[$];

  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      seen_results.push_back('{cycle, result.op, result.action.status});
    end
  end

  // ---------------------------------------------------------------------------
  // Back-invalidation buffer stand-in
  // ---------------------------------------------------------------------------

  logic       binv_busy[BinvSlots];
  line_addr_t binv_line[BinvSlots];

  // Up to two migration pushes of a line in set cycles, which the check counts in their cycle
  int         mig_push_at;
  int         mig_push_again;
  line_addr_t mig_push_line;
  int         line_queries;

  assign mig_push_valid = (cycle == mig_push_at) || (cycle == mig_push_again);
  assign mig_push_addr  = mig_push_line;

  // Keep the pushed entry in slot 2 until the test frees it
  always @(posedge clk) begin
    if (rst_n && mig_push_valid) begin
      binv_busy[2] = 1'b1;
      binv_line[2] = mig_push_addr;
    end
  end

  always @(posedge clk) begin
    if (rst_n && binv_query_addr == mig_push_line && binv_query_hit) begin
      line_queries++;
    end
  end

  // Offer each queued pass from its due cycle, and none in the cycle after a pass is taken,
  // because the buffer reloads its output for a cycle after each pass
  typedef struct {
    int       due;
    pipe_op_t op;
  } binv_pass_t;

  binv_pass_t binv_passes[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      binv_op_valid <= 1'b0;
      binv_op       <= '0;
    end else if (binv_op_valid && binv_op_ready) begin
      void'(binv_passes.pop_front());
      binv_op_valid <= 1'b0;
      binv_op       <= '0;
    end else if (binv_passes.size() != 0 && binv_passes[0].due <= cycle + 1) begin
      binv_op_valid <= 1'b1;
      binv_op       <= binv_passes[0].op;
    end else begin
      binv_op_valid <= 1'b0;
    end
  end

  always_comb begin
    binv_query_hit = mig_push_valid && (mig_push_addr == binv_query_addr);
    for (int slot = 0; slot < BinvSlots; slot++) begin
      if (binv_busy[slot] && binv_line[slot] == binv_query_addr) begin
        binv_query_hit = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Back-invalidation buffer of the push cases
  // ---------------------------------------------------------------------------

  typedef struct {
    int         cycle;
    home_id_t   home_id;
    core_id_t   core;
    line_addr_t addr;
  } backinv_t;

  typedef struct {
    int       cycle;
    pipe_op_t op;
  } issued_pass_t;

  typedef struct {
    int         cycle;
    line_addr_t addr;
    bit         hit;
  } line_check_t;

  core_id_t     binv_target;
  logic         buffer_reserve_free;
  logic         buffer_op_valid;
  backinv_t     backinv_offered    [$];
  backinv_t     backinv_answered   [$];
  issued_pass_t issued_log         [$];
  line_check_t  check_log          [$];
  int           tracker_last_active[Cfg.NumTrackers];

  if (PushOnly || PushTwice) begin : gen_buffer
    binv_push_t                    push_entry;
    logic                          snp_valid_out;
    logic                          snp_ready_in;
    mesh_snp_t                     snp_out;
    logic       [MaxBinvWidth-1:0] push_id_unused;
    logic                          avail_unused;
    logic                          rsp_ready_unused;
    pipe_op_t                      op_unused;
    line_t                         lbuf_unused;
    logic                          wr_valid_unused;
    mem_wr_req_t                   wr_unused;
    bit                            offer_logged;

    // Push the line for the listed core, as a migration displaces its filter entry
    assign push_entry = '{
            addr: mig_push_addr,
            domain: domain_id_t'(1),
            sharers: sharers_t'(1) << binv_target,
            reserve: 1'b1
        };

    rl_binv_buf #(
        .Cfg(Cfg)
    ) u_binv_buf (
        .clk_i               (clk),
        .rst_ni              (rst_n),
        .push_valid_i        (1'b0),
        .push_i              ('0),
        .push_id_o           (push_id_unused),
        .binv_avail_o        (avail_unused),
        .mig_push_valid_i    (mig_push_valid),
        .mig_push_i          (push_entry),
        .reserve_free_o      (buffer_reserve_free),
        .snp_valid_o         (snp_valid_out),
        .snp_ready_i         (snp_ready_in),
        .snp_o               (snp_out),
        .rsp_valid_i         (rsp_valid && rsp.home_id[HomeIdBinvBit]),
        .rsp_ready_o         (rsp_ready_unused),
        .rsp_i               (rsp),
        .din_valid_i         (1'b0),
        .din_i               (din),
        .op_valid_o          (buffer_op_valid),
        .op_ready_i          (1'b0),
        .op_o                (op_unused),
        .lbuf_rd_en_i        (1'b0),
        .lbuf_rd_id_i        ('0),
        .lbuf_rd_data_o      (lbuf_unused),
        .result_valid_i      (1'b0),
        .result_i            (result),
        .commit_i            (commit),
        .wr_valid_o          (wr_valid_unused),
        .wr_ready_i          (1'b1),
        .wr_o                (wr_unused),
        .query_addr_i        (binv_query_addr),
        .query_hit_o         (home_query_hit),
        .freed_o             (home_freed),
        .tracker_query_addr_o(home_line_addr),
        .tracker_query_hit_i (binv_line_busy)
    );

    // Answer each BACK_INV from a clean copy and log its offer and its answer
    always @(posedge clk) begin
      snp_ready_in <= $urandom_range(0, 3) != 0;
      if (!rst_n) begin
        offer_logged = 1'b0;
      end else begin
        if (snp_valid_out && !offer_logged) begin
          backinv_offered.push_back('{cycle, snp_out.home_id, snp_out.core, snp_out.addr});
          offer_logged = 1'b1;
        end
        if (snp_valid_out && snp_ready_in) begin
          check(snp_out.op == SnpBackInv && !core_wb[snp_out.core][line_index(snp_out.addr)] &&
                core_state[snp_out.core][line_index(snp_out.addr)] != MesiM, $sformatf(
                "BACK_INV of line %0d to core %0d, which would answer with data", line_index(
                snp_out.addr), snp_out.core));
          core_state[snp_out.core][line_index(snp_out.addr)] = MesiI;
          answer(snp_out.core, snp_out.home_id, RspNoCopy, 1'b0);
          offer_logged = 1'b0;
        end
        if (rsp_valid && rsp.home_id[HomeIdBinvBit]) begin
          backinv_answered.push_back('{cycle, rsp.home_id, rsp.core, '0});
        end
      end
    end

    // Log the passes, the order checks and the trackers' activity
    always @(posedge clk) begin
      if (rst_n) begin
        if (op_valid && op_ready) issued_log.push_back('{cycle, op});
        if (binv_query_addr != '0) check_log.push_back('{cycle, binv_query_addr, home_query_hit});
        for (int t = 0; t < Cfg.NumTrackers; t++) begin
          if (tracker_active[t]) tracker_last_active[t] = cycle;
        end
        check(!buffer_op_valid, "back-invalidation buffer offers a dirty-data pass");
      end
    end
  end else begin : gen_stand_in
    assign home_query_hit = binv_query_hit;
    assign home_freed = binv_freed;
    assign home_line_addr = line_probe;
    assign buffer_reserve_free = 1'b1;
    assign buffer_op_valid = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Cores, memory and mesh links
  // ---------------------------------------------------------------------------

  typedef struct {
    int           due;
    mesh_cmp_in_t flit;
  } response_t;

  typedef struct {
    int           due;
    mesh_dat_in_t flit;
  } beat_in_t;

  typedef struct {
    int           due;
    mem_rd_beat_t flit;
  } memory_beat_t;

  response_t    rsp_queue   [$];
  beat_in_t     din_queue   [$];
  memory_beat_t memory_queue[$];

  task automatic send_line(input core_id_t core, input home_id_t home_id, input line_t data);
    din_queue.push_back('{cycle + 3,
                        '{home_id: home_id, core: core, beat: 1'b0, data: data[255:0]}});
    din_queue.push_back('{cycle + 3,
                        '{home_id: home_id, core: core, beat: 1'b1, data: data[511:256]}});
  endtask

  task automatic answer(input core_id_t core, input home_id_t home_id, input rsp_op_e answer_op,
                        input bit keep);
    rsp_queue.push_back('{cycle + 2,
                        '{op: answer_op, core: core, home_id: home_id, keep_shared: keep}});
  endtask

  // Data grant to a core, from the pipeline or forwarded
  task automatic deliver(input core_id_t core, input txn_id_t txn, input mesi_e state,
                         input home_id_t home_id, input line_t data, input line_addr_t addr);
    int index;
    index = line_index(addr);
    check(data == golden[index], $sformatf(
          "core %0d txn %0d line %0d data differs from the latest value", core, txn, index));
    core_state[core][index] = state;
    core_data[core][index]  = data;
    txn_data[core][txn]     = 1'b1;
    txn_state[core][txn]    = state;
    txn_home[core][txn]     = home_id;
    txn_done[core][txn]     = 1'b1;
    if (hold_ack[core]) begin
      txn_ack_owed[core][txn] = 1'b1;
    end else begin
      answer(core, home_id, RspCompAck, 1'b0);
      txn_ack[core][txn] = cycle;
    end
  endtask

  // Requests in flight, to find the line of a data grant
  line_addr_t txn_addr[Cores][256];

  // Completion link of the mesh port: a queue of two flits, each sent with a credit. The mesh
  // stop can hold the credits back (cmp_hold).
  localparam int unsigned CmpLinkDepth = 2;

  mesh_cmp_out_t cmp_link [$];
  bit            cmp_hold;
  bit            links_steady;
  int            txn_sent [Cores] [256];

  // Act on a completion as it leaves on the link
  task automatic complete(input mesh_cmp_out_t flit);
    int index;
    index = line_index(txn_addr[flit.core][flit.txn]);
    cmp_sent <= 1'b1;
    cmp_sent_id <= flit.home_id;
    txn_sent[flit.core][flit.txn] = cycle;
    unique case (flit.op)
      CmpGrant: begin
        check(flit.state == MesiM, "dataless grant without state M");
        core_state[flit.core][index]   = MesiM;
        txn_state[flit.core][flit.txn] = MesiM;
        txn_done[flit.core][flit.txn]  = 1'b1;
        if (hold_ack[flit.core]) begin
          txn_ack_owed[flit.core][flit.txn] = 1'b1;
          txn_home[flit.core][flit.txn] = flit.home_id;
        end else begin
          answer(flit.core, flit.home_id, RspCompAck, 1'b0);
          txn_ack[flit.core][flit.txn] = cycle;
        end
      end
      CmpWbPull: begin
        txn_pulled[flit.core][flit.txn] = 1'b1;
        send_line(flit.core, flit.home_id, core_wb_data[flit.core][index]);
      end
      CmpWbDone: begin
        core_wb[flit.core][index] = 1'b0;
        core_wb_snooped[flit.core][index] = 1'b0;
        txn_done[flit.core][flit.txn] = 1'b1;
      end
      default: begin
        core_wb[flit.core][index] = 1'b0;
        txn_error[flit.core][flit.txn] = 1'b1;
        txn_done[flit.core][flit.txn] = 1'b1;
      end
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid     <= 1'b0;
      din_valid     <= 1'b0;
      rd_beat_valid <= 1'b0;
      rsp           <= '0;
      din           <= '0;
      rd_beat       <= '0;
      cmp_ready     <= 1'b0;
      cmp_sent      <= 1'b0;
      cmp_sent_id   <= '0;
      cmp_link.delete();
    end else begin
      int index;

      // Credits come back as queue entries free
      if (req_free) begin
        credits = credits + 1;
      end

      // Snoops: answer from the core's state at the time
      if (snp_valid && snp_ready) begin
        index = line_index(snp.addr);
        snoops_to[snp.core]++;
        check(snp.core != requester_of[snp.home_id], $sformatf(
              "snoop of line %0d sent to its own requester %0d", index, snp.core));
        if (core_wb[snp.core][index] && !core_wb_snooped[snp.core][index]) begin
          core_wb_snooped[snp.core][index] = 1'b1;
          answer(snp.core, snp.home_id, RspData, 1'b0);
          send_line(snp.core, snp.home_id, core_wb_data[snp.core][index]);
        end else if (core_state[snp.core][index] == MesiM) begin
          answer(snp.core, snp.home_id, RspData, snp.op == SnpShared);
          send_line(snp.core, snp.home_id, core_data[snp.core][index]);
          core_state[snp.core][index] = (snp.op == SnpShared) ? MesiS : MesiI;
        end else if (core_state[snp.core][index] != MesiI && snp.op == SnpShared) begin
          answer(snp.core, snp.home_id, RspShared, 1'b0);
          core_state[snp.core][index] = MesiS;
        end else begin
          answer(snp.core, snp.home_id, RspNoCopy, 1'b0);
          core_state[snp.core][index] = MesiI;
        end
      end

      // Send the head of the completion link before taking the home's flit, so that a flit waits
      // in the queue for a cycle at least, as in the mesh port
      cmp_sent <= 1'b0;
      if (cmp_link.size() != 0 && !cmp_hold && (links_steady || $urandom_range(0, 3) != 0)) begin
        complete(cmp_link.pop_front());
      end
      if (cmp_valid && cmp_ready) begin
        cmp_link.push_back(cmp);
      end
      cmp_ready <= (cmp_link.size() < CmpLinkDepth) && (links_steady || $urandom_range(0, 3) != 0);

      // Forwarded lines and read hits
      if (fwd_valid && fwd_ready) begin
        txn_poison[fwd.core][fwd.txn] = fwd.poison;
        deliver(fwd.core, fwd.txn, fwd.state, fwd.home_id, fwd.data, txn_addr[fwd.core][fwd.txn]);
      end
      if (dout_queue.size() != 0 && dout_queue[0].due <= cycle) begin
        deliver(dout_queue[0].core, dout_queue[0].txn, dout_queue[0].state, dout_queue[0].home_id,
                dout_queue[0].data, txn_addr[dout_queue[0].core][dout_queue[0].txn]);
        void'(dout_queue.pop_front());
      end

      // Memory
      if (rd_req_valid && rd_req_ready) begin
        index = line_index(rd_req.addr);
        memory_reads[index]++;
        memory_queue.push_back('{cycle + MemoryLatency,
                               '{
                                   tracker: rd_req.tracker,
                                   beat: 1'b0,
                                   error: read_error[index],
                                   data: memory[index][255:0]
                               }
                               });
        memory_queue.push_back('{cycle + MemoryLatency + 1,
                               '{
                                   tracker: rd_req.tracker,
                                   beat: 1'b1,
                                   error: read_error[index],
                                   data: memory[index][511:256]
                               }
                               });
      end
      if (wr_valid && wr_ready) begin
        memory[line_index(wr.addr)] = wr.data;
      end

      // Drive one flit a cycle on each inbound link, holding a response until it is taken
      if (rsp_valid && !rsp_ready) begin
        rsp_valid <= 1'b1;
      end else if (rsp_queue.size() != 0 && rsp_queue[0].due <= cycle) begin
        rsp_valid <= 1'b1;
        rsp       <= rsp_queue[0].flit;
        void'(rsp_queue.pop_front());
      end else begin
        rsp_valid <= 1'b0;
      end
      if (din_queue.size() != 0 && din_queue[0].due <= cycle) begin
        din_valid <= 1'b1;
        din       <= din_queue[0].flit;
        void'(din_queue.pop_front());
      end else begin
        din_valid <= 1'b0;
      end
      if (memory_queue.size() != 0 && memory_queue[0].due <= cycle) begin
        rd_beat_valid <= 1'b1;
        rd_beat       <= memory_queue[0].flit;
        void'(memory_queue.pop_front());
      end else begin
        rd_beat_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------

  txn_id_t next_txn[Cores];

  mesh_req_t request_queue[$];

  // Send queued requests, one a cycle while a credit is held
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req       <= '0;
    end else if (request_queue.size() != 0 && credits > 0) begin
      credits = credits - 1;
      req_valid <= 1'b1;
      req       <= request_queue.pop_front();
    end else begin
      req_valid <= 1'b0;
    end
  end

  task automatic send_request(input int core, input req_op_e request_op, input int index,
                              input int domain, output txn_id_t txn);
    txn = next_txn[core];
    next_txn[core]++;
    txn_done[core][txn] = 1'b0;
    txn_error[core][txn] = 1'b0;
    txn_data[core][txn] = 1'b0;
    txn_issue[core][txn] = -1;
    txn_ack[core][txn] = -1;
    txn_pulled[core][txn] = 1'b0;
    txn_addr[core][txn] = line_addr(index);
    request_queue.push_back('{op: request_op, addr: line_addr(index),
                            domain: domain_id_t'(domain), core: core_id_t'(core), txn: txn});
    @(posedge clk);
  endtask

  task automatic wait_done(input int core, input txn_id_t txn, input string name);
    int start;
    start = cycle;
    while (!txn_done[core][txn] && cycle - start < 2000) @(posedge clk);
    check(txn_done[core][txn], $sformatf("%s: core %0d txn %0d did not complete", name, core, txn));
    // Let the CompAck reach the tracker
    repeat (8) @(posedge clk);
  endtask

  // Wait until a completion sits in the held completion link
  task automatic wait_held(input cmp_op_e op, input int core, input txn_id_t txn,
                           input string name);
    int start;
    bit found;
    start = cycle;
    found = 1'b0;
    while (!found && cycle - start < 2000) begin
      @(posedge clk);
      foreach (cmp_link[k]) begin
        if (cmp_link[k].op == op && cmp_link[k].core == core_id_t'(core) && cmp_link[k].txn == txn)
          found = 1'b1;
      end
    end
    check(found, $sformatf("%s: %s of core %0d txn %0d never reached the link", name, op.name(),
                           core, txn));
  endtask

  // Hold the completion link while the first request's last completion waits in it, and check
  // that a read of the same line neither issues nor is granted, and that the line stays busy for
  // back-invalidations, until that completion has left
  task automatic run_held_completion(input string name, input int first_core, input txn_id_t first,
                                     input int index, input int second_core, output txn_id_t second);
    line_probe = line_addr(index);
    send_request(second_core, ReqRdShared, index, 1, second);
    repeat (100) @(posedge clk);
    #1;
    check(binv_line_busy, $sformatf("%s: line free for back-invalidations before the completion left",
                                    name));
    check(txn_issue[second_core][second] < 0 && !txn_done[second_core][second], $sformatf(
          "%s: read of the line issued or granted before the completion left", name));
    cmp_hold = 1'b0;
    wait_done(first_core, first, name);
    wait_done(second_core, second, {name, " read"});
    $display("[%0d] %s: completion left at cycle %0d, read issued at cycle %0d", cycle, name,
             txn_sent[first_core][first], txn_issue[second_core][second]);
    check(txn_issue[second_core][second] > txn_sent[first_core][first], $sformatf(
          "%s: read issued at cycle %0d, completion left at cycle %0d", name,
          txn_issue[second_core][second], txn_sent[first_core][first]));
    check(txn_state[second_core][second] == MesiE, $sformatf("%s: read grant is not E", name));
  endtask

  // Start a request whose first pass snoops the other sharer, then remove the line's filter entry
  // as a migration window displaces it. The later pass finds no way, or no free entry for its
  // victim, and sleeps. The line must stay busy for back-invalidations from the snoop until the
  // request is granted, and the request must finish once room is freed.
  task automatic run_later_sleep(input string name, input int core, input req_op_e request_op,
                                 input int index, input bit no_way);
    txn_id_t txn;
    int      other;
    int      snooped;
    int      free_cycles;
    int      passes;

    other = (core + 1) % Cores;
    sf_valid[index] = 1'b1;
    sf_excl[index] = 1'b0;
    sf_sharers[index] = (sharers_t'(1) << core) | (sharers_t'(1) << other);
    core_state[core][index] = MesiS;
    core_state[other][index] = MesiS;
    llc_valid[index] = 1'b0;
    line_probe = line_addr(index);
    snooped = snoops_to[other];
    send_request(core, request_op, index, 1, txn);
    while (snoops_to[other] == snooped && cycle < WatchdogCycles) @(posedge clk);
    check(snoops_to[other] == snooped + 1, $sformatf("%s: other sharer not snooped", name));

    // Remove the entry and leave no room for it
    sf_valid[index] = 1'b0;
    sf_sharers[index] = '0;
    if (no_way) begin
      sf_no_way = 1'b1;
    end else begin
      sf_pressure = 1'b1;
      binv_avail  = 1'b0;
    end

    // Count the cycles in which the line is free while the request sleeps
    free_cycles = 0;
    repeat (40) begin
      @(posedge clk);
      #1;
      if (!binv_line_busy) free_cycles++;
    end
    passes = issues_of_kind[request_op == ReqUpgrade ? PopUpgrade : PopRead];
    repeat (40) begin
      @(posedge clk);
      #1;
      if (!binv_line_busy) free_cycles++;
    end
    check(!txn_done[core][txn], $sformatf("%s: request finished without a filter way", name));
    check(issues_of_kind[request_op == ReqUpgrade ? PopUpgrade : PopRead] == passes,
          $sformatf("%s: later pass polled while asleep", name));

    // Free room and wake the tracker
    sf_no_way   = 1'b0;
    sf_pressure = 1'b0;
    binv_avail  = 1'b1;
    @(posedge clk);
    binv_freed <= 1'b1;
    @(posedge clk);
    binv_freed <= 1'b0;
    while (!txn_done[core][txn] && cycle < WatchdogCycles) begin
      @(posedge clk);
      #1;
      if (!binv_line_busy) free_cycles++;
    end
    $display("[%0d] %s: granted %s, line free for %0d cycles while started", cycle, name,
             txn_state[core][txn].name(), free_cycles);
    check(free_cycles == 0, $sformatf("%s: line free for back-invalidations for %0d cycles", name,
                                      free_cycles));
    wait_done(core, txn, name);
    check(txn_data[core][txn] && txn_state[core][txn] == MesiM, $sformatf(
          "%s: no data with grant M", name));
    expect_filter(index, 1, 1, sharers_t'(1) << core, name);
  endtask

  // Push a migration entry of the line after the order check, with the first pass held at the
  // issue port until a set grant cycle. The push comes push_after_check cycles after the check
  // when that is zero or more, else push_before_grant cycles before the grant.
  task automatic run_recheck(input string name, input int core, input req_op_e request_op,
                             input int index, input int push_after_check,
                             input int push_before_grant, input bit turned_back);
    txn_id_t txn;
    int      checked;
    int      grant_at;
    int      first_result;
    int      passes;
    int      queries;
    int      free_cycles;
    int      freed_at;
    bit      found;

    if (request_op == ReqWriteback) begin
      hold_modified(core, index, 32'h5E00_0000);
    end else begin
      llc_valid[index] = 1'b1;
      llc_data[index]  = golden[index];
    end
    line_probe = line_addr(index);
    mig_push_line = line_addr(index);
    credit_open = 1'b1;
    issue_from = 32'h7fff_ffff;
    first_result = seen_results.size();
    send_request(core, request_op, index, 1, txn);

    // Find the check's answer
    @(negedge clk);
    while (binv_query_addr != line_addr(index) && cycle < WatchdogCycles) @(negedge clk);
    checked = cycle;
    queries = line_queries;
    check(!binv_query_hit, $sformatf("%s: check found an entry", name));
    if (push_after_check >= 0) begin
      mig_push_at = checked + push_after_check;
    end

    // Let a write-back's beats arrive
    if (request_op == ReqWriteback) begin
      while (!txn_pulled[core][txn] && cycle < WatchdogCycles) @(negedge clk);
      while (din_queue.size() != 0) @(negedge clk);
    end
    repeat (4) @(negedge clk);

    // Open the issue port outside the migration slot
    grant_at = cycle + 4 + (push_after_check < 0 ? push_before_grant : 0);
    while (3'(int'(frame) + grant_at - cycle) == 3'd7) grant_at++;
    if (push_after_check < 0) begin
      mig_push_at = grant_at - push_before_grant;
    end
    issue_from = grant_at;
    while (cycle <= grant_at) @(negedge clk);
    check(txn_issue[core][txn] == grant_at, $sformatf(
          "%s: first pass granted in cycle %0d, expected %0d", name, txn_issue[core][txn],
          grant_at));

    // Take the first pass's result
    repeat (8) @(negedge clk);
    found = 1'b0;
    for (int k = first_result; k < seen_results.size(); k++) begin
      if (!found && seen_results[k].op.core == core_id_t'(core) && seen_results[k].op.txn == txn)
      begin
        found = 1'b1;
        check(seen_results[k].op.recheck == turned_back, $sformatf(
              "%s: first pass flagged %0d, expected %0d", name, seen_results[k].op.recheck,
              turned_back));
        check((seen_results[k].status == ResRecheck) == turned_back, $sformatf(
              "%s: first pass returned %s", name, seen_results[k].status.name()));
      end
    end
    check(found, $sformatf("%s: no result of the first pass", name));

    if (turned_back) begin
      // Expect a second check that waits behind the entry with the line free
      free_cycles = 0;
      repeat (60) begin
        @(negedge clk);
        if (!binv_line_busy) free_cycles++;
      end
      check(!txn_done[core][txn], $sformatf("%s: completed while the entry was busy", name));
      passes = 0;
      for (int k = first_result; k < seen_results.size(); k++) begin
        if (seen_results[k].op.core == core_id_t'(core) && seen_results[k].op.txn == txn) passes++;
      end
      check(passes == 1, $sformatf("%s: %0d passes while the entry was busy", name, passes));
      check(probe_held && free_cycles == 60, $sformatf(
            "%s: line held for %0d cycles behind the entry", name, 60 - free_cycles));
      check(line_queries > queries, $sformatf("%s: no second check found the entry", name));

      // Free the entry and expect the request to finish after it
      binv_busy[2] = 1'b0;
      binv_freed <= 1'b1;
      @(posedge clk);
      binv_freed <= 1'b0;
      freed_at = cycle;
      wait_done(core, txn, name);
      check(txn_sent[core][txn] > freed_at || txn_ack[core][txn] > freed_at, $sformatf(
            "%s: completed before the entry was free", name));
    end else begin
      // Expect the line held from the grant until the request is done
      free_cycles = 0;
      while (!txn_done[core][txn] && cycle < WatchdogCycles) begin
        if (!binv_line_busy) free_cycles++;
        @(negedge clk);
      end
      check(free_cycles == 0, $sformatf(
            "%s: line free for %0d cycles with the entry waiting", name, free_cycles));
      check(line_queries == queries, $sformatf("%s: checked again", name));
      wait_done(core, txn, name);
      binv_busy[2] = 1'b0;
      binv_freed <= 1'b1;
      @(posedge clk);
      binv_freed <= 1'b0;
    end
    $display("[%0d] %s: check in cycle %0d, push in cycle %0d, grant in cycle %0d, %s", cycle,
             name, checked, mig_push_at, grant_at, turned_back ? "turned back" : "not turned back");
    mig_push_at = -1;
    issue_from = 0;
    credit_open = 1'b0;
  endtask

  task automatic release_acks(input int core);
    hold_ack[core] = 1'b0;
    for (int txn = 0; txn < 256; txn++) begin
      if (txn_ack_owed[core][txn]) begin
        txn_ack_owed[core][txn] = 1'b0;
        answer(core_id_t'(core), txn_home[core][txn], RspCompAck, 1'b0);
        txn_ack[core][txn] = cycle;
      end
    end
  endtask

  // Core writes its M copy
  task automatic core_write(input int core, input int index, input logic [31:0] value);
    check(core_state[core][index] == MesiM, $sformatf(
          "core %0d writes line %0d without M", core, index));
    core_data[core][index] = {16{value}};
    golden[index] = {16{value}};
  endtask

  // Give a core the line in M with new data and its write-back pending
  task automatic hold_modified(input int owner, input int index, input logic [31:0] pattern);
    golden[index] = {16{pattern | 32'(index)}};
    sf_valid[index] = 1'b1;
    sf_excl[index] = 1'b1;
    sf_sharers[index] = sharers_t'(1) << owner;
    core_wb[owner][index] = 1'b1;
    core_wb_data[owner][index] = golden[index];
  endtask

  task automatic expect_filter(input int index, input bit valid, input bit excl,
                               input sharers_t sharers, input string name);
    check(sf_valid[index] == valid, $sformatf("%s: filter valid %0d", name, sf_valid[index]));
    if (valid) begin
      check(sf_excl[index] == excl, $sformatf("%s: filter exclusive %0d", name, sf_excl[index]));
      check(sf_sharers[index] == sharers, $sformatf(
            "%s: filter sharers %h, expected %h", name, sf_sharers[index], sharers));
    end
  endtask

  // Read and write-back backlogs, released in slot 0 and watched for 16 cycles. A read takes
  // every request slot whose cycle before issued no read, and a write-back of the other domain
  // takes the slot after it. One domain's passes take every other cycle, because no two passes
  // of one domain issue in adjacent cycles, so its reads take all of them.
  task automatic run_backlog(input bit one_domain);
    txn_id_t backlog_read      [BacklogDepth];
    txn_id_t backlog_writeback [BacklogDepth];
    int      issued_reads;
    int      issued_writebacks;
    int      count;
    int      expect_reads;
    int      expect_writebacks;

    expect_reads = 8;
    expect_writebacks = one_domain ? 0 : 6;
    if (one_domain) begin
      $display("[%0d] Read and write-back backlogs of one domain: 8 reads in 16 cycles", cycle);
    end else begin
      $display("[%0d] Read and write-back backlogs of two domains: 14 passes in 16 cycles, 8 reads",
               cycle);
    end
    reservation = '0;
    for (int k = 0; k < BacklogDepth; k++) begin
      int read_line;
      int writeback_line;
      int owner;

      // Give each read an LLC hit with no other holder, so that its one pass finishes it
      read_line = ReadBase + k;
      llc_valid[read_line] = 1'b1;
      llc_dirty[read_line] = 1'b0;
      llc_data[read_line] = golden[read_line];

      // Make each write-back come from the exclusive owner with new data
      writeback_line = WritebackBase + k;
      owner = k % Cores;
      hold_modified(owner, writeback_line, 32'hB0B0_0000);
    end

    // Hold the issue port until every write-back has been pulled
    hold_issue = 1'b1;
    credit_open = 1'b1;
    issued_reads = issues_of_kind[PopRead];
    issued_writebacks = issues_of_kind[PopWriteback];
    for (int k = 0; k < BacklogDepth; k++) begin
      send_request((k + 1) % Cores, ReqRdShared, ReadBase + k, 1, backlog_read[k]);
      send_request(k % Cores, ReqWriteback, WritebackBase + k, one_domain ? 1 : 2,
                   backlog_writeback[k]);
    end
    count = 0;
    while (count < BacklogDepth && cycle < WatchdogCycles) begin
      @(posedge clk);
      count = 0;
      for (int k = 0; k < BacklogDepth; k++) begin
        if (txn_pulled[k%Cores][backlog_writeback[k]]) count++;
      end
    end
    check(count == BacklogDepth, $sformatf("backlog: %0d write-backs pulled", count));
    while (din_queue.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    check(
        issues_of_kind[PopRead] == issued_reads && issues_of_kind[PopWriteback] == issued_writebacks,
        "backlog: pass issued while the port was held");

    // Release the port before slot 0 and watch one 16-cycle window
    backlog_cycle = -1;
    backlog_passes = 0;
    backlog_reads = 0;
    backlog_writebacks = 0;
    backlog_mismatches = 0;
    backlog_order = "";
    backlog_one_domain = one_domain;
    @(negedge clk);
    while (frame != 3'd7) @(negedge clk);
    hold_issue = 1'b0;
    backlog_check = 1'b1;
    while (backlog_cycle < 16) @(posedge clk);
    backlog_check = 1'b0;
    credit_open   = 1'b0;
    $display("[%0d] backlog window %s: %0d passes, %0d reads, %0d write-backs", cycle,
             backlog_order, backlog_passes, backlog_reads, backlog_writebacks);
    check(backlog_passes == expect_reads + expect_writebacks && backlog_reads == expect_reads
          && backlog_writebacks == expect_writebacks, $sformatf(
          "backlog: %0d passes (%0d reads, %0d write-backs) in 16 cycles, expected %0d and %0d",
          backlog_passes,
          backlog_reads,
          backlog_writebacks,
          expect_reads,
          expect_writebacks
          ));
    check(backlog_mismatches == 0, $sformatf(
          "backlog: %0d cycles differ from the arbiter rule", backlog_mismatches));

    // Check that every request of the backlog completed with the right data
    for (int k = 0; k < BacklogDepth; k++) begin
      wait_done((k + 1) % Cores, backlog_read[k], "backlog read");
      check(txn_state[(k+1)%Cores][backlog_read[k]] == MesiE, "backlog read: grant is not E");
      wait_done(k % Cores, backlog_writeback[k], "backlog writeback");
      check(!txn_error[k%Cores][backlog_writeback[k]], "backlog writeback: error completion");
      check(
          llc_valid[WritebackBase+k] && llc_dirty[WritebackBase+k] &&
            llc_data[WritebackBase+k] == golden[WritebackBase+k],
          "backlog writeback: data not in the LLC");
      expect_filter(WritebackBase + k, 0, 0, '0, "backlog writeback");
    end
  endtask

  // Wait bound of the issue arbiter: the other trackers' grants while a pass waits, at most one
  // of each tracker already waiting and UrgentAfter + 1 passes that came ready after it, and the
  // slots with its resources. Room is always high here, so the cycle term takes no room waits.
  localparam int unsigned BoundUrgentAfter = 47;
  localparam int unsigned BoundGrants = (Cfg.NumTrackers - 1) + (BoundUrgentAfter + 1);
  localparam int unsigned BoundSlots = 2 * (BoundGrants + 1) + 1;
  localparam int unsigned BoundTerm = (BoundSlots * 8 + 6) / 7 + 8;

  // Cycles from the turned-back pass at P5 to its tracker's next pass asking
  localparam int unsigned TurnWake = 2;

  typedef struct {
    int       cycle;
    bit       binv;
    home_id_t id;
    int       domain;
    bit       books;
    int       ready;
  } bound_grant_t;

  bit           bound_watch;
  int           bound_start;
  int           bound_ready     [256];
  int           bound_binv_ready;
  bit           bound_slot      [$];
  bit           bound_credits   [$];
  bound_grant_t bound_grants    [$];

  // Log every slot, the credits and every grant with the cycle from which its pass was ready. A
  // tracker pass is ready from the cycle that the case gives it or from the wake after its
  // turned-back pass. A back-invalidation pass is ready from its first valid cycle.
  always @(posedge clk) begin
    if (rst_n && bound_watch) begin
      if (bound_slot.size() == 0) bound_start = cycle;
      bound_slot.push_back(op_ready);
      bound_credits.push_back(can_book);
      if (binv_op_valid && bound_binv_ready < 0) bound_binv_ready = cycle;
      if (op_valid && op_ready) begin
        if (op.kind == PopBinvData) begin
          bound_grants.push_back('{cycle, 1'b1, op.id, int'(op.domain), 1'b0, bound_binv_ready});
          bound_binv_ready = -1;
        end else begin
          bound_grants.push_back('{cycle, 1'b0, op.id, int'(op.domain), op.books_data,
                                   bound_ready[op.id]});
          bound_ready[op.id] = -2;
        end
      end
      if (!binv_op_valid) bound_binv_ready = -1;
      if (result_valid && result.action.status == ResClosed) begin
        bound_ready[result.op.id] = cycle + TurnWake;
      end
    end
  end

  task automatic bound_begin(input int ready);
    bound_slot.delete();
    bound_credits.delete();
    bound_grants.delete();
    bound_binv_ready = -1;
    for (int id = 0; id < 256; id++) bound_ready[id] = ready;
    bound_watch = 1'b1;
  endtask

  // Count the wait of one tracker pass from its ready cycle up to its grant, or up to the end of
  // the log if it is still waiting. Grants and slots count where the pass has its resources. A
  // grant whose ready cycle equals that of the pass counts both as waiting before it and as
  // younger, and one with no ready cycle counts as younger.
  function automatic void bound_wait(input int ready, input int last, input home_id_t id,
                                     input bit books, output int others, output int younger,
                                     output int most_of_one, output int slots,
                                     output int cycles);
    int older[int];
    int g;
    others = 0;
    younger = 0;
    most_of_one = 0;
    slots = 0;
    if (ready < bound_start) ready = bound_start;
    cycles = last - ready;
    g = 0;
    while (g < bound_grants.size() && bound_grants[g].cycle < ready) g++;
    for (int c = ready; c < last; c++) begin
      int k;
      bit resourced;
      k = c - bound_start;
      resourced = bound_slot[k] && (!books || bound_credits[k]);
      if (resourced) slots++;
      while (g < bound_grants.size() && bound_grants[g].cycle < c) g++;
      if (g >= bound_grants.size() || bound_grants[g].cycle != c || !resourced) continue;
      if (!bound_grants[g].binv && bound_grants[g].id == id) continue;
      if (!bound_grants[g].binv) others++;
      if (bound_grants[g].ready < 0 || bound_grants[g].ready >= ready) younger++;
      if (!bound_grants[g].binv && bound_grants[g].ready >= 0 && bound_grants[g].ready <= ready)
      begin
        int u;
        u = int'(bound_grants[g].id);
        older[u] = older.exists(u) ? older[u] + 1 : 1;
        if (older[u] > most_of_one) most_of_one = older[u];
      end
    end
  endfunction

  // Check every tracker grant of the log and the given passes still waiting at the end, and give
  // the most grants of other trackers that one pass waited behind
  task automatic bound_check(input string label, input home_id_t waiting[$], output int most);
    int violations;
    int log_end;
    int longest;
    int most_slots;
    bound_watch = 1'b0;
    log_end = bound_start + bound_slot.size();
    violations = 0;
    most = 0;
    longest = 0;
    most_slots = 0;
    for (int index = 0; index <= bound_grants.size() + waiting.size(); index++) begin
      int others;
      int younger;
      int most_of_one;
      int slots;
      int cycles;
      int ready;
      int end_cycle;
      home_id_t id;
      bit books;
      string what;
      if (index < bound_grants.size()) begin
        if (bound_grants[index].binv) continue;
        ready = bound_grants[index].ready;
        end_cycle = bound_grants[index].cycle;
        id = bound_grants[index].id;
        books = bound_grants[index].books;
        what = $sformatf("tracker %0d granted at cycle %0d", id, end_cycle);
      end else if (index - bound_grants.size() < waiting.size()) begin
        id = waiting[index-bound_grants.size()];
        ready = bound_ready[id];
        if (ready < 0 || ready >= log_end) continue;
        end_cycle = log_end;
        books = 1'b0;
        what = $sformatf("tracker %0d still waiting at the end", id);
      end else begin
        continue;
      end
      bound_wait(ready, end_cycle, id, books, others, younger, most_of_one, slots, cycles);
      if (others > most) most = others;
      if (slots > most_slots) most_slots = slots;
      if (!books && cycles > longest) longest = cycles;
      if (others > BoundGrants || younger > BoundUrgentAfter + 1 || most_of_one > 1 ||
          slots > BoundSlots || (!books && cycles > BoundTerm)) begin
        violations++;
        if (violations <= 5) begin
          $display("Error: %s: %s after %0d grants of other trackers, %0d passes that came ready later, %0d grants of one waiting tracker, %0d slots and %0d cycles",
                   label, what, others, younger, most_of_one, slots, cycles);
        end
      end
    end
    $display("[%0d] %s: at most %0d grants of other trackers and %0d slots in one wait, the longest wait without booking %0d cycles (bounds %0d, %0d and %0d)",
             cycle, label, most, most_slots, longest, BoundGrants, BoundSlots, BoundTerm);
    check(violations == 0, $sformatf("%s: %0d waits beyond the bound", label, violations));
    check(most > 0, $sformatf("%s: no pass waited behind a grant of another tracker", label));
  endtask

  // Held pass of a domain whose other tracker keeps issuing
  localparam int unsigned TurnTrackers = 10;
  localparam int unsigned TurnCycles = 300;

  // Run one write-back each of domains 2 and 3 to completion, so that the case starts with
  // trackers 0 and 1 used once and idle again
  task automatic run_turn_prelude();
    int      lines  [2];
    txn_id_t txns   [2];

    $display("[%0d] Two write-backs run ahead of the case", cycle);
    lines = '{44, 45};
    for (int k = 0; k < 2; k++) begin
      hold_modified(k, lines[k], 32'hE0E0_0000);
      send_request(k, ReqWriteback, lines[k], 2 + k, txns[k]);
    end
    for (int k = 0; k < 2; k++) begin
      wait_done(k, txns[k], "prelude write-back");
      check(!txn_error[k][txns[k]] && llc_data[lines[k]] == golden[lines[k]],
            "prelude write-back: data not in the LLC");
    end
    repeat (20) @(posedge clk);
    check(tracker_active == '0, "prelude: a tracker still active");
  endtask

  // Two write-backs of domain 1 take adjacent trackers, and write-backs of domains 2 and 3 take
  // the next eight. Every line stays closed and the commit stays high, so each pass is turned back
  // and its tracker asks again. The first tracker of domain 1 issues again and again, which holds
  // the second for a cycle each time, as in the kept turn of design review row A6.
  task automatic run_turn_kept();
    int       lines     [TurnTrackers];
    int       domains   [TurnTrackers];
    int       owners    [TurnTrackers];
    txn_id_t  txns      [TurnTrackers];
    home_id_t ids       [TurnTrackers];
    bit       known     [TurnTrackers];
    int       grants    [TurnTrackers];
    home_id_t waiting   [$];
    int       count;
    int       most;
    int       held;

    $display("[%0d] A pass held by its own domain's other tracker", cycle);
    lines = '{33, 34, 35, 36, 37, 38, 39, 14, 61, 0};
    for (int k = 0; k < TurnTrackers; k++) begin
      domains[k] = k < 2 ? 1 : 2 + k % 2;
      owners[k] = k % Cores;
      hold_modified(owners[k], lines[k], 32'hD0D0_0000);
      closed[lines[k]] = 1'b1;
      known[k] = 1'b0;
      grants[k] = 0;
    end

    // Send the write-backs in round-robin order and let every one be pulled
    hold_issue = 1'b1;
    for (int k = 0; k < TurnTrackers; k++) begin
      send_request(owners[k], ReqWriteback, lines[k], domains[k], txns[k]);
    end
    count = 0;
    while (count < TurnTrackers && cycle < WatchdogCycles) begin
      @(posedge clk);
      count = 0;
      for (int k = 0; k < TurnTrackers; k++) begin
        if (txn_pulled[owners[k]][txns[k]]) count++;
      end
    end
    check(count == TurnTrackers, $sformatf("turn: %0d of %0d write-backs pulled", count,
                                           TurnTrackers));
    while (din_queue.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);

    // Name each tracker by the line that it holds
    for (int k = 0; k < TurnTrackers; k++) begin
      for (int id = 0; id < Cfg.NumTrackers; id++) begin
        if (tracker_active[id] && tracker_addr[id] == line_addr(lines[k])) begin
          ids[k] = home_id_t'(id);
          known[k] = 1'b1;
        end
      end
      check(known[k], $sformatf("turn: no active tracker holds line %0d", lines[k]));
    end
    $display("[%0d] trackers of domain 1: %0d and %0d, of domains 2 and 3: %0d to %0d", cycle,
             ids[0], ids[1], ids[2], ids[TurnTrackers-1]);
    check(ids[1] == ids[0] + 1, $sformatf(
          "turn: the trackers of domain 1 are %0d and %0d, not next to each other", ids[0],
          ids[1]));

    // Release the port at slot 0 with the commit held high
    @(negedge clk);
    while (frame != 3'd7) @(negedge clk);
    commit = 1'b1;
    bound_begin(cycle + 1);
    hold_issue = 1'b0;
    repeat (TurnCycles) @(posedge clk);
    hold_issue = 1'b1;

    // Check each grant and each pass still waiting at the end
    waiting.delete();
    for (int k = 0; k < TurnTrackers; k++) if (known[k]) waiting.push_back(ids[k]);
    bound_check("turn", waiting, most);
    held = 0;
    foreach (bound_grants[g]) begin
      for (int k = 0; k < TurnTrackers; k++) if (known[k] && ids[k] == bound_grants[g].id) grants[k]++;

      // Count the grants of domain 1 that waited through the cycle after the other tracker's grant
      if (known[1] && bound_grants[g].id == ids[1] && !bound_grants[g].binv) begin
        for (int e = g - 1; e >= 0 && bound_grants[e].cycle >= bound_grants[g].ready; e--) begin
          if (!bound_grants[e].binv && bound_grants[e].id == ids[0] &&
              bound_grants[e].cycle + 1 < bound_grants[g].cycle) begin
            held++;
            break;
          end
        end
      end
    end
    $display("[%0d] %0d grants in %0d cycles, domain 1 trackers %0d and %0d times, the second held by the first %0d times",
             cycle, bound_grants.size(), TurnCycles, grants[0], grants[1], held);
    check(grants[0] >= 10, $sformatf(
          "turn: the first tracker of domain 1 was granted %0d times, so the case was not made",
          grants[0]));
    check(held >= 1, "turn: the second tracker of domain 1 was never held by the first");

    // Open the lines and let every write-back finish
    commit = 1'b0;
    for (int k = 0; k < TurnTrackers; k++) closed[lines[k]] = 1'b0;
    hold_issue = 1'b0;
    @(posedge clk);
    commit <= 1'b1;
    @(posedge clk);
    commit <= 1'b0;
    for (int k = 0; k < TurnTrackers; k++) begin
      wait_done(owners[k], txns[k], "turn write-back");
      check(!txn_error[owners[k]][txns[k]], "turn write-back: error completion");
      check(llc_valid[lines[k]] && llc_data[lines[k]] == golden[lines[k]],
            "turn write-back: data not in the LLC");
    end
  endtask

  // Passes held by their own domain beside back-invalidation passes
  localparam int unsigned SlotsPasses = 6;
  localparam int unsigned SlotsWindow = 24;

  bit       slots_watch;
  int       slot_cycle [$];
  bit [2:0] slot_frame [$];
  bit       slot_issued[$];
  bit       slot_binv  [$];
  pipe_op_t slot_op    [$];

  always @(posedge clk) begin
    if (rst_n && slots_watch) begin
      slot_cycle.push_back(cycle);
      slot_frame.push_back(frame);
      slot_issued.push_back(op_valid && op_ready);
      slot_binv.push_back(binv_op_valid);
      slot_op.push_back(op);
    end
  end

  function automatic string slot_text(input int s);
    string text;
    string waiting;
    waiting = "";
    if (slot_binv[s] && !(slot_issued[s] && slot_op[s].kind == PopBinvData)) begin
      waiting = ", back-invalidation pass waiting";
    end
    if (slot_frame[s] == 3'd7) text = "migration slot";
    else if (!slot_issued[s]) text = "empty";
    else if (slot_op[s].kind == PopBinvData) begin
      text = $sformatf("back-invalidation pass of domain %0d", slot_op[s].domain);
    end else begin
      text = $sformatf("%s pass of tracker %0d, domain %0d", slot_op[s].kind.name(), slot_op[s].id,
                       slot_op[s].domain);
    end
    return {text, waiting};
  endfunction

  function automatic bit slot_tracker(input int s);
    return slot_issued[s] && slot_op[s].kind != PopBinvData;
  endfunction

  // Print the watched slots and check that every queued back-invalidation pass issued
  task automatic show_slots();
    foreach (slot_cycle[s]) begin
      $display("[%0d] cycle %0d, slot %0d: %s", cycle, slot_cycle[s], slot_frame[s], slot_text(s));
    end
    check(binv_passes.size() == 0, $sformatf("slots: %0d back-invalidation passes not issued",
                                             binv_passes.size()));
  endtask

  // A read of domain 0 holds its back-invalidation pass for a cycle, so a write-back of domain 2
  // is granted while that pass waits, and a write-back of domain 1 waits behind it. A read of
  // domain 1 then holds the waiting write-back for a cycle, and two reads of domain 3 compete for
  // the booking cycles. The second back-invalidation pass is offered from the given cycle after
  // the first write-back's grant. Every pass must issue within the wait bound.
  task automatic run_slots(input int binv_domain, input int binv_cycle);
    string    roles   [SlotsPasses];
    int       lines   [SlotsPasses];
    int       domains [SlotsPasses];
    bit       reads   [SlotsPasses];
    txn_id_t  txns    [SlotsPasses];
    home_id_t ids     [SlotsPasses];
    int       grant   [SlotsPasses];
    home_id_t waiting [$];
    bit       known;
    int       count;
    int       most;
    int       own_domain;
    int       binv_issued;
    pipe_op_t binv_pass;

    $display("[%0d] Held write-back beside back-invalidation passes of domain %0d from cycle %0d",
             cycle, binv_domain, binv_cycle);

    // Reset the block, so that each case starts with both pointers at tracker 0
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    credits = Cfg.ReqQueueDepth;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    roles   = '{"earlier write-back", "waiting write-back", "read of domain 0",
                "read of the waiting domain", "first read", "second read"};
    lines   = '{20, 21, 27, 22, 23, 24};
    domains = '{2, 1, 0, 1, 3, 3};
    reads   = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1};
    for (int k = 0; k < SlotsPasses; k++) begin
      grant[k] = -1;
      if (reads[k]) begin
        llc_valid[lines[k]] = 1'b1;
        llc_dirty[lines[k]] = 1'b0;
        llc_data[lines[k]]  = golden[lines[k]];
      end else begin
        hold_modified(k, lines[k], 32'hF0F0_0000);
      end
    end

    // Park every pass behind the held port
    hold_issue  = 1'b1;
    credit_open = 1'b1;
    for (int k = 0; k < SlotsPasses; k++) begin
      send_request(k, reads[k] ? ReqRdShared : ReqWriteback, lines[k], domains[k], txns[k]);
    end
    count = 0;
    while (count < 2 && cycle < WatchdogCycles) begin
      @(posedge clk);
      count = int'(txn_pulled[0][txns[0]]) + int'(txn_pulled[1][txns[1]]);
    end
    check(count == 2, $sformatf("slots: %0d of 2 write-backs pulled", count));
    while (din_queue.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);

    // Name each tracker by the line that it holds
    for (int k = 0; k < SlotsPasses; k++) begin
      known = 1'b0;
      for (int id = 0; id < Cfg.NumTrackers; id++) begin
        if (tracker_active[id] && tracker_addr[id] == line_addr(lines[k])) begin
          ids[k] = home_id_t'(id);
          known  = 1'b1;
        end
      end
      check(known, $sformatf("slots: no active tracker holds line %0d", lines[k]));
      $display("[%0d] %s: tracker %0d, domain %0d", cycle, roles[k], ids[k], domains[k]);
    end

    // Queue a back-invalidation pass of domain 0 now and the second one for its cycle
    binv_pass          = '0;
    binv_pass.valid    = 1'b1;
    binv_pass.kind     = PopBinvData;
    binv_pass.data_src = DataSrcBinv;
    binv_pass.addr     = line_addr(25);
    binv_pass.domain   = domain_id_t'(0);
    binv_passes.push_back('{0, binv_pass});
    repeat (2) @(posedge clk);

    // Release the port at slot 0 and log every cycle
    slot_cycle.delete();
    slot_frame.delete();
    slot_issued.delete();
    slot_binv.delete();
    slot_op.delete();
    @(negedge clk);
    while (frame != 3'd7) @(negedge clk);
    binv_pass.id     = home_id_t'(1);
    binv_pass.addr   = line_addr(26);
    binv_pass.domain = domain_id_t'(binv_domain);
    binv_passes.push_back('{cycle + 2 + binv_cycle, binv_pass});
    slots_watch = 1'b1;
    bound_begin(cycle + 1);
    hold_issue  = 1'b0;
    repeat (SlotsWindow) @(posedge clk);
    slots_watch = 1'b0;
    credit_open = 1'b0;

    show_slots();
    waiting.delete();
    for (int k = 0; k < SlotsPasses; k++) waiting.push_back(ids[k]);
    bound_check("slots", waiting, most);

    // Find each pass's grant
    foreach (slot_cycle[s]) begin
      if (!slot_tracker(s)) continue;
      for (int k = 0; k < SlotsPasses; k++) if (slot_op[s].id == ids[k]) grant[k] = s;
    end
    for (int k = 0; k < SlotsPasses; k++) begin
      check(grant[k] >= 0, $sformatf("slots: the %s was not granted in the window", roles[k]));
    end

    // Report what held the waiting write-back: passes of its own domain and back-invalidation
    // passes granted while it waited
    own_domain = 0;
    binv_issued = 0;
    if (grant[1] >= 0) begin
      for (int e = 0; e < grant[1]; e++) begin
        if (slot_issued[e] && slot_op[e].kind == PopBinvData) binv_issued++;
        else if (slot_tracker(e) && slot_op[e].domain == domains[1]) own_domain++;
      end
    end
    $display("[%0d] waiting write-back granted in slot %0d after %0d passes of its domain and %0d back-invalidation passes",
             cycle, grant[1], own_domain, binv_issued);

    // Check that every request completed with the right data
    for (int k = 0; k < SlotsPasses; k++) begin
      wait_done(k, txns[k], roles[k]);
      check(!txn_error[k][txns[k]], $sformatf("slots: %s error completion", roles[k]));
      if (!reads[k]) begin
        check(llc_valid[lines[k]] && llc_data[lines[k]] == golden[lines[k]],
              $sformatf("slots: %s data not in the LLC", roles[k]));
      end
    end
  endtask

  // Two filter updates of domains 5 and 1 wait with reads of domains 1, 6 and 7, and
  // back-invalidation passes of domains 9, 1 and 12 are offered one at a time. The data-out
  // credits are withheld in the first slot only. The read and the back-invalidation pass of
  // domain 1 can each hold its update for a cycle, as in design review row A8.
  task automatic run_slots_updates();
    localparam int Passes = 5;
    string    roles  [Passes];
    int       lines  [Passes];
    int       domains[Passes];
    int       binv_domains[3];
    txn_id_t  txns   [Passes];
    home_id_t ids    [Passes];
    int       grant  [Passes];
    home_id_t waiting[$];
    bit       known;
    int       count;
    int       most;
    int       own_domain;
    pipe_op_t binv_pass;

    $display("[%0d] Two filter updates and three reads beside back-invalidation passes", cycle);

    // Reset the block, so that the case starts with every tracker idle
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    credits = Cfg.ReqQueueDepth;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    roles   = '{"update of domain 5", "waiting update", "read of domain 1", "read of domain 6",
                "read of domain 7"};
    lines   = '{40, 41, 42, 43, 44};
    domains = '{5, 1, 1, 6, 7};
    binv_domains = '{9, 1, 12};
    for (int k = 0; k < Passes; k++) begin
      grant[k] = -1;
      llc_valid[lines[k]] = 1'b1;
      llc_dirty[lines[k]] = 1'b0;
      llc_data[lines[k]]  = golden[lines[k]];
      sf_valid[lines[k]]  = 1'b0;
    end

    // Turn the first two reads into filter updates, which find no free entry
    sf_pressure = 1'b1;
    binv_avail  = 1'b0;
    credit_open = 1'b1;
    for (int k = 0; k < 2; k++) begin
      send_request(k, ReqRdShared, lines[k], domains[k], txns[k]);
    end
    count = 0;
    while (count < 2 && cycle < WatchdogCycles) begin
      @(negedge clk);
      if (op_valid && op_ready && op.kind == PopRead &&
          (op.addr == line_addr(lines[0]) || op.addr == line_addr(lines[1]))) begin
        count++;
      end
    end
    @(negedge clk);
    hold_issue = 1'b1;
    check(count == 2, $sformatf("slots: %0d of 2 first reads issued", count));
    for (int k = 0; k < 2; k++) wait_done(k, txns[k], roles[k]);

    // Park the updates and the reads behind the held port, with room for every update
    sf_pressure = 1'b0;
    binv_avail  = 1'b1;
    for (int k = 2; k < Passes; k++) begin
      send_request(k, ReqRdShared, lines[k], domains[k], txns[k]);
    end
    repeat (24) @(posedge clk);

    // Name each tracker by the line that it holds
    for (int k = 0; k < Passes; k++) begin
      known = 1'b0;
      for (int id = 0; id < Cfg.NumTrackers; id++) begin
        if (tracker_active[id] && tracker_addr[id] == line_addr(lines[k])) begin
          ids[k] = home_id_t'(id);
          known  = 1'b1;
        end
      end
      check(known, $sformatf("slots: no active tracker holds line %0d", lines[k]));
      $display("[%0d] %s: tracker %0d, domain %0d", cycle, roles[k], ids[k], domains[k]);
    end

    // Queue the back-invalidation passes
    binv_pass          = '0;
    binv_pass.valid    = 1'b1;
    binv_pass.kind     = PopBinvData;
    binv_pass.data_src = DataSrcBinv;
    foreach (binv_domains[b]) begin
      binv_pass.id     = home_id_t'(b);
      binv_pass.addr   = line_addr(45 + b);
      binv_pass.domain = domain_id_t'(binv_domains[b]);
      binv_passes.push_back('{0, binv_pass});
    end
    repeat (2) @(posedge clk);

    // Release the port at slot 0 with no data-out credits in that slot, and log every cycle
    slot_cycle.delete();
    slot_frame.delete();
    slot_issued.delete();
    slot_binv.delete();
    slot_op.delete();
    @(negedge clk);
    while (frame != 3'd7) @(negedge clk);
    slots_watch = 1'b1;
    bound_begin(cycle + 1);
    hold_issue  = 1'b0;
    credit_shut = 1'b1;
    @(negedge clk);
    credit_shut = 1'b0;
    repeat (SlotsWindow - 1) @(posedge clk);
    slots_watch = 1'b0;
    credit_open = 1'b0;

    show_slots();
    waiting.delete();
    for (int k = 0; k < Passes; k++) waiting.push_back(ids[k]);
    bound_check("updates", waiting, most);

    // Find each pass's grant
    foreach (slot_cycle[s]) begin
      if (!slot_tracker(s)) continue;
      for (int k = 0; k < Passes; k++) if (slot_op[s].id == ids[k]) grant[k] = s;
    end
    for (int k = 0; k < Passes; k++) begin
      check(grant[k] >= 0, $sformatf("slots: the %s was not granted in the window", roles[k]));
    end

    // Check that the case was made: both updates waited as filter updates, and report what
    // issued from domain 1 while its update waited
    check(grant[0] >= 0 && grant[1] >= 0 && slot_op[grant[0]].kind == PopSfUpdate &&
          slot_op[grant[1]].kind == PopSfUpdate, "slots: the case was not made");
    own_domain = 0;
    for (int e = 0; e < grant[1]; e++) begin
      if (slot_issued[e] && slot_op[e].domain == domains[1] &&
          !(slot_tracker(e) && slot_op[e].id == ids[1]))
        own_domain++;
    end
    $display("[%0d] waiting update granted in slot %0d after %0d passes of its domain", cycle,
             grant[1], own_domain);

    // Check that every read completed without an error
    for (int k = 2; k < Passes; k++) begin
      wait_done(k, txns[k], roles[k]);
    end
    for (int k = 0; k < Passes; k++) begin
      check(!txn_error[k][txns[k]], $sformatf("slots: %s error completion", roles[k]));
    end
  endtask

  // Cycles from a request on the link to its check's answer, and from the answer to the first
  // pass's grant, measured for each kind by its calibration case with the port open. The gap of
  // the other cases adds a few cycles at the port and steps off the migration slot.
  int push_check_delay[2];
  int push_grant_delay[2];
  int push_gap        [2];
  int push_cases;

  // A push in cycle c or earlier is seen by the check answered in cycle c. One in cycles c + 1 to
  // g - 2 flags the pass granted in cycle g, and one in g - 1 or later finds that pass in flight.
  function automatic bit push_flags(input int push, input int checked, input int granted);
    return push > checked && push <= granted - 2;
  endfunction

  function automatic string push_outcome(input bit held, input bit flagged);
    return held ? "held back" : (flagged ? "issued with the flag" : "issued without the flag");
  endfunction

  // Push the request's line at the given cycles from its check's answer, with the first pass
  // granted a set gap after the answer, and check every pass, check and BACK_INV of the line
  // against the turn-back rule. The calibration case pushes nothing and measures the delays.
  task automatic run_push(input string name, input req_op_e request_op, input int offsets[$],
                          input bit calibrate);
    int           kind;
    int           core;
    int           index;
    txn_id_t      txn;
    int           sent;
    int           planned_check;
    int           checked;
    int           grant_at;
    int           waited;
    int           issue_start;
    int           result_start;
    int           check_start;
    int           offer_start;
    int           answer_start;
    int           push_cycle     [$];
    issued_pass_t passes         [$];
    res_status_e  statuses       [$];
    line_check_t  line_checks    [$];
    backinv_t     offers         [$];
    int           answers        [$];
    int           pass_check     [$];
    home_id_t     tracker;
    int           final_pass;
    int           first_push;
    bit           expect_held;
    bit           expect_flag;
    bit           seen_held;
    bit           seen_flag;
    bit           busy;

    kind = (request_op == ReqWriteback) ? 1 : 0;
    core = kind ? 4 : 2;
    binv_target = core_id_t'(kind ? 5 : 3);
    index = 1 + push_cases % 60;
    push_cases++;

    // Give a read an LLC hit without a filter entry, and a write-back its owner's modified line
    for (int other = 0; other < Cores; other++) core_state[other][index] = MesiI;
    llc_dirty[index] = 1'b0;
    sf_valid[index]  = 1'b0;
    if (kind == 1) begin
      llc_valid[index] = 1'b0;
      hold_modified(core, index, 32'h7A00_0000);
    end else begin
      llc_valid[index] = 1'b1;
      llc_data[index]  = golden[index];
    end

    // Send the request in slot 0 with the port held and the links steady
    issue_start = issued_log.size();
    result_start = seen_results.size();
    check_start = check_log.size();
    offer_start = backinv_offered.size();
    answer_start = backinv_answered.size();
    mig_push_line = line_addr(index);
    links_steady = 1'b1;
    credit_open = 1'b1;
    issue_from = calibrate ? 0 : 32'h7fff_ffff;
    @(negedge clk);
    while (frame != 3'd0) @(negedge clk);
    send_request(core, request_op, index, 1, txn);
    sent = -1;
    waited = 0;
    while (sent < 0 && waited < 100) begin
      @(negedge clk);
      if (req_valid && req.core == core_id_t'(core) && req.txn == txn) sent = cycle;
      waited++;
    end
    check(sent >= 0, $sformatf("%s: request never on the link", name));

    // Plan the check, the pushes and the grant
    if (!calibrate) begin
      planned_check = sent + push_check_delay[kind];
      grant_at = planned_check + push_gap[kind];
      foreach (offsets[k]) begin
        push_cycle.push_back(planned_check + offsets[k]);
        check(push_cycle[k] > cycle, $sformatf("%s: push cycle %0d already past", name,
                                               push_cycle[k]));
      end
      mig_push_at = push_cycle[0];
      mig_push_again = (push_cycle.size() > 1) ? push_cycle[1] : -1;
      issue_from = grant_at;
    end

    // Find the check's answer
    waited = 0;
    while (binv_query_addr != line_addr(index) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    checked = cycle;
    if (calibrate) begin
      push_check_delay[kind] = checked - sent;
    end else begin
      check(checked == planned_check, $sformatf("%s: check answered in cycle %0d, planned %0d",
                                                name, checked, planned_check));
    end

    // Wait until the request is done, its tracker idle and every entry answered and free
    waited = 0;
    busy = 1'b1;
    while (busy && waited < 4000) begin
      @(negedge clk);
      waited++;
      busy = !txn_done[core][txn] || !buffer_reserve_free ||
          (backinv_answered.size() - answer_start < offsets.size());
      for (int t = 0; t < Cfg.NumTrackers; t++) begin
        if (tracker_active[t] && tracker_addr[t] == line_addr(index)) busy = 1'b1;
      end
    end
    check(!busy, $sformatf("%s: request or entries not finished after %0d cycles", name,
                           waited));
    repeat (4) @(negedge clk);
    mig_push_at = -1;
    mig_push_again = -1;
    issue_from = 0;
    credit_open = 1'b0;
    links_steady = 1'b0;

    // Gather the request's passes and results and the line's checks and BACK_INVs
    for (int k = issue_start; k < issued_log.size(); k++) begin
      if (issued_log[k].op.core == core_id_t'(core) && issued_log[k].op.txn == txn &&
          issued_log[k].op.kind inside {PopRead, PopWriteback}) begin
        passes.push_back(issued_log[k]);
      end
    end
    for (int k = result_start; k < seen_results.size(); k++) begin
      if (seen_results[k].op.core == core_id_t'(core) && seen_results[k].op.txn == txn &&
          seen_results[k].op.kind inside {PopRead, PopWriteback}) begin
        statuses.push_back(seen_results[k].status);
      end
    end
    for (int k = check_start; k < check_log.size(); k++) begin
      if (check_log[k].addr == line_addr(index)) line_checks.push_back(check_log[k]);
    end
    for (int k = offer_start; k < backinv_offered.size(); k++) begin
      if (backinv_offered[k].addr == line_addr(index)) offers.push_back(backinv_offered[k]);
    end
    foreach (offers[k]) begin
      answers.push_back(-1);
      for (int a = answer_start; a < backinv_answered.size(); a++) begin
        if (answers[k] < 0 && backinv_answered[a].home_id == offers[k].home_id &&
            backinv_answered[a].cycle > offers[k].cycle) begin
          answers[k] = backinv_answered[a].cycle;
        end
      end
    end
    check(passes.size() >= 1 && passes.size() == statuses.size(), $sformatf(
          "%s: %0d passes and %0d results", name, passes.size(), statuses.size()));
    check(!txn_error[core][txn], $sformatf("%s: error completion", name));
    if (kind == 1) begin
      check(llc_valid[index] && llc_data[index] == golden[index], $sformatf(
            "%s: written-back data not in the LLC", name));
    end

    if (calibrate) begin
      push_grant_delay[kind] = passes.size() != 0 ? passes[0].cycle - checked : 0;
      push_gap[kind] = push_grant_delay[kind] + (kind == 1 ? 2 : 3);
      while (3'(int'(frame) + checked + push_gap[kind] - cycle) == 3'd7) push_gap[kind]++;
      $display("[%0d] %s: check %0d cycles after the request, first grant %0d after the check, gap %0d",
               cycle, name, push_check_delay[kind], push_grant_delay[kind], push_gap[kind]);
      check(push_check_delay[kind] >= 3 && passes.size() == 1 && offers.size() == 0, $sformatf(
            "%s: %0d passes and %0d BACK_INVs, check %0d cycles after the request", name,
            passes.size(), offers.size(), push_check_delay[kind]));
      return;
    end

    // Expect one BACK_INV for each push, to the listed core, the second after the first's answer
    check(offers.size() == offsets.size(), $sformatf("%s: %0d BACK_INVs for %0d pushes", name,
                                                     offers.size(), offsets.size()));
    foreach (offers[k]) begin
      check(offers[k].core == binv_target && answers[k] >= 0, $sformatf(
            "%s: BACK_INV %0d to core %0d, answered in cycle %0d", name, k, offers[k].core,
            answers[k]));
      if (k > 0) begin
        check(offers[k].cycle > answers[k-1], $sformatf(
              "%s: second BACK_INV in cycle %0d before the first's answer in cycle %0d", name,
              offers[k].cycle, answers[k-1]));
      end
    end
    if (passes.size() == 0 || passes.size() != statuses.size() || offers.size() != offsets.size())
      return;
    tracker = passes[0].op.id;
    final_pass = passes.size() - 1;

    // Expect every check to see an entry pushed by its cycle and not yet answered
    foreach (line_checks[q]) begin
      foreach (push_cycle[k]) begin
        if (push_cycle[k] <= line_checks[q].cycle && line_checks[q].cycle <= answers[k]) begin
          check(line_checks[q].hit, $sformatf(
                "%s: check in cycle %0d missed the entry pushed in cycle %0d", name,
                line_checks[q].cycle, push_cycle[k]));
        end
      end
    end

    // Expect each pass to follow a passed check and carry the flag exactly when a push fell
    // between that check and the second cycle before its grant, and only the last pass to stand
    foreach (passes[n]) begin
      pass_check.push_back(-1);
      foreach (line_checks[q]) begin
        if (line_checks[q].cycle < passes[n].cycle) pass_check[n] = q;
      end
      if (pass_check[n] < 0) begin
        check(1'b0, $sformatf("%s: pass %0d granted without a check", name, n));
        continue;
      end
      check(!line_checks[pass_check[n]].hit, $sformatf(
            "%s: pass %0d granted after a check that found an entry", name, n));
      expect_flag = 1'b0;
      foreach (push_cycle[k]) begin
        if (push_flags(push_cycle[k], line_checks[pass_check[n]].cycle, passes[n].cycle))
          expect_flag = 1'b1;
      end
      check(passes[n].op.recheck == expect_flag, $sformatf(
            "%s: pass %0d checked in cycle %0d and granted in cycle %0d carries flag %0d",
            name, n, line_checks[pass_check[n]].cycle, passes[n].cycle, passes[n].op.recheck));
      check((statuses[n] == ResRecheck) == (n != final_pass), $sformatf(
            "%s: pass %0d of %0d returned %s", name, n, passes.size(), statuses[n].name()));
    end

    // Expect the entries seen by the last pass's check to be answered before it, and the others
    // to send only after the tracker has finished
    if (pass_check[final_pass] >= 0) begin
      foreach (push_cycle[k]) begin
        if (push_cycle[k] <= line_checks[pass_check[final_pass]].cycle) begin
          check(answers[k] < line_checks[pass_check[final_pass]].cycle, $sformatf(
                "%s: last pass checked in cycle %0d before the answer of the entry pushed in cycle %0d",
                name, line_checks[pass_check[final_pass]].cycle, push_cycle[k]));
        end else if (push_cycle[k] >= passes[final_pass].cycle - 1) begin
          check(offers[k].cycle > tracker_last_active[tracker], $sformatf(
                "%s: BACK_INV of the entry pushed in cycle %0d offered in cycle %0d, tracker %0d active until cycle %0d",
                name, push_cycle[k], offers[k].cycle, tracker, tracker_last_active[tracker]));
        end
      end
    end

    // Compare the first pass with the outcome that the earliest push calls for
    first_push = push_cycle[0];
    foreach (push_cycle[k]) if (push_cycle[k] < first_push) first_push = push_cycle[k];
    expect_held = first_push <= checked;
    expect_flag = !expect_held && push_flags(first_push, checked, grant_at);
    seen_held = line_checks.size() != 0 && line_checks[0].hit;
    seen_flag = !seen_held && passes[0].op.recheck;
    check(seen_held == expect_held && seen_flag == expect_flag, $sformatf(
          "%s: first pass %s, expected %s", name, push_outcome(seen_held, seen_flag),
          push_outcome(expect_held, expect_flag)));
    if (!seen_held) begin
      check(passes[0].cycle == grant_at, $sformatf("%s: first pass granted in cycle %0d, planned %0d",
                                                   name, passes[0].cycle, grant_at));
    end
    $display("[%0d] %s: check %0d, grant %0d, pushes %0d%s, first pass %s, %0d passes, BACK_INV %0d%s, tracker done %0d",
             cycle, name, checked, grant_at, push_cycle[0],
             push_cycle.size() > 1 ? $sformatf(" and %0d", push_cycle[1]) : "",
             push_outcome(seen_held, seen_flag), passes.size(), offers[0].cycle,
             offers.size() > 1 ? $sformatf(" and %0d", offers[1].cycle) : "",
             tracker_last_active[tracker]);
  endtask

  function automatic string signed_text(input int value);
    return (value < 0) ? $sformatf("%0d", value) : $sformatf("+%0d", value);
  endfunction

  // Sweep one push from two cycles before the check's answer to three cycles after the first
  // pass's grant, or push the line twice, for a read and a write-back
  task automatic run_push_cases(input bit twice);
    string   kinds[2];
    req_op_e ops  [2];
    int      gap;
    int      none [$];

    kinds = '{"read", "write-back"};
    ops   = '{ReqRdShared, ReqWriteback};
    for (int kind = 0; kind < 2; kind++) begin
      $display("[%0d] Migration pushes of a %s's line around its check and first grant", cycle,
               kinds[kind]);
      run_push({kinds[kind], " calibration"}, ops[kind], none, 1'b1);
      gap = push_gap[kind];
      if (!twice) begin
        for (int offset = -2; offset <= gap + 3; offset++) begin
          run_push($sformatf("%s push at check %s (grant %s)", kinds[kind], signed_text(offset),
                             signed_text(offset - gap)), ops[kind], '{offset}, 1'b0);
        end
      end else begin
        run_push({kinds[kind], " pushes at check +0 and +2"}, ops[kind], '{0, 2}, 1'b0);
        run_push({kinds[kind], " pushes at check +1 and grant -1"}, ops[kind], '{1, gap - 1},
                 1'b0);
        run_push({kinds[kind], " pushes at grant -2 and grant +0"}, ops[kind], '{gap - 2, gap},
                 1'b0);
        run_push({kinds[kind], " pushes at grant -1 and grant +1"}, ops[kind], '{gap - 1, gap + 1},
                 1'b0);
      end
    end
  endtask

  initial begin
    txn_id_t txn;
    txn_id_t second;
    txn_id_t late;
    txn_id_t held              [          12];
    int      count;
    int      issued;

    rst_n         = 1'b0;
    commit        = 1'b0;

    // Drive the inbound valids low from time 0, before the first edge that resets their drivers
    req_valid     = 1'b0;
    rsp_valid     = 1'b0;
    din_valid     = 1'b0;
    rd_beat_valid = 1'b0;
    wq_done_valid = 1'b0;

    binv_freed    = 1'b0;
    reservation   = '0;
    credits       = Cfg.ReqQueueDepth;
    sf_pressure   = 1'b0;
    llc_pressure  = 1'b0;
    last_wq_done  = -1;
    binv_avail    = 1'b1;
    sf_no_way     = 1'b0;
    hold_issue    = 1'b0;
    credit_open   = 1'b0;
    credit_shut   = 1'b0;
    issue_from    = 0;
    mig_push_at   = -1;
    mig_push_again = -1;
    links_steady  = 1'b0;
    mig_push_line = '1;
    line_queries  = 0;
    backlog_check = 1'b0;
    cmp_hold      = 1'b0;
    bound_watch   = 1'b0;
    slots_watch   = 1'b0;
    errors        = 0;
    cycle         = 0;
    for (int index = 0; index < Lines; index++) begin
      memory[index] = initial_line(index);
      golden[index] = memory[index];
      llc_valid[index] = 1'b0;
      llc_dirty[index] = 1'b0;
      llc_data[index] = '0;
      sf_valid[index] = 1'b0;
      sf_excl[index] = 1'b0;
      sf_sharers[index] = '0;
      closed[index] = 1'b0;
      memory_reads[index] = 0;
      read_error[index] = 1'b0;
    end
    for (int core = 0; core < Cores; core++) begin
      next_txn[core]  = '0;
      hold_ack[core]  = 1'b0;
      snoops_to[core] = 0;
      for (int index = 0; index < Lines; index++) begin
        core_state[core][index] = MesiI;
        core_wb[core][index] = 1'b0;
        core_wb_snooped[core][index] = 1'b0;
      end
      for (int t = 0; t < 256; t++) begin
        txn_ack_owed[core][t] = 1'b0;
      end
    end
    for (int domain = 0; domain < Domains; domain++) begin
      nonresident[domain] = 1'b0;
      closing[domain] = 1'b0;
    end
    for (int slot = 0; slot < BinvSlots; slot++) begin
      binv_busy[slot] = 1'b0;
      binv_line[slot] = '0;
    end
    for (int kind = 0; kind < 16; kind++) begin
      issues_of_kind[kind] = 0;
    end

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    if (TurnOnly) begin
      run_turn_prelude();
      run_turn_kept();
      if (errors != 0) begin
        $fatal(1, "FAIL %0d checks failed", errors);
      end
      $display("PASS tb_home_turn after %0d cycles", cycle);
      $finish;
    end

    if (PushOnly || PushTwice) begin
      run_push_cases(PushTwice);
      if (errors != 0) begin
        $fatal(1, "FAIL %0d checks failed", errors);
      end
      if (PushTwice) $display("PASS tb_home_push_twice after %0d cycles", cycle);
      else $display("PASS tb_home_push after %0d cycles", cycle);
      $finish;
    end

    if (SlotsOnly) begin
      run_slots(1, 3);
      run_slots(4, 4);
      run_slots_updates();
      if (errors != 0) begin
        $fatal(1, "FAIL %0d checks failed", errors);
      end
      $display("PASS tb_home_slots after %0d cycles", cycle);
      $finish;
    end

    $display("[%0d] RD_SHARED, filter miss, LLC miss: memory data, grant E", cycle);
    send_request(0, ReqRdShared, 1, 1, txn);
    wait_done(0, txn, "rd_shared miss");
    check(txn_state[0][txn] == MesiE, "rd_shared miss: grant is not E");
    check(memory_reads[1] == 1, "rd_shared miss: memory not read once");
    check(llc_valid[1] && !llc_dirty[1] && llc_data[1] == golden[1],
          "rd_shared miss: no clean fill");
    expect_filter(1, 1, 1, 8'b0000_0001, "rd_shared miss");

    $display("[%0d] RD_SHARED, exclusive at another core: SNP_SHARED, grant S", cycle);
    send_request(1, ReqRdShared, 1, 1, txn);
    wait_done(1, txn, "rd_shared owner E");
    check(snoops_to[0] == 1, "rd_shared owner E: owner not snooped once");
    check(txn_state[1][txn] == MesiS, "rd_shared owner E: grant is not S");
    expect_filter(1, 1, 0, 8'b0000_0011, "rd_shared owner E");

    $display("[%0d] RD_SHARED, shared: LLC data, grant S, sharer added", cycle);
    send_request(2, ReqRdShared, 1, 1, txn);
    wait_done(2, txn, "rd_shared shared");
    check(txn_state[2][txn] == MesiS, "rd_shared shared: grant is not S");
    check(memory_reads[1] == 1, "rd_shared shared: memory read again");
    expect_filter(1, 1, 0, 8'b0000_0111, "rd_shared shared");

    $display("[%0d] RD_UNIQUE, others listed: SNP_INV to each, grant M", cycle);
    send_request(3, ReqRdUnique, 1, 1, txn);
    wait_done(3, txn, "rd_unique others");
    check(snoops_to[0] == 2 && snoops_to[1] == 1 && snoops_to[2] == 1,
          "rd_unique others: sharers not snooped once each");
    check(txn_state[3][txn] == MesiM, "rd_unique others: grant is not M");
    expect_filter(1, 1, 1, 8'b0000_1000, "rd_unique others");
    core_write(3, 1, 32'h3333_0001);

    $display("[%0d] RD_SHARED, modified at another core: DATA forwarded and written dirty", cycle);
    send_request(4, ReqRdShared, 1, 1, txn);
    wait_done(4, txn, "rd_shared owner M");
    check(txn_state[4][txn] == MesiS, "rd_shared owner M: grant is not S");
    check(llc_valid[1] && llc_dirty[1] && llc_data[1] == golden[1],
          "rd_shared owner M: snoop data not written dirty into the LLC");
    expect_filter(1, 1, 0, 8'b0001_1000, "rd_shared owner M");

    $display("[%0d] UPGRADE from a sharer: SNP_INV, dataless grant M", cycle);
    send_request(4, ReqUpgrade, 1, 1, txn);
    wait_done(4, txn, "upgrade sharer");
    check(!txn_data[4][txn] && txn_state[4][txn] == MesiM, "upgrade sharer: no dataless grant M");
    expect_filter(1, 1, 1, 8'b0001_0000, "upgrade sharer");
    core_write(4, 1, 32'h4444_0001);

    $display("[%0d] WRITEBACK from the owner: pull, LLC dirty, entry removed", cycle);
    core_wb[4][1] = 1'b1;
    core_wb_data[4][1] = core_data[4][1];
    core_state[4][1] = MesiI;
    send_request(4, ReqWriteback, 1, 1, txn);
    wait_done(4, txn, "writeback owner");
    check(!txn_error[4][txn], "writeback owner: error completion");
    check(llc_valid[1] && llc_dirty[1] && llc_data[1] == golden[1],
          "writeback owner: data not in the LLC");
    expect_filter(1, 0, 0, '0, "writeback owner");

    $display("[%0d] WRITEBACK from a core that is not the owner: pulled and dropped", cycle);
    core_wb[5][1] = 1'b1;
    core_wb_data[5][1] = {16{32'hDEAD_0005}};
    send_request(5, ReqWriteback, 1, 1, txn);
    wait_done(5, txn, "writeback stale");
    check(!txn_error[5][txn], "writeback stale: error completion");
    check(llc_data[1] == golden[1], "writeback stale: stale data reached the LLC");

    $display("[%0d] UPGRADE from a core that is not a sharer: handled as RD_UNIQUE", cycle);
    send_request(5, ReqUpgrade, 2, 1, txn);
    wait_done(5, txn, "upgrade not sharer");
    check(txn_data[5][txn] && txn_state[5][txn] == MesiM,
          "upgrade not sharer: no data with grant M");
    check(memory_reads[2] == 1, "upgrade not sharer: memory not read");
    expect_filter(2, 1, 1, 8'b0010_0000, "upgrade not sharer");

    $display("[%0d] RD_UNIQUE, no other holder, LLC hit: grant M", cycle);
    send_request(6, ReqRdUnique, 1, 1, txn);
    wait_done(6, txn, "rd_unique hit");
    check(txn_data[6][txn] && txn_state[6][txn] == MesiM, "rd_unique hit: no data with grant M");
    expect_filter(1, 1, 1, 8'b0100_0000, "rd_unique hit");
    core_write(6, 1, 32'h6666_0001);

    $display("[%0d] RD_UNIQUE, modified at another core: owner's data, not written", cycle);
    send_request(7, ReqRdUnique, 1, 1, txn);
    wait_done(7, txn, "rd_unique owner M");
    check(txn_state[7][txn] == MesiM, "rd_unique owner M: grant is not M");
    check(llc_data[1] != golden[1], "rd_unique owner M: owner's data written into the LLC");
    expect_filter(1, 1, 1, 8'b1000_0000, "rd_unique owner M");

    $display("[%0d] Read hit without a back-invalidation entry: data now, filter later", cycle);
    llc_valid[3] = 1'b1;
    llc_data[3]  = golden[3];
    sf_pressure  = 1'b1;
    binv_avail   = 1'b0;
    send_request(0, ReqRdShared, 3, 1, txn);
    wait_done(0, txn, "filter pending");
    check(txn_state[0][txn] == MesiE, "filter pending: grant is not E");
    issued = issues_of_kind[PopSfUpdate];
    repeat (60) @(posedge clk);
    check(issues_of_kind[PopSfUpdate] == issued,
          "filter pending: filter update polled while asleep");
    check(issued >= 1, "filter pending: no filter update pass");
    line_probe = line_addr(3);
    #1;
    check(binv_line_busy && probe_held,
          "line query: a tracker asleep for a free entry must hold back-invalidations");
    expect_filter(3, 0, 0, '0, "filter pending before a free entry");
    binv_avail = 1'b1;
    @(posedge clk);
    binv_freed <= 1'b1;
    @(posedge clk);
    binv_freed <= 1'b0;
    repeat (20) @(posedge clk);
    expect_filter(3, 1, 1, 8'b0000_0001, "filter pending after a free entry");
    sf_pressure = 1'b0;

    $display("[%0d] Started requests hold their line while a later pass sleeps for room", cycle);
    run_later_sleep("rd_unique way sleep", 4, ReqRdUnique, 17, 1'b1);
    run_later_sleep("rd_unique entry sleep", 5, ReqRdUnique, 18, 1'b0);
    run_later_sleep("upgrade way sleep", 6, ReqUpgrade, 19, 1'b1);
    run_later_sleep("upgrade entry sleep", 2, ReqUpgrade, 25, 1'b0);

    $display("[%0d] Requests of a domain without a resident slot: ERROR", cycle);
    nonresident[5] = 1'b1;
    send_request(1, ReqRdShared, 4, 5, txn);
    wait_done(1, txn, "no slot read");
    check(txn_error[1][txn], "no slot read: no error completion");
    core_wb[1][5] = 1'b1;
    core_wb_data[1][5] = {16{32'h1111_0005}};
    send_request(1, ReqWriteback, 5, 5, txn);
    fork
      begin
        int start;
        start = cycle;
        while (!(err_event.valid && err_event.kind == ErrWbNonResident) && cycle - start < 200) begin
          @(posedge clk);
        end
        check(err_event.valid && err_event.kind == ErrWbNonResident && err_event.addr == line_addr(5
              ), "no slot writeback: no error event with the line address");
      end
    join
    wait_done(1, txn, "no slot writeback");
    check(txn_error[1][txn], "no slot writeback: no error completion");
    check(llc_data[5] == '0 && memory[5] == initial_line(5), "no slot writeback: data was kept");
    nonresident[5] = 1'b0;

    $display("[%0d] Pass that finds its block closed sleeps until the commit", cycle);
    closed[6] = 1'b1;
    issued = issues_of_kind[PopRead];
    send_request(2, ReqRdShared, 6, 1, txn);
    repeat (80) @(posedge clk);
    check(issues_of_kind[PopRead] == issued + 1, "closed: pass issued again before the commit");
    check(!txn_done[2][txn], "closed: request completed inside the window");
    closed[6] = 1'b0;
    commit <= 1'b1;
    @(posedge clk);
    commit <= 1'b0;
    wait_done(2, txn, "closed replay");
    check(issues_of_kind[PopRead] == issued + 2,
          "closed: not issued exactly once after the commit");
    check(txn_state[2][txn] == MesiE, "closed replay: grant is not E");

    $display("[%0d] Two requests to one line run in arrival order", cycle);
    hold_ack[3] = 1'b1;
    send_request(3, ReqRdUnique, 7, 1, txn);
    send_request(4, ReqRdUnique, 7, 2, second);
    repeat (100) @(posedge clk);
    check(txn_done[3][txn], "order: first request not served");
    check(txn_issue[4][second] < 0, "order: second request issued before the first's CompAck");
    line_probe = line_addr(7);
    #1;
    check(binv_line_busy && probe_held, "line query: line of an active tracker not busy");
    line_probe = line_addr(11);
    #1;
    check(!binv_line_busy && !probe_held, "line query: idle line busy");
    release_acks(3);
    wait_done(4, second, "order second");
    check(txn_issue[4][second] > txn_ack[3][txn], "order: second issued before the CompAck");
    check(txn_state[4][second] == MesiM, "order: second grant is not M");

    $display("[%0d] A write-back holds its line until its WB_DONE has left on the link", cycle);
    hold_modified(1, 28, 32'h2828_0000);
    send_request(1, ReqWriteback, 28, 1, txn);
    while (!txn_pulled[1][txn] && cycle < WatchdogCycles) @(posedge clk);
    cmp_hold = 1'b1;
    wait_held(CmpWbDone, 1, txn, "held WB_DONE");
    run_held_completion("held WB_DONE", 1, txn, 28, 2, second);
    check(!txn_error[1][txn], "held WB_DONE: error completion");
    check(llc_valid[28] && llc_data[28] == golden[28], "held WB_DONE: data not in the LLC");

    $display("[%0d] A refused request holds its line until its ERROR has left on the link", cycle);
    nonresident[5] = 1'b1;
    cmp_hold = 1'b1;
    send_request(3, ReqRdShared, 29, 5, txn);
    wait_held(CmpError, 3, txn, "held ERROR");
    run_held_completion("held ERROR", 3, txn, 29, 4, second);
    check(txn_error[3][txn], "held ERROR: no error completion");
    nonresident[5] = 1'b0;

    $display(
        "[%0d] A read meets the owner's write-back: answered from the buffer, write-back dropped",
        cycle);
    send_request(0, ReqRdUnique, 8, 1, txn);
    wait_done(0, txn, "race setup");
    core_write(0, 8, 32'h0000_0808);
    core_wb[0][8] = 1'b1;
    core_wb_data[0][8] = core_data[0][8];
    core_state[0][8] = MesiI;
    send_request(1, ReqRdShared, 8, 1, txn);
    send_request(0, ReqWriteback, 8, 1, second);
    wait_done(1, txn, "race read");
    check(txn_state[1][txn] == MesiS, "race: read grant is not S");
    wait_done(0, second, "race writeback");
    check(!txn_error[0][second], "race: write-back error completion");
    check(llc_valid[8] && llc_dirty[8] && llc_data[8] == golden[8],
          "race: LLC lost the owner's data");
    expect_filter(8, 1, 0, 8'b0000_0011, "race");

    $display("[%0d] UPGRADE behind a back-invalidation of its line: handled as RD_UNIQUE", cycle);
    send_request(2, ReqRdShared, 9, 1, txn);
    wait_done(2, txn, "binv setup 1");
    send_request(3, ReqRdShared, 9, 1, txn);
    wait_done(3, txn, "binv setup 2");
    binv_busy[0] = 1'b1;
    binv_line[0] = line_addr(9);
    send_request(2, ReqUpgrade, 9, 1, second);
    repeat (60) @(posedge clk);
    check(txn_issue[2][second] < 0, "binv: UPGRADE issued while its line is back-invalidated");
    line_probe = line_addr(9);
    #1;
    check(probe_held && !binv_line_busy,
          "line query: a tracker waiting for a back-invalidation must hold its filter entry only");
    sf_valid[9] = 1'b0;
    core_state[2][9] = MesiI;
    core_state[3][9] = MesiI;
    binv_busy[0] = 1'b0;
    binv_freed <= 1'b1;
    @(posedge clk);
    binv_freed <= 1'b0;
    wait_done(2, second, "binv upgrade");
    check(txn_data[2][second] && txn_state[2][second] == MesiM, "binv: UPGRADE got no data with M");
    expect_filter(9, 1, 1, 8'b0000_0100, "binv upgrade");

    $display("[%0d] A fill that waits in the write queue holds its line until it is written",
             cycle);
    llc_pressure = 1'b1;
    send_request(5, ReqRdUnique, 10, 1, txn);
    wait_done(5, txn, "queued fill");
    send_request(6, ReqRdShared, 10, 1, second);
    wait_done(6, second, "after queued fill");
    check(last_wq_done > 0 && txn_issue[6][second] > last_wq_done, $sformatf(
          "queued fill: next request issued at %0d, queued write done at %0d",
          txn_issue[6][second],
          last_wq_done
          ));
    llc_pressure = 1'b0;

    $display("[%0d] Memory read error: poisoned line to the requester, no fill", cycle);
    read_error[11] = 1'b1;
    send_request(1, ReqRdShared, 11, 1, txn);
    wait_done(1, txn, "read error");
    check(txn_poison[1][txn], "read error: line not poisoned");
    check(!llc_valid[11], "read error: the LLC kept a poisoned fill");
    read_error[11] = 1'b0;

    $display("[%0d] Domain being flushed: write-back to memory, reads answered with ERROR", cycle);
    send_request(2, ReqRdUnique, 12, 1, txn);
    wait_done(2, txn, "closing setup");
    core_write(2, 12, 32'h2222_0012);
    llc_valid[12] = 1'b0;
    closing[1] = 1'b1;
    core_wb[2][12] = 1'b1;
    core_wb_data[2][12] = core_data[2][12];
    core_state[2][12] = MesiI;
    send_request(2, ReqWriteback, 12, 1, txn);
    wait_done(2, txn, "closing writeback");
    check(!txn_error[2][txn], "closing: write-back answered with ERROR");
    check(memory[12] == golden[12] && !llc_valid[12],
          "closing: write-back data not sent to memory");
    expect_filter(12, 0, 0, '0, "closing writeback");
    send_request(3, ReqRdShared, 12, 1, txn);
    wait_done(3, txn, "closing read");
    check(txn_error[3][txn], "closing: read not answered with ERROR");
    closing[1] = 1'b0;

    $display("[%0d] Replayed first pass checks for a back-invalidation made inside the window",
             cycle);
    closed[13] = 1'b1;
    send_request(4, ReqRdShared, 13, 1, txn);
    repeat (40) @(posedge clk);
    check(!txn_done[4][txn], "window: request completed inside the window");
    binv_busy[1] = 1'b1;
    binv_line[1] = line_addr(13);
    closed[13] = 1'b0;
    issued = issues_of_kind[PopRead];
    commit <= 1'b1;
    @(posedge clk);
    commit <= 1'b0;
    repeat (40) @(posedge clk);
    check(issues_of_kind[PopRead] == issued,
          "window: replay issued while its line is back-invalidated");
    binv_busy[1] = 1'b0;
    binv_freed <= 1'b1;
    @(posedge clk);
    binv_freed <= 1'b0;
    wait_done(4, txn, "window replay");
    check(txn_state[4][txn] == MesiE, "window replay: grant is not E");

    $display("[%0d] Migration entry made after the check turns the first pass back", cycle);
    closing[1] = 1'b1;
    run_recheck("refused read behind a flush entry", 1, ReqRdShared, 33, -1, 20, 1'b1);
    check(txn_error[1][next_txn[1] - 1], "refused read behind a flush entry: no ERROR");
    closing[1] = 1'b0;
    run_recheck("push two cycles before the grant", 2, ReqRdUnique, 34, -1, 2, 1'b1);
    run_recheck("write-back pushed in its pull", 3, ReqWriteback, 35, 2, 0, 1'b1);
    check(llc_valid[35] && llc_data[35] == golden[35], "write-back pushed in its pull: data lost");
    run_recheck("push in the cycle before the grant", 4, ReqRdUnique, 36, -1, 1, 1'b0);
    run_recheck("push in the grant cycle", 5, ReqRdShared, 37, -1, 0, 1'b0);

    $display("[%0d] Reservation and shared pool, out-of-order pick across domains", cycle);
    reservation[1] = MaxTrackerWidth'(40);
    repeat (4) @(posedge clk);
    hold_ack[6] = 1'b1;
    for (int k = 0; k < 12; k++) begin
      send_request(6, ReqRdShared, 16 + k, 2, held[k]);
    end
    repeat (200) @(posedge clk);
    count = 0;
    for (int k = 0; k < 12; k++) begin
      if (txn_done[6][held[k]]) count++;
    end
    check(count == 8, $sformatf("pool: domain 2 got %0d trackers, expected 8", count));
    check(domain_busy[2], "pool: domain 2 not busy");
    send_request(5, ReqRdShared, 40, 2, late);
    send_request(7, ReqRdShared, 40, 1, second);
    send_request(7, ReqRdShared, 30, 1, txn);
    wait_done(7, txn, "reservation");
    count = 0;
    for (int k = 0; k < 12; k++) begin
      if (txn_done[6][held[k]]) count++;
    end
    check(count == 8, "reservation: domain 2 gained a tracker beyond the pool");
    check(txn_issue[7][second] < 0, "queue order: a request passed an older one to its line");
    release_acks(6);
    for (int k = 0; k < 12; k++) begin
      wait_done(6, held[k], "pool release");
    end
    wait_done(5, late, "queue order older");
    wait_done(7, second, "queue order younger");
    check(txn_issue[7][second] > txn_ack[5][late],
          "queue order: younger issued before the older's CompAck");
    repeat (20) @(posedge clk);
    check(domain_busy == '0, "pool: a domain still busy at the end");

    run_backlog(1'b0);
    run_backlog(1'b1);

    // Two write-backs of one domain issue two cycles apart, because the second is held for a
    // cycle, and a write-back of another domain may take that cycle
    $display("[%0d] Passes of one domain held apart at issue", cycle);
    begin
      int      hold_lines   [3];
      int      hold_domains [3];
      txn_id_t hold_txn     [3];
      int      first_gap;

      hold_lines   = '{15, 31, 32};
      hold_domains = '{1, 1, 2};
      for (int k = 0; k < 3; k++) begin
        hold_modified(k, hold_lines[k], 32'hC0C0_0000);
      end
      hold_issue = 1'b1;
      for (int k = 0; k < 3; k++) begin
        send_request(k, ReqWriteback, hold_lines[k], hold_domains[k], hold_txn[k]);
      end
      count = 0;
      while (count < 3 && cycle < WatchdogCycles) begin
        @(posedge clk);
        count = 0;
        for (int k = 0; k < 3; k++) begin
          if (txn_pulled[k][hold_txn[k]]) count++;
        end
      end
      check(count == 3, $sformatf("hold: %0d write-backs pulled", count));
      while (din_queue.size() != 0) @(posedge clk);
      repeat (4) @(posedge clk);
      @(negedge clk);
      while (frame != 3'd7) @(negedge clk);
      hold_issue = 1'b0;
      for (int k = 0; k < 3; k++) begin
        wait_done(k, hold_txn[k], "hold write-back");
        check(!txn_error[k][hold_txn[k]], "hold write-back: error completion");
        check(llc_valid[hold_lines[k]] && llc_data[hold_lines[k]] == golden[hold_lines[k]],
              "hold write-back: data not in the LLC");
      end
      first_gap = txn_issue[1][hold_txn[1]] - txn_issue[0][hold_txn[0]];
      $display("[%0d] issue cycles %0d, %0d (one domain) and %0d", cycle,
               txn_issue[0][hold_txn[0]], txn_issue[1][hold_txn[1]], txn_issue[2][hold_txn[2]]);
      check(first_gap == 2 || first_gap == -2, $sformatf(
            "hold: write-backs of one domain issued %0d cycles apart, expected 2", first_gap));
    end

    issued = 0;
    for (int kind = 0; kind < 16; kind++) begin
      issued += issues_of_kind[kind];
    end
    check(decode_compares == issued && issued > 0, $sformatf(
          "%0d of %0d passes compared with the decode", decode_compares, issued));
    $display("[%0d] %0d passes agreed with the action decode", cycle, decode_compares);

    if (errors != 0) begin
      $fatal(1, "FAIL %0d checks failed", errors);
    end
    $display("PASS tb_home after %0d cycles", cycle);
    $finish;
  end

endmodule
