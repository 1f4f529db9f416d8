// Lookup-path non-interference testbench

// The stimulus fills packed structs from $urandom and int loop counters
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_lookup_ni;
  import rl_pkg::*;

  localparam rl_cfg_t Cfg = RlCfgProof;
  localparam int unsigned Chunks = llc_chunks(Cfg);
  localparam int unsigned Columns = llc_columns(Cfg);
  localparam int unsigned SetWidth = llc_set_width(Cfg);
  localparam int unsigned AddrBits = SetWidth + 2;
  localparam int unsigned Rounds = 20;
  localparam int unsigned RoundCycles = 2000;
  localparam int unsigned MinHits = 200;
  localparam domain_id_t DomainA = 0;
  localparam domain_id_t DomainB = 1;
  localparam int unsigned WbCountWidth = $clog2(Cfg.WbEntries + 1);

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Harness ports
  logic                                           setup_done;
  mig_op_t                                        setup_op;
  logic                                           a_valid;
  pipe_op_t                                       a_op;
  logic       [1:0]                               b_valid;
  pipe_op_t   [1:0]                               b_op;
  mig_op_t    [1:0]                               b_mig_op;
  mig_line_t  [1:0]                               b_mig_line;
  mig_row_t   [1:0]                               b_mig_wrow;
  line_t                                          a_data;
  line_t      [1:0]                               b_data;
  logic                                           a_binv_avail;
  logic       [1:0]                               b_binv_avail;
  logic       [1:0][WbCountWidth-1:0]             wbb_free;
  logic       [Cfg.NumTrackers-1:0]               a_tracker_active;
  line_addr_t [Cfg.NumTrackers-1:0]               a_tracker_addr;
  logic       [1:0][Cfg.NumTrackers-1:0]          b_tracker_active;
  line_addr_t [1:0][Cfg.NumTrackers-1:0]          b_tracker_addr;
  logic                                           init_done;
  logic                                           setup;
  logic       [1:0]                               a_hit;
  logic       [1:0]                               a_line;

  rl_fv_lookup_ni #(
      .Cfg(Cfg)
  ) u_harness (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .setup_done_i      (setup_done),
      .setup_op_i        (setup_op),
      .a_valid_i         (a_valid),
      .a_op_i            (a_op),
      .b_valid_i         (b_valid),
      .b_op_i            (b_op),
      .b_mig_op_i        (b_mig_op),
      .b_mig_line_i      (b_mig_line),
      .b_mig_wrow_i      (b_mig_wrow),
      .a_data_i          (a_data),
      .b_data_i          (b_data),
      .cut_i             ('0),
      .a_binv_avail_i    (a_binv_avail),
      .b_binv_avail_i    (b_binv_avail),
      .wbb_free_i        (wbb_free),
      .a_tracker_active_i(a_tracker_active),
      .a_tracker_addr_i  (a_tracker_addr),
      .b_tracker_active_i(b_tracker_active),
      .b_tracker_addr_i  (b_tracker_addr),
      .init_done_o       (init_done),
      .setup_o           (setup),
      .a_hit_o           (a_hit),
      .a_line_o          (a_line)
  );

  // Count what the checker compared, and A's first passes turned back by their flag
  int unsigned hits;
  int unsigned lines;
  int unsigned turned_back;

  always @(posedge clk) begin
    if (rst_n) begin
      if (a_hit[0]) hits++;
      if (a_line[0]) lines++;
      if (u_harness.a_stage_q[5] && u_harness.result[0].action.status == ResRecheck) turned_back++;
    end
  end

  // Table requests of the setup phase
  function automatic mig_op_t owner_write(logic sf, int chunk, int column, domain_id_t domain);
    mig_op_t op;
    op = '0;
    op.valid = 1'b1;
    op.kind = MigOwnerWrite;
    op.block_a.sf = sf;
    op.block_a.pchunk = chunk;
    op.block_a.column = column;
    op.owner_a = '{free: 1'b0, domain: domain};
    return op;
  endfunction

  function automatic mig_op_t map_write(tbl_sel_e sel, int slot, int lchunk, int pchunk,
                                        domain_id_t domain);
    mig_op_t    op;
    map_entry_t entry;
    entry = '{valid: 1'b1, group: 2'(lchunk), pchunk: pchunk};
    op = '0;
    op.tbl.valid = 1'b1;
    op.tbl.write = 1'b1;
    op.tbl.sel = sel;
    op.tbl.slot = slot;
    op.tbl.index = lchunk;
    op.tbl.wdata = 16'({domain, entry});
    return op;
  endfunction

  function automatic mig_op_t cam_write(int slot, domain_id_t domain);
    mig_op_t op;
    op = '0;
    op.tbl.valid = 1'b1;
    op.tbl.write = 1'b1;
    op.tbl.sel = TblCam;
    op.tbl.slot = slot;
    op.tbl.wdata = 16'(cam_entry_t'{valid: 1'b1, domain: domain});
    return op;
  endfunction

  // Hold each request for a frame, so that the migration slot takes it once
  task automatic issue(mig_op_t op);
    setup_op <= op;
    repeat (FrameSlots) @(posedge clk);
  endtask

  // Give A column 0 and B column 1 of every chunk, with B's map rotated by one chunk
  task automatic set_tables();
    for (int array = 0; array < 2; array++) begin
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        issue(owner_write(array == 1, chunk, 0, DomainA));
        issue(owner_write(array == 1, chunk, 1, DomainB));
      end
    end
    for (int lchunk = 0; lchunk < Chunks; lchunk++) begin
      issue(map_write(TblLlcMap, 0, lchunk, lchunk, DomainA));
      issue(map_write(TblSfMap, 0, lchunk, lchunk, DomainA));
      issue(map_write(TblLlcMap, 1, lchunk, (lchunk + 1) % Chunks, DomainB));
      issue(map_write(TblSfMap, 1, lchunk, (lchunk + 1) % Chunks, DomainB));
    end
    issue(cam_write(0, DomainA));
    issue(cam_write(1, DomainB));
    setup_op <= '0;
  endtask

  function automatic pipe_op_t random_op(domain_id_t domain);
    pipe_op_t op;
    op = '0;
    op.kind = pipe_kind_e'($urandom_range(int'(PopFlushData), int'(PopRead)));
    op.id = $urandom;
    op.req = req_op_e'($urandom_range(3));
    op.addr = $urandom_range((1 << AddrBits) - 1);
    op.domain = domain;
    op.core = $urandom_range(Cfg.NumCores - 1);
    op.txn = $urandom;
    op.first = $urandom_range(1);
    op.recheck = $urandom_range(3) == 0;
    op.books_data = 1'b1;
    op.books_room = pass_books_room(op.kind, op.req);
    op.dirty = 1'($urandom_range(1));
    op.data_src = data_src_e'($urandom_range(int'(DataSrcBinv), int'(DataSrcTracker)));
    op.flags = 8'($urandom) & 8'hfe;
    return op;
  endfunction

  // Operations of B in its own slot and blocks: table reads, row reads, close and open
  function automatic mig_op_t random_b_mig();
    mig_op_t op;
    op = '0;
    case ($urandom_range(7))
      0: begin
        op.tbl.valid = 1'b1;
        op.tbl.sel = tbl_sel_e'($urandom_range(int'(TblSfOwner)));
        op.tbl.slot = 1;
        op.tbl.index = $urandom_range(Chunks - 1);
        op.tbl.column = 1;
      end
      1: begin
        op.valid = 1'b1;
        op.kind = MigRowRead;
        op.sf = $urandom_range(1);
        op.set = $urandom_range(Cfg.LlcSets - 1);
        op.way_mask = way_mask_t'(((1 << Cfg.ColumnWays) - 1) << Cfg.ColumnWays);
        op.domain = DomainB;
      end
      2, 3: begin
        op.valid = 1'b1;
        op.kind = ($urandom_range(1) != 0) ? MigClose : MigOpen;
        op.domain = DomainB;
        op.block_a.sf = $urandom_range(1);
        op.block_a.pchunk = $urandom_range(Chunks - 1);
        op.block_a.column = 1;
      end
      4: begin
        op = map_write($urandom_range(1) ? TblLlcMap : TblSfMap, 1, $urandom_range(Chunks - 1),
                       $urandom_range(Chunks - 1), DomainB);
      end
      default: op = '0;
    endcase
    return op;
  endfunction

  // Hold each copy's write-back buffer entries from its victim pushes until a random drain
  logic [1:0][WbCountWidth-1:0] wbb_held;

  for (genvar copy = 0; copy < 2; copy++) begin : g_wbb
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wbb_held[copy] <= '0;
      end else begin
        wbb_held[copy] <= wbb_held[copy] + WbCountWidth'(u_harness.vwb_valid[copy])
            - WbCountWidth'((wbb_held[copy] != 0) && ($urandom_range(3) == 0));
      end
    end

    assign wbb_free[copy] = WbCountWidth'(Cfg.WbEntries) - wbb_held[copy];
  end

  // Start at most one tracker a cycle, on a line that no active tracker holds, and keep its line
  // until it ends. The harness switches between A's and B's trackers at P4, and the filter's
  // tracker checks hold only while both answer alike, so every copy sees the same trackers.
  logic       [Cfg.NumTrackers-1:0] tracker_active;
  line_addr_t [Cfg.NumTrackers-1:0] tracker_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_active <= '0;
      tracker_addr   <= '0;
    end else begin
      logic       started;
      line_addr_t addr;
      started = 1'b0;
      for (int tracker = 0; tracker < Cfg.NumTrackers; tracker++) begin
        if (tracker_active[tracker]) begin
          if ($urandom_range(7) == 0) tracker_active[tracker] <= 1'b0;
        end else if (!started && ($urandom_range(3) == 0)) begin
          addr = $urandom_range((1 << AddrBits) - 1);
          started = 1'b1;
          for (int other = 0; other < Cfg.NumTrackers; other++) begin
            if (tracker_active[other] && (tracker_addr[other] == addr)) started = 1'b0;
          end
          if (started) begin
            tracker_active[tracker] <= 1'b1;
            tracker_addr[tracker]   <= addr;
          end
        end
      end
    end
  end

  assign a_tracker_active = tracker_active;
  assign a_tracker_addr = tracker_addr;
  assign b_tracker_active = {2{tracker_active}};
  assign b_tracker_addr = {2{tracker_addr}};

  // Drive A's passes into both copies and B's passes of every kind into each. B's dirty victims
  // and reads fill and delay the write queue and the write-back buffer differently in the copies.
  always @(posedge clk) begin
    a_valid <= $urandom_range(2) == 0;
    a_op <= random_op(DomainA);
    a_data <= line_t'($urandom);
    a_binv_avail <= $urandom_range(3) != 0;
    for (int copy = 0; copy < 2; copy++) begin
      b_valid[copy] <= $urandom_range(3) != 0;
      b_op[copy] <= random_op(DomainB);
      b_data[copy] <= line_t'($urandom);
      b_binv_avail[copy] <= $urandom_range(3) != 0;
      b_mig_op[copy] <= random_b_mig();
      b_mig_line[copy] <= '0;
      b_mig_wrow[copy] <= '0;
    end
  end

  initial begin
    setup_done = 1'b0;
    setup_op   = '0;
    hits       = 0;
    lines      = 0;
    turned_back = 0;

    for (int round = 0; round < Rounds; round++) begin
      // Reset and set the tables
      rst_n      = 1'b0;
      setup_done = 1'b0;
      repeat (2) @(posedge clk);
      rst_n = 1'b1;
      wait (init_done);
      @(posedge clk);
      set_tables();
      setup_done <= 1'b1;
      @(posedge clk);

      // Run traffic for the whole round with the checker on
      repeat (RoundCycles) @(posedge clk);
      $display("tb_lookup_ni: round %0d, %0d hits and %0d lines of A compared, %0d passes of A turned back",
               round, hits, lines, turned_back);
    end

    if (hits < MinHits || lines == 0 || turned_back == 0) begin
      $error("tb_lookup_ni: too few hits (%0d), lines (%0d) or turned-back passes (%0d) of A",
             hits, lines, turned_back);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
