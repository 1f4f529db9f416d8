// Tag pipeline unit testbench

`ifndef TB_CFG
`define TB_CFG rl_pkg::RlCfgLarge
`endif

// The model works in int arithmetic on the narrower packed fields, its functions take whole
// structs and read the fields they check, and the monitors fill associative arrays and queues,
// which take no nonblocking assignment. The reset is sampled by the monitors as well.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */

module tb_tag_pipe;
  import rl_pkg::*;

  localparam rl_cfg_t Cfg = `TB_CFG;
  localparam int unsigned WbCountWidth = $clog2(Cfg.WbEntries + 1);
  localparam int unsigned SetWidth = llc_set_width(Cfg);
  localparam int unsigned OffsetWidth = offset_width(Cfg);
  localparam int unsigned EntryWidth = llc_entry_width(Cfg);
  localparam int unsigned CodeWidth = EntryWidth + rl_secded_pkg::secded_check_width(EntryWidth);
  localparam int unsigned Ways = Cfg.LlcWays;
  localparam int unsigned ColumnWays = Cfg.ColumnWays;
  localparam int unsigned WatchdogCycles = 200000;

  // A read hit's line is at the mesh port one cycle before its first beat
  localparam int unsigned DataCycle = ReadHitLatency - 1;

  // Domains, slots and chunks of the test
  localparam int unsigned DomainA = 1;
  localparam int unsigned DomainB = 2;
  localparam int unsigned SlotA = 0;
  localparam int unsigned SlotB = 1;
  localparam int unsigned ChunkShared = 5;
  localparam int unsigned ChunkSingle = 9;

  logic clk;
  logic rst_n = 1'b0;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_tag_pipe: watchdog expired at cycle %0d", cycle);
    end
  end

  // DUT ports
  logic                            init_done;
  logic                            op_valid = 1'b0;
  pipe_op_t                        op = '0;
  logic                            op_ready;
  logic         [             2:0] frame_count;
  logic                            room;
  logic                            result_valid;
  pipe_result_t                    result;
  logic                            lbuf_rd_en;
  home_id_t                        lbuf_rd_id;
  line_t                           lbuf_rd_data;
  logic                            wq_done_valid;
  home_id_t                        wq_done_id;
  mig_op_t                         mig_op;
  mig_line_t                       mig_line_in;
  logic                            mig_row_valid;
  mig_row_t                        mig_row;
  logic                            mig_line_valid;
  mig_line_t                       mig_line_out;
  tbl_rsp_t                        tbl_rsp;
  logic                            commit;
  bit                              reopen_seen = 1'b0;
  int unsigned                     reopen_cycle;
  owner_entry_t [  MaxColumns-1:0] owner_query_row;
  cam_entry_t   [Cfg.NumSlots-1:0] cam_entries;
  logic                            llc_blocks_closed;
  logic                            sf_blocks_closed;
  logic                            unbook;
  logic                            dout_valid;
  dout_line_t                      dout;
  logic                            vwb_valid;
  mem_wr_req_t                     vwb;
  logic                            binv_push_valid;
  binv_push_t                      binv_push;
  prof_event_t                     prof_event;
  err_event_t                      err_tag;
  err_event_t                      err_sf;
  err_event_t                      err_data;
  logic       [Cfg.NumTrackers-1:0] tracker_active = '0;
  line_addr_t [Cfg.NumTrackers-1:0] tracker_addr = '0;

  rl_tag_pipe #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .init_done_o        (init_done),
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
      .mig_line_i         (mig_line_in),
      .mig_wrow_i         ('0),
      .mig_row_valid_o    (mig_row_valid),
      .mig_row_o          (mig_row),
      .mig_line_valid_o   (mig_line_valid),
      .mig_line_o         (mig_line_out),
      .tbl_rsp_o          (tbl_rsp),
      .commit_o           (commit),
      .owner_query_chunk_i(chunk_idx_t'(ChunkShared)),
      .owner_query_sf_i   (1'b0),
      .owner_query_row_o  (owner_query_row),
      .cam_entries_o      (cam_entries),
      .llc_blocks_closed_o(llc_blocks_closed),
      .sf_blocks_closed_o (sf_blocks_closed),
      .unbook_o           (unbook),
      .dout_valid_o       (dout_valid),
      .dout_o             (dout),
      .vwb_valid_o        (vwb_valid),
      .vwb_o              (vwb),
      .wbb_free_i         (WbCountWidth'(Cfg.WbEntries)),
      .binv_push_valid_o  (binv_push_valid),
      .binv_push_o        (binv_push),
      .binv_avail_i       (1'b1),
      .binv_push_id_i     ('0),
      .tracker_active_i   (tracker_active),
      .tracker_addr_i     (tracker_addr),
      .prof_event_o       (prof_event),
      .err_tag_o          (err_tag),
      .err_sf_o           (err_sf),
      .err_data_o         (err_data)
  );

  // ---------------------------------------------------------------------------
  // Reference model of the tables, the tag array and the data
  // ---------------------------------------------------------------------------

  typedef struct {
    bit          valid;
    bit          dirty;
    int unsigned lchunk;
    longint      tag;
    line_t       data;
  } model_way_t;

  model_way_t  model_tags   [int unsigned][int unsigned];
  int          model_owner  [int unsigned][int unsigned];
  int          model_map    [int unsigned][int unsigned];
  line_t       lbuf         [home_id_t];
  int unsigned failures = 0;
  int unsigned checks = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("tb_tag_pipe: cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic line_addr_t make_addr(longint tag, int unsigned lchunk, int unsigned offset);
    return line_addr_t'((tag << SetWidth) | (longint'(lchunk) << OffsetWidth) | offset);
  endfunction

  function automatic int unsigned addr_offset(line_addr_t addr);
    return int'(addr) % Cfg.BlockSets;
  endfunction

  function automatic int unsigned addr_lchunk(line_addr_t addr);
    return int'(addr >> OffsetWidth) % (Cfg.LlcSets / Cfg.BlockSets);
  endfunction

  function automatic longint addr_tag(line_addr_t addr);
    return longint'(addr >> SetWidth);
  endfunction

  function automatic int unsigned model_set(domain_id_t domain, line_addr_t addr);
    return model_map[domain][addr_lchunk(addr)] * Cfg.BlockSets + addr_offset(addr);
  endfunction

  function automatic bit model_owned(domain_id_t domain, int unsigned set, int unsigned way);
    int unsigned chunk;
    int unsigned column;
    chunk  = set / Cfg.BlockSets;
    column = way / ColumnWays;
    return model_owner.exists(
        chunk
    ) && model_owner[chunk].exists(
        column
    ) && model_owner[chunk][column] == int'(domain);
  endfunction

  function automatic model_way_t model_entry(int unsigned set, int unsigned way);
    model_way_t empty;
    empty = '{valid: 1'b0, dirty: 1'b0, lchunk: 0, tag: 0, data: '0};
    if (model_tags.exists(set) && model_tags[set].exists(way)) begin
      return model_tags[set][way];
    end
    return empty;
  endfunction

  // Hit way of a line, or -1
  function automatic int model_lookup(domain_id_t domain, line_addr_t addr);
    int unsigned set;
    model_way_t  entry;
    set = model_set(domain, addr);
    for (int unsigned way = 0; way < Ways; way++) begin
      entry = model_entry(set, way);
      if (model_owned(
              domain, set, way
          ) && entry.valid && entry.tag == addr_tag(
              addr
          ) && entry.lchunk == addr_lchunk(
              addr
          )) begin
        return way;
      end
    end
    return -1;
  endfunction

  // Lowest invalid owned way, or -1
  function automatic int model_free_way(domain_id_t domain, int unsigned set);
    for (int unsigned way = 0; way < Ways; way++) begin
      if (model_owned(domain, set, way) && !model_entry(set, way).valid) begin
        return way;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  pipe_result_t        results         [home_id_t];
  int unsigned         result_cycle    [home_id_t];
  int unsigned         unbook_cycle    [int unsigned];
  home_id_t            dout_expect     [int unsigned];
  line_t               dout_data       [int unsigned];
  int unsigned         wq_done_seen    [home_id_t];
  int unsigned         issue_cycles    [home_id_t];
  int unsigned         bubbles;
  int unsigned         victim_forwards = 0;
  mig_row_t            rows            [        $];
  mig_line_t           moved_lines     [        $];
  err_event_t          tag_errors      [        $];
  mem_wr_req_t         victims         [        $];
  mem_wr_req_t         victims_expected[        $];
  logic         [15:0] table_reads     [        $];
  prof_event_t         profile_events  [int unsigned];

  // Line buffers answer one cycle after the read; outputs before the first reset mean nothing
  always @(posedge clk) begin
    if (rst_n && lbuf_rd_en) begin
      check(lbuf.exists(lbuf_rd_id), $sformatf("line-buffer read of unknown id %0d", lbuf_rd_id));
      lbuf_rd_data <= lbuf.exists(lbuf_rd_id) ? lbuf[lbuf_rd_id] : '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      results[result.op.id] = result;
      result_cycle[result.op.id] = cycle;
    end
    if (rst_n && unbook) begin
      unbook_cycle[cycle] = 1;
    end
    if (rst_n && wq_done_valid) begin
      wq_done_seen[wq_done_id] = cycle;
    end
    if (rst_n && mig_row_valid) begin
      rows.push_back(mig_row);
    end
    if (rst_n && mig_line_valid) begin
      moved_lines.push_back(mig_line_out);
    end
    if (rst_n && err_tag.valid) begin
      tag_errors.push_back(err_tag);
    end
    if (rst_n && vwb_valid) begin
      victims.push_back(vwb);
    end

    // Count victim reads that find their way's write still queued
    if (rst_n && u_dut.u_data.rd_valid_i && !u_dut.u_data.rd_core_i && !u_dut.u_data.rd_take_i
        && u_dut.u_data.rd_forward) begin
      victim_forwards++;
    end
    if (rst_n && tbl_rsp.valid) begin
      check(!tbl_rsp.error, "table access refused");
      table_reads.push_back(tbl_rsp.rdata);
    end
    if (rst_n && prof_event.valid) begin
      profile_events[cycle] = prof_event;
    end

    // The migration slot never takes a home pass, and an empty request slot is a bubble
    if (rst_n && init_done) begin
      check(!(op_ready && frame_count == 3'd7), "op_ready in the migration slot");
      if (!op_ready && frame_count != 3'd7) begin
        bubbles++;
      end
    end

    // Nothing in these tests commits or damages data
    if (rst_n) begin
      check(
          !binv_push_valid || (result_valid && result.op.domain == binv_push.domain
            && !binv_push.reserve),
          "back-invalidation push without its pass");
      check(!err_sf.valid, "unexpected filter error event");
      check(!err_data.valid, "unexpected data error event");
      check(!commit || (reopen_seen && cycle == reopen_cycle + 5), "unexpected commit");
      check(commit || !(reopen_seen && cycle == reopen_cycle + 5), "missing reopen pulse");
    end

    // Every line must arrive exactly when a read hit expects it
    if (rst_n && dout_valid) begin
      check(dout_expect.exists(cycle), $sformatf("unexpected read data (home id %0d)", dout.home_id
            ));
      if (dout_expect.exists(cycle)) begin
        check(dout.home_id == home_id_t'(dout_expect[cycle]), "read data for the wrong pass");
        check(dout.data == dout_data[cycle], $sformatf("read data of pass %0d differs", dout.home_id
              ));
        check(!dout.poison, "read data poisoned");
        check(
            dout.txn == txn_id_t'(dout.home_id) && dout.core == core_id_t'(1)
              && dout.state == MesiE,
            "completion fields of the read data");
        dout_expect.delete(cycle);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  mig_op_t mig_queue[$];
  line_t mig_line_next = '0;
  int unsigned mig_cycle;
  int unsigned next_id = 1;

  // Hand a migration operation to each migration slot
  always @(negedge clk) begin
    if (frame_count == 3'd7 && mig_queue.size() != 0) begin
      mig_op = mig_queue.pop_front();
      mig_cycle = cycle;
      if (mig_op.kind inside {MigCommit, MigOpen, MigOwnerWrite}) begin
        reopen_seen  = 1'b1;
        reopen_cycle = cycle;
      end
      if (mig_op.kind == MigMoveWrite) begin
        mig_line_in = mig_line_next;
      end
    end else begin
      mig_op = '0;
    end
  end


  task automatic run_mig(input mig_op_t mig);
    mig.valid = 1'b1;
    mig_queue.push_back(mig);
    while (mig_queue.size() != 0) @(negedge clk);
    repeat (8) @(negedge clk);
  endtask

  task automatic tbl_write(input tbl_sel_e sel, input int unsigned slot, input int unsigned index,
                           input logic [15:0] wdata);
    mig_op_t mig;
    mig = '0;
    mig.kind = MigNone;
    mig.tbl.valid = 1'b1;
    mig.tbl.write = 1'b1;
    mig.tbl.sel = sel;
    mig.tbl.slot = slot_id_t'(slot);
    mig.tbl.index = chunk_idx_t'(index);
    mig.tbl.wdata = wdata;
    run_mig(mig);
  endtask

  task automatic set_owner(input logic sf, input int unsigned chunk, input int unsigned column,
                           input int unsigned domain);
    mig_op_t mig;
    mig = '0;
    mig.kind = MigClose;
    mig.block_a = '{sf: sf, pchunk: chunk_idx_t'(chunk), column: column_idx_t'(column)};
    run_mig(mig);
    mig.kind = MigOwnerWrite;
    mig.owner_a = '{free: 1'b0, domain: domain_id_t'(domain)};
    run_mig(mig);
    if (!sf) begin
      model_owner[chunk][column] = domain;
    end
  endtask

  task automatic set_map(input int unsigned slot, input int unsigned domain,
                         input int unsigned lchunk, input int unsigned pchunk);
    map_entry_t entry;
    entry = '{valid: 1'b1, group: 2'd0, pchunk: chunk_idx_t'(pchunk)};
    tbl_write(TblLlcMap, slot, lchunk, {6'(domain), 10'(entry)});
    tbl_write(TblSfMap, slot, lchunk, {6'(domain), 10'(entry)});
    model_map[domain][lchunk] = pchunk;
  endtask

  function automatic pipe_op_t make_op(pipe_kind_e kind, int unsigned domain, line_addr_t addr);
    pipe_op_t result_op;
    result_op = '0;
    result_op.valid = 1'b1;
    result_op.kind = kind;
    result_op.id = home_id_t'(next_id);
    result_op.req = ReqRdShared;
    result_op.addr = addr;
    result_op.domain = domain_id_t'(domain);
    result_op.core = core_id_t'(1);
    result_op.txn = txn_id_t'(next_id);
    result_op.first = (kind == PopRead);
    result_op.books_data = (kind == PopRead);
    result_op.books_room = pass_books_room(kind, ReqRdShared);
    result_op.dirty = (kind == PopSnoopData);
    result_op.data_src = (kind == PopRead) ? DataSrcNone : DataSrcTracker;
    next_id = (next_id % 120) + 1;
    return result_op;
  endfunction

  // Pass issued in the last cycle, for the home's rule that a pass never follows one of its own
  // domain in the next cycle
  int unsigned last_issue_cycle = 0;
  domain_id_t  last_issue_domain;
  int unsigned issues_held = 0;

  function automatic bit held_back(pipe_op_t issued);
    return last_issue_cycle != 0 && last_issue_cycle + 1 == cycle
        && last_issue_domain == issued.domain;
  endfunction

  // Offer an operation in this cycle, which must be a request slot. A pass that can place a line
  // waits for buffer room, and a pass of the last cycle's domain waits a cycle, as the home would
  // make them.
  task automatic issue_now(input pipe_op_t issued, output int unsigned issue_cycle);
    bit waited;
    waited = 1'b0;
    while (held_back(issued) || (issued.books_room && !(room && op_ready))
           || (waited && !op_ready)) begin
      if (held_back(issued)) issues_held++;
      waited = 1'b1;
      @(negedge clk);
    end
    check(op_ready, $sformatf("op_ready low at frame count %0d", frame_count));
    op = issued;
    op_valid = 1'b1;
    issue_cycle = cycle;
    issue_cycles[issued.id] = cycle;
    last_issue_cycle = cycle;
    last_issue_domain = issued.domain;
    results.delete(issued.id);
    wq_done_seen.delete(issued.id);
    @(negedge clk);
    op_valid = 1'b0;
    op = '0;
  endtask

  task automatic wait_count(input int unsigned count);
    while (!(frame_count == 3'(count) && op_ready)) @(negedge clk);
  endtask

  task automatic wait_result(input home_id_t id);
    int unsigned waited = 0;
    while (!results.exists(
        id
    )) begin
      @(negedge clk);
      waited++;
      if (waited > 20) $fatal(1, "tb_tag_pipe: no result for pass %0d", id);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected behaviour of each pass
  // ---------------------------------------------------------------------------

  // Read: a hit sends the line at P8, a miss releases its booking at P4
  task automatic expect_read(input pipe_op_t issued, input int unsigned issue_cycle);
    int way;
    int unsigned set;
    set = model_set(issued.domain, issued.addr);
    way = model_lookup(issued.domain, issued.addr);
    if (way >= 0) begin
      dout_expect[issue_cycle+DataCycle] = issued.id;
      dout_data[issue_cycle+DataCycle]   = model_tags[set][way].data;
    end
  endtask

  task automatic check_read(input pipe_op_t issued, input int unsigned issue_cycle,
                            input bit expect_hit, input res_status_e status);
    pipe_result_t got;
    wait_result(issued.id);
    got = results[issued.id];
    check(got.lookup.llc_hit == expect_hit, $sformatf(
          "pass %0d: hit %0b, model %0b", issued.id, got.lookup.llc_hit, expect_hit));
    check(got.action.status == status, $sformatf(
          "pass %0d: status %s, expected %s (filter hit %0b, victim ok %0b valid %0b way %0d)",
          issued.id,
          got.action.status.name(),
          status.name(),
          got.lookup.sf_hit,
          got.lookup.sf_victim_ok,
          got.lookup.sf_victim_valid,
          got.lookup.sf_victim_way
          ));
    check(result_cycle[issued.id] == issue_cycle + 5, "result not at P5");
    if (status < ResErrSlot) begin
      check(profile_events.exists(issue_cycle + 5
            ) && profile_events[issue_cycle+5].miss == !expect_hit &&
                profile_events[issue_cycle+5].domain == issued.domain,
            "profile event of the read");
    end else begin
      check(!profile_events.exists(issue_cycle + 5), "profile event of a refused read");
    end
    if (expect_hit) begin
      check(!unbook_cycle.exists(issue_cycle + 4), "read hit released its booking");
    end else begin
      check(unbook_cycle.exists(issue_cycle + 4), "read miss kept its booking past P4");
    end
  endtask

  // Data write (fill or snooped dirty data): place it as the model says
  task automatic check_write(input pipe_op_t issued, input bit expect_hit);
    pipe_result_t got;
    int unsigned set;
    int way;
    int free_way;
    model_way_t victim;
    wait_result(issued.id);
    got = results[issued.id];
    check(result_cycle[issued.id] == issue_cycles[issued.id] + 5, "result not at P5");
    set = model_set(issued.domain, issued.addr);
    way = model_lookup(issued.domain, issued.addr);
    check((way >= 0) == expect_hit, $sformatf(
          "pass %0d: model hit %0b, test expects %0b", issued.id, way >= 0, expect_hit));
    check(got.lookup.llc_hit == (way >= 0), $sformatf(
          "pass %0d: hit %0b, model %0b", issued.id, got.lookup.llc_hit, way >= 0));
    check(got.action.status == ResDone, $sformatf(
          "pass %0d: status %s", issued.id, got.action.status.name()));
    if (way >= 0) begin
      check(got.lookup.llc_hit_way == way_idx_t'(way), "hit in the wrong way");
    end else begin
      way = int'(got.lookup.llc_victim_way);
      free_way = model_free_way(issued.domain, set);
      check(model_owned(issued.domain, set, way), $sformatf(
            "pass %0d: victim way %0d outside the domain's columns", issued.id, way));
      if (free_way >= 0) begin
        check(way == free_way, $sformatf(
              "pass %0d: victim way %0d, lowest free owned way %0d", issued.id, way, free_way));
      end
      victim = model_entry(set, way);
      check(got.lookup.llc_victim_valid == victim.valid, "victim valid differs from the model");
      if (victim.valid && victim.dirty) begin
        check(got.action.victim_wb, "dirty victim not written back");
        victims_expected.push_back('{
                                   addr: make_addr(victim.tag, victim.lchunk, set % Cfg.BlockSets),
                                   domain: issued.domain, poison: 1'b0, data: victim.data});
      end
    end
    if (got.action.status == ResDone) begin
      model_tags[set][way] = '{
          valid: 1'b1,
          dirty: (way >= 0 && model_entry(set, way).dirty) || issued.dirty,
          lchunk: addr_lchunk(issued.addr),
          tag: addr_tag(issued.addr),
          data: lbuf[issued.id]
      };
    end
  endtask


  task automatic check_victims();
    repeat (4) @(negedge clk);
    check(victims.size() == victims_expected.size(), $sformatf(
          "%0d victim write-backs, model %0d", victims.size(), victims_expected.size()));
    while (victims.size() != 0 && victims_expected.size() != 0) begin
      mem_wr_req_t got;
      mem_wr_req_t want;
      got  = victims.pop_front();
      want = victims_expected.pop_front();
      check(got.addr == want.addr && got.data == want.data && !got.poison, $sformatf(
            "victim write-back %h differs from the model %h", got.addr, want.addr));
    end
    victims.delete();
    victims_expected.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Scenario tasks
  // ---------------------------------------------------------------------------

  function automatic line_t random_line();
    line_t value;
    for (int word = 0; word < LineWidth / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    return value;
  endfunction

  task automatic write_line(input pipe_kind_e kind, input int unsigned domain,
                            input line_addr_t addr, input bit expect_hit);
    pipe_op_t issued;
    int unsigned issue_cycle;
    issued = make_op(kind, domain, addr);
    lbuf[issued.id] = random_line();
    wait_count(0);
    issue_now(issued, issue_cycle);
    check_write(issued, expect_hit);
  endtask

  task automatic read_line(input int unsigned domain, input line_addr_t addr, input bit expect_hit,
                           input res_status_e status);
    pipe_op_t issued;
    int unsigned issue_cycle;
    issued = make_op(PopRead, domain, addr);
    check((model_lookup(domain, addr) >= 0) == expect_hit, $sformatf(
          "model hit %0b, test expects %0b", model_lookup(domain, addr) >= 0, expect_hit));
    wait_count(0);
    issue_now(issued, issue_cycle);
    expect_read(issued, issue_cycle);
    check_read(issued, issue_cycle, expect_hit, status);
  endtask

  function automatic logic [CodeWidth-1:0] tag_code(int unsigned set, int unsigned way);
    return u_dut.u_llc.u_tag_ram.g_behavioral.memory[set][way*CodeWidth+:CodeWidth];
  endfunction

  task automatic flip_tag_bits(input int unsigned set, input int unsigned way,
                               input logic [CodeWidth-1:0] flips);
    u_dut.u_llc.u_tag_ram.g_behavioral.memory[set][way*CodeWidth+:CodeWidth] = tag_code(
        set, way
    ) ^ flips;
  endtask

  // Replacement rows of the LLC, one three-bit tree a column
  typedef logic [2:0] plru_tree_t;
  typedef plru_tree_t [Ways/ColumnWays-1:0] plru_row_t;

  function automatic plru_row_t plru_row(int unsigned set);
    return u_dut.u_llc.u_repl.u_plru_ram.g_behavioral.memory[set];
  endfunction

  // Point the root and the touched half's node away from the touched way of a four-way column
  function automatic plru_tree_t plru_touched(plru_tree_t tree, int unsigned way);
    plru_tree_t result;
    result = tree;
    result[0] = !way[1];
    if (way[1]) result[2] = !way[0];
    else result[1] = !way[0];
    return result;
  endfunction

  function automatic bit tag_entry_valid(int unsigned set, int unsigned way);
    return tag_code(set, way)[EntryWidth-1];
  endfunction

  function automatic bit tag_entry_dirty(int unsigned set, int unsigned way);
    return tag_code(set, way)[EntryWidth-2];
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  int unsigned offset;
  int unsigned set_a;
  longint      tag_base;

  // Direct writes that hit, of domain B at offset 7 for an odd index and of A at offset 8 for an
  // even one, so that fillers one cycle apart are never held
  function automatic pipe_op_t filler(int unsigned index);
    line_addr_t addr;
    addr = make_addr(tag_base + 2 * ((index / 2) % (2 * ColumnWays)), 0, (index % 2) ? 7 : 8);
    return make_op(PopSnoopData, (index % 2) ? DomainB : DomainA, addr);
  endfunction

  initial begin
    $display("tb_tag_pipe: %0d sets, %0d ways, %0d domains", Cfg.LlcSets, Ways, Cfg.NumDomains);
    mig_op = '0;
    mig_line_in = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Initialization sweep
    while (!init_done) @(negedge clk);
    $display("tb_tag_pipe: initialization done at cycle %0d", cycle);
    check(!op_ready || frame_count != 3'd7, "op_ready in the migration slot");

    // Tables: A owns columns 0 and 1 of the shared chunk and all of its own chunk's column 0,
    // B owns columns 2 and 3 of the shared chunk
    $display("tb_tag_pipe: writing owners, maps and domain slots");
    for (int unsigned sf = 0; sf < 2; sf++) begin
      set_owner(sf[0], ChunkShared, 0, DomainA);
      set_owner(sf[0], ChunkShared, 1, DomainA);
      set_owner(sf[0], ChunkShared, 2, DomainB);
      set_owner(sf[0], ChunkShared, 3, DomainB);
      set_owner(sf[0], ChunkSingle, 0, DomainA);
    end
    set_map(SlotA, DomainA, 0, ChunkShared);
    set_map(SlotA, DomainA, 1, ChunkSingle);
    set_map(SlotB, DomainB, 0, ChunkShared);
    tbl_write(TblCam, SlotA, 0, 16'({1'b1, 6'(DomainA)}));
    tbl_write(TblCam, SlotB, 0, 16'({1'b1, 6'(DomainB)}));
    check(cam_entries[SlotA].valid && cam_entries[SlotA].domain == domain_id_t'(DomainA),
          "CAM entry of domain A");
    for (int unsigned column = 0; column < MaxColumns; column++) begin
      int unsigned owner;
      owner = (column < 2) ? DomainA : DomainB;
      check(!owner_query_row[column].free && owner_query_row[column].domain == domain_id_t'(owner),
            $sformatf("owner query of column %0d", column));
    end
    check(!llc_blocks_closed && !sf_blocks_closed, "a block stayed closed after the owner writes");

    // Read the map entry back through the register-port access
    begin
      mig_op_t mig;
      map_entry_t entry;
      mig = '0;
      mig.valid = 1'b1;
      mig.kind = MigNone;
      mig.tbl = '{
          valid: 1'b1,
          write: 1'b0,
          sel: TblLlcMap,
          slot: slot_id_t'(SlotB),
          index: '0,
          column: '0,
          wdata: '0
      };
      table_reads.delete();
      run_mig(mig);
      entry = map_entry_t'(table_reads.size() == 1 ? table_reads[0][$bits(map_entry_t)-1:0] : '0);
      check(entry.valid && entry.pchunk == chunk_idx_t'(ChunkShared), "map entry read back");
    end

    // Miss, fill, hit
    $display("tb_tag_pipe: miss, fill and read-hit latency");
    offset   = 3;
    tag_base = 64'h100;
    read_line(DomainA, make_addr(tag_base, 0, offset), 1'b0, ResMiss);
    write_line(PopFill, DomainA, make_addr(tag_base, 0, offset), 1'b0);
    read_line(DomainA, make_addr(tag_base, 0, offset), 1'b1, ResDataSent);
    read_line(DomainB, make_addr(tag_base, 0, offset), 1'b0, ResMiss);

    // Flagged first passes are turned back ahead of a hit, a write and a missing slot, with no
    // data, no write and no profile event, and a read's booking is released at P4
    $display("tb_tag_pipe: flagged first passes turned back");
    begin
      pipe_op_t flagged[3];
      int unsigned issue_cycle[3];
      pipe_action_t expected;
      flagged[0] = make_op(PopRead, DomainA, make_addr(tag_base, 0, offset));
      flagged[1] = make_op(PopWriteback, DomainA, make_addr(tag_base, 0, offset));
      flagged[2] = make_op(PopRead, 5, make_addr(tag_base, 0, offset));
      flagged[1].first = 1'b1;
      lbuf[flagged[1].id] = random_line();
      for (int k = 0; k < 3; k++) begin
        flagged[k].recheck = 1'b1;
        wait_count(0);
        issue_now(flagged[k], issue_cycle[k]);
        wait_result(flagged[k].id);
        check(results[flagged[k].id].action.status == ResRecheck, $sformatf(
              "flagged %s: status %s", flagged[k].kind.name(),
              results[flagged[k].id].action.status.name()));
        expected = '0;
        expected.status = ResRecheck;
        expected.release_booking = flagged[k].books_data;
        check(results[flagged[k].id].action == expected, $sformatf(
              "flagged %s: action beside the status", flagged[k].kind.name()));
        check(!profile_events.exists(issue_cycle[k] + 5), "profile event of a flagged pass");
        check(unbook_cycle.exists(issue_cycle[k] + 4) == flagged[k].books_data,
              "booking of a flagged pass");
      end
    end
    read_line(DomainA, make_addr(tag_base, 0, offset), 1'b1, ResDataSent);

    // Same-set passes of one domain one, two and three cycles apart. The pass one cycle behind is
    // held for a cycle at issue.
    $display("tb_tag_pipe: bypass between same-set passes");
    for (int unsigned gap = 1; gap <= 3; gap++) begin
      pipe_op_t fill_op;
      pipe_op_t read_op;
      int unsigned fill_cycle;
      int unsigned read_cycle;
      int unsigned held_before;
      line_addr_t addr;
      addr = make_addr(tag_base + 2 * gap, 0, offset);
      fill_op = make_op(PopFill, DomainA, addr);
      lbuf[fill_op.id] = random_line();
      read_op = make_op(PopRead, DomainA, addr);
      wait_count(0);
      issue_now(fill_op, fill_cycle);
      repeat (gap - 1) @(negedge clk);
      held_before = issues_held;
      issue_now(read_op, read_cycle);
      check(read_cycle == fill_cycle + ((gap == 1) ? 2 : gap), $sformatf(
            "read %0d cycles behind the fill, expected %0d", read_cycle - fill_cycle,
            (gap == 1) ? 2 : gap));
      check((issues_held != held_before) == (gap == 1), "hold of the pass one cycle behind");
      dout_expect[read_cycle+DataCycle] = read_op.id;
      dout_data[read_cycle+DataCycle]   = lbuf[fill_op.id];
      check_write(fill_op, 1'b0);
      check_read(read_op, read_cycle, 1'b1, ResDataSent);
    end

    // Passes of two domains on one physical set in adjacent cycles: each lookup sees only its own
    // ways, and the whole-row writes at P5 keep the other domain's line
    $display("tb_tag_pipe: adjacent passes of two domains on one set");
    begin
      pipe_op_t fill_a;
      pipe_op_t fill_b;
      pipe_op_t read_a;
      int unsigned cycle_a;
      int unsigned cycle_b;
      int unsigned set;
      int unsigned way_a;
      int unsigned way_b;
      plru_row_t plru_before;
      plru_row_t plru_after;
      fill_a = make_op(PopFill, DomainA, make_addr(tag_base + 40, 0, offset));
      fill_b = make_op(PopSnoopData, DomainB, make_addr(tag_base + 42, 0, offset));
      lbuf[fill_a.id] = random_line();
      lbuf[fill_b.id] = random_line();
      set = model_set(DomainA, fill_a.addr);
      check(set == model_set(DomainB, fill_b.addr), "the two lines fall in different sets");
      plru_before = plru_row(set);
      wait_count(0);
      issue_now(fill_a, cycle_a);
      issue_now(fill_b, cycle_b);
      check(cycle_b == cycle_a + 1, "passes of two domains were not issued back to back");
      check_write(fill_a, 1'b0);
      check_write(fill_b, 1'b0);
      check_victims();

      // Both whole-row writes keep the other domain's tag and replacement state
      way_a = int'(results[fill_a.id].lookup.llc_victim_way);
      way_b = int'(results[fill_b.id].lookup.llc_victim_way);
      check(tag_entry_valid(set, way_a) && !tag_entry_dirty(set, way_a), "A's clean fill in the row");
      check(tag_entry_valid(set, way_b) && tag_entry_dirty(set, way_b), "B's dirty line in the row");
      plru_after = plru_before;
      plru_after[way_a/ColumnWays] = plru_touched(plru_before[way_a/ColumnWays], way_a % ColumnWays);
      plru_after[way_b/ColumnWays] = plru_touched(plru_before[way_b/ColumnWays], way_b % ColumnWays);
      check(plru_row(set) == plru_after, $sformatf(
            "replacement row %h after both touches, expected %h", plru_row(set), plru_after));
      fill_b = make_op(PopFill, DomainB, make_addr(tag_base + 44, 0, offset));
      lbuf[fill_b.id] = random_line();
      read_a = make_op(PopRead, DomainA, fill_a.addr);
      wait_count(0);
      issue_now(fill_b, cycle_b);
      issue_now(read_a, cycle_a);
      check(cycle_a == cycle_b + 1, "passes of two domains were not issued back to back");
      expect_read(read_a, cycle_a);
      check_write(fill_b, 1'b0);
      check_read(read_a, cycle_a, 1'b1, ResDataSent);
      read_line(DomainB, make_addr(tag_base + 42, 0, offset), 1'b1, ResDataSent);
      read_line(DomainB, fill_b.addr, 1'b1, ResDataSent);
      read_line(DomainA, fill_b.addr, 1'b0, ResMiss);
    end

    // Two fills of one set and domain, held apart at issue, take different ways
    begin
      pipe_op_t first_op;
      pipe_op_t second_op;
      int unsigned first_cycle;
      int unsigned second_cycle;
      first_op = make_op(PopFill, DomainA, make_addr(tag_base + 20, 0, offset));
      second_op = make_op(PopFill, DomainA, make_addr(tag_base + 22, 0, offset));
      lbuf[first_op.id] = random_line();
      lbuf[second_op.id] = random_line();
      wait_count(0);
      issue_now(first_op, first_cycle);
      issue_now(second_op, second_cycle);
      check_write(first_op, 1'b0);
      check_write(second_op, 1'b0);
      check(
          results[first_op.id].lookup.llc_victim_way != results[second_op.id].lookup.llc_victim_way,
          "adjacent fills took one way");
      read_line(DomainA, first_op.addr, 1'b1, ResDataSent);
      read_line(DomainA, second_op.addr, 1'b1, ResDataSent);
    end

    // Victims stay inside the domain's columns
    $display("tb_tag_pipe: victims restricted to owned columns");
    offset = 7;
    for (int unsigned line = 0; line < 2 * ColumnWays; line++) begin
      write_line(PopSnoopData, DomainB, make_addr(tag_base + 2 * line, 0, offset), 1'b0);
    end
    for (int unsigned line = 0; line < 3 * ColumnWays; line++) begin
      write_line(PopSnoopData, DomainA, make_addr(tag_base + 100 + 2 * line, 0, offset), 1'b0);
    end
    check_victims();
    for (int unsigned line = 0; line < 2 * ColumnWays; line++) begin
      read_line(DomainB, make_addr(tag_base + 2 * line, 0, offset), 1'b1, ResDataSent);
    end
    for (int unsigned line = 0; line < 3 * ColumnWays; line++) begin
      line_addr_t addr;
      addr = make_addr(tag_base + 100 + 2 * line, 0, offset);
      read_line(DomainA, addr, model_lookup(DomainA, addr) >= 0, model_lookup(DomainA, addr
                ) >= 0 ? ResDataSent : ResMiss);
    end

    // Lines of A at a second offset, so that direct writes of A and B can fill P5 in every cycle
    for (int unsigned line = 0; line < 2 * ColumnWays; line++) begin
      write_line(PopSnoopData, DomainA, filler(2 * line).addr, 1'b0);
    end

    // Write queue: a read right behind a queued write takes the queued line. A direct write of
    // another domain between them keeps the queue from draining.
    $display("tb_tag_pipe: write-queue forward and cancel");
    begin
      pipe_op_t write_op;
      pipe_op_t filler_op;
      pipe_op_t read_op;
      int unsigned write_cycle;
      int unsigned filler_cycle;
      int unsigned read_cycle;
      write_op = make_op(PopSnoopData, DomainA, make_addr(tag_base + 300, 0, offset));
      lbuf[write_op.id] = random_line();
      filler_op = filler(1);
      lbuf[filler_op.id] = random_line();
      read_op = make_op(PopRead, DomainA, write_op.addr);
      wait_count(0);
      issue_now(write_op, write_cycle);
      issue_now(filler_op, filler_cycle);
      issue_now(read_op, read_cycle);
      check(read_cycle == write_cycle + 2, "read not two cycles behind the queued write");
      dout_expect[read_cycle+DataCycle] = read_op.id;
      dout_data[read_cycle+DataCycle]   = lbuf[write_op.id];
      check_write(write_op, 1'b0);
      check_write(filler_op, 1'b1);
      check(results[write_op.id].action.victim_wb, "allocation in a full set wrote back no victim");
      check_read(read_op, read_cycle, 1'b1, ResDataSent);
      check_victims();
      check(wq_done_seen.exists(write_op.id), "queued write never completed");
    end

    // A younger write of a line cancels the queued one
    begin
      pipe_op_t first_op;
      pipe_op_t second_op;
      int unsigned first_cycle;
      int unsigned second_cycle;
      pipe_op_t filler_op;
      int unsigned filler_cycle;
      first_op = make_op(PopSnoopData, DomainA, make_addr(tag_base + 302, 0, offset));
      second_op = make_op(PopSnoopData, DomainA, first_op.addr);
      filler_op = filler(1);
      lbuf[first_op.id] = random_line();
      lbuf[second_op.id] = random_line();
      lbuf[filler_op.id] = random_line();
      wait_count(0);
      issue_now(first_op, first_cycle);
      issue_now(filler_op, filler_cycle);
      issue_now(second_op, second_cycle);
      check(second_cycle == first_cycle + 2, "second write not two cycles behind the first");
      check_write(first_op, 1'b0);
      check_write(filler_op, 1'b1);
      check_write(second_op, 1'b1);
      check(results[first_op.id].action.victim_wb, "cancel case queued no write");
      repeat (12) @(negedge clk);
      check(wq_done_seen.exists(first_op.id), "cancelled write never completed");
      read_line(DomainA, first_op.addr, 1'b1, ResDataSent);
      check_victims();
    end

    // Tag errors
    $display("tb_tag_pipe: injected tag errors");
    offset = 9;
    write_line(PopFill, DomainA, make_addr(tag_base + 400, 0, offset), 1'b0);
    set_a = model_set(DomainA, make_addr(tag_base + 400, 0, offset));
    begin
      logic [CodeWidth-1:0] clean;
      int way;
      way   = model_lookup(DomainA, make_addr(tag_base + 400, 0, offset));
      clean = tag_code(set_a, way);
      tag_errors.delete();
      flip_tag_bits(set_a, way, CodeWidth'(1) << 2);
      read_line(DomainA, make_addr(tag_base + 400, 0, offset), 1'b1, ResDataSent);
      check(
          tag_errors.size() == 1 && tag_errors[0].kind == ErrTagCorrected
            && tag_errors[0].way == way_idx_t'(way),
          "single tag error not reported");
      check(tag_code(set_a, way) == clean, "corrected tag not written back");

      // An error in a check bit must be written back with fresh check bits
      tag_errors.delete();
      flip_tag_bits(set_a, way, CodeWidth'(1) << EntryWidth);
      read_line(DomainA, make_addr(tag_base + 400, 0, offset), 1'b1, ResDataSent);
      check(tag_errors.size() == 1 && tag_errors[0].kind == ErrTagCorrected,
            "check-bit error not reported");
      check(tag_code(set_a, way) == clean, "check-bit error not written back");

      tag_errors.delete();
      flip_tag_bits(set_a, way, CodeWidth'(3) << 2);
      model_tags[set_a][way].valid = 1'b0;
      read_line(DomainA, make_addr(tag_base + 400, 0, offset), 1'b0, ResErrPoison);
      check(tag_errors.size() == 1 && tag_errors[0].kind == ErrTagUncorrected,
            "double tag error not reported");

      // The mark covers the domain's misses at that offset in every chunk
      read_line(DomainA, make_addr(tag_base + 402, 1, offset), 1'b0, ResErrPoison);
      read_line(DomainB, make_addr(tag_base + 402, 0, offset), 1'b0, ResMiss);

      // Clearing the domain drops its marks, and its slot can then be filled again
      begin
        mig_op_t mig;
        mig = '0;
        mig.kind = MigDomainClear;
        mig.domain = domain_id_t'(DomainA);
        run_mig(mig);
        check(!cam_entries[SlotA].valid, "domain clear left the CAM entry");
        read_line(DomainA, make_addr(tag_base + 402, 1, offset), 1'b0, ResErrSlot);
        tbl_write(TblCam, SlotA, 0, 16'({1'b1, 6'(DomainA)}));
        read_line(DomainA, make_addr(tag_base + 402, 1, offset), 1'b0, ResMiss);
      end
    end

    // Window operations
    $display("tb_tag_pipe: window row read, move read and move write");
    offset = 11;
    for (int unsigned line = 0; line < ColumnWays; line++) begin
      write_line(PopSnoopData, DomainA, make_addr(tag_base + 500 + 2 * line, 1, offset), 1'b0);
    end
    begin
      mig_op_t mig;
      int unsigned set;
      set = ChunkSingle * Cfg.BlockSets + offset;
      rows.delete();
      mig = '0;
      mig.kind = MigRowRead;
      mig.set = set_idx_t'(set);
      mig.domain = domain_id_t'(DomainA);
      mig.way_mask = way_mask_t'((1 << ColumnWays) - 1);
      run_mig(mig);
      check(rows.size() == 1, "no row from the row read");
      if (rows.size() == 1) begin
        for (int unsigned way = 0; way < Ways; way++) begin
          model_way_t entry;
          entry = model_entry(set, way);
          check(rows[0][way].valid == entry.valid, $sformatf("row way %0d valid", way));
          if (entry.valid) begin
            check(
                rows[0][way].tag == tag_t'(entry.tag) && rows[0][way].lchunk
                  == chunk_idx_t'(entry.lchunk) && rows[0][way].dirty == entry.dirty,
                $sformatf("row way %0d entry", way));
          end
        end
      end

      // Move read of way 1
      moved_lines.delete();
      mig.kind = MigMoveRead;
      mig.way  = way_idx_t'(1);
      run_mig(mig);
      check(
          moved_lines.size() == 1 && moved_lines[0].data == model_tags[set][1].data
            && !moved_lines[0].poison,
          "moved line differs from the model");
      model_tags[set][1].valid = 1'b0;
      read_line(DomainA, make_addr(model_tags[set][1].tag, 1, offset), 1'b0, ResMiss);

      // Move write into way 1
      mig.kind = MigMoveWrite;
      mig.entry = '0;
      mig.entry.valid = 1'b1;
      mig.entry.dirty = 1'b1;
      mig.entry.lchunk = chunk_idx_t'(1);
      mig.entry.tag = tag_t'(tag_base + 600);
      mig_line_next = random_line();
      run_mig(mig);
      model_tags[set][1] = '{
          valid: 1'b1,
          dirty: 1'b1,
          lchunk: 1,
          tag: tag_base + 600,
          data: mig_line_next
      };
      read_line(DomainA, make_addr(tag_base + 600, 1, offset), 1'b1, ResDataSent);
    end

    // Move read takes a queued write of its way and cancels it
    begin
      pipe_op_t write_op;
      pipe_op_t filler_op;
      pipe_op_t fillers[$];
      int unsigned write_cycle;
      int unsigned filler_cycle;
      int unsigned set;
      mig_op_t mig;
      set = ChunkSingle * Cfg.BlockSets + offset;
      write_op = make_op(PopSnoopData, DomainA, make_addr(tag_base + 700, 1, offset));
      lbuf[write_op.id] = random_line();
      wait_count(0);
      issue_now(write_op, write_cycle);

      // Keep every P5 busy with direct writes until the move read
      for (int unsigned slot = 1; slot < 7; slot++) begin
        filler_op = filler(slot);
        lbuf[filler_op.id] = random_line();
        if (slot == 6) begin
          mig = '0;
          mig.valid = 1'b1;
          mig.kind = MigMoveRead;
          mig.set = set_idx_t'(set);
          mig.way = results[write_op.id].lookup.llc_victim_way;
          mig.domain = domain_id_t'(DomainA);
          mig_queue.push_back(mig);
          moved_lines.delete();
        end
        issue_now(filler_op, filler_cycle);
        fillers.push_back(filler_op);
      end
      check_write(write_op, 1'b0);
      foreach (fillers[index]) begin
        check_write(fillers[index], 1'b1);
      end
      repeat (16) @(negedge clk);
      check(moved_lines.size() == 1 && moved_lines[0].data == lbuf[write_op.id],
            "move read did not take the queued line");
      check(wq_done_seen.exists(write_op.id) && wq_done_seen[write_op.id] <= mig_cycle + 6,
            "taken write was not cancelled at the move read's P5");
      check(int'(u_dut.u_data.wq_free_o) == int'(Cfg.WqEntries), "taken write still queued");
      model_tags[set][int'(mig.way)].valid = 1'b0;
      check_victims();
    end

    // Ways just allocated or waiting in the write queue are victims like any other. With dirty
    // victims the first allocations wait in the write queue while direct writes of another domain
    // between them and a move write in the migration slot keep every P5 busy, so the last pass of
    // the burst reads its victim from the queue. Clean victims leave only the pipeline.
    $display("tb_tag_pipe: victims of busy ways");
    for (int unsigned variant = 0; variant < 2; variant++) begin
      int unsigned forwards_before;
      pipe_op_t burst[$];
      pipe_op_t last_op;
      int unsigned burst_cycle;
      forwards_before = victim_forwards;
      offset = 5 + variant;
      burst.delete();
      for (int unsigned line = 0; line < ColumnWays; line++) begin
        write_line(variant == 0 ? PopSnoopData : PopFill, DomainA, make_addr(
                   tag_base + 1000 + 2 * line, 1, offset), 1'b0);
      end
      check_victims();
      for (int unsigned line = 0; line < ColumnWays; line++) begin
        burst.push_back(make_op(PopSnoopData, DomainA, make_addr(tag_base + 1100 + 2 * line, 1, offset)
                        ));
        if (variant == 0 && line + 1 < ColumnWays) begin
          burst.push_back(filler(2 * line + 1));
        end
      end
      last_op = make_op(PopSnoopData, DomainA, make_addr(tag_base + 1200, 1, offset));
      burst.push_back(last_op);
      foreach (burst[index]) begin
        lbuf[burst[index].id] = random_line();
      end
      wait_count(0);
      foreach (burst[index]) begin
        issue_now(burst[index], burst_cycle);

        // A move write into a block nobody owns keeps the migration slot's P5 busy as well
        if (variant == 0 && index == 0) begin
          mig_op_t mig;
          mig = '0;
          mig.valid = 1'b1;
          mig.kind = MigMoveWrite;
          mig.set = set_idx_t'(ChunkSingle * Cfg.BlockSets + 13);
          mig.way = way_idx_t'(2 * ColumnWays);
          mig.entry.valid = 1'b1;
          mig.entry.tag = tag_t'(tag_base + 1300);
          mig_queue.push_back(mig);
        end
      end
      foreach (burst[index]) begin
        check_write(burst[index], burst[index].domain == domain_id_t'(DomainB));
      end
      check_victims();
      if (variant == 0) begin
        check(victim_forwards > forwards_before, "no victim was read from the write queue");
      end
    end

    // A queued write that finds every P5 busy asks for a bubble once it has aged
    $display("tb_tag_pipe: write-queue aging bubble");
    begin
      pipe_op_t write_op;
      pipe_op_t filler_op;
      pipe_op_t fillers[$];
      mig_op_t mig;
      int unsigned write_cycle;
      int unsigned filler_cycle;
      int unsigned bubbles_before;
      int unsigned filler_count;
      offset = 7;
      write_op = make_op(PopSnoopData, DomainA, make_addr(tag_base + 800, 0, offset));
      lbuf[write_op.id] = random_line();
      wait_count(0);

      // Move writes into a block nobody owns keep the migration slot's P5 busy
      for (int unsigned frame = 0; frame < 8; frame++) begin
        mig = '0;
        mig.valid = 1'b1;
        mig.kind = MigMoveWrite;
        mig.set = set_idx_t'(ChunkSingle * Cfg.BlockSets + 13);
        mig.way = way_idx_t'(2 * ColumnWays + frame % ColumnWays);
        mig.entry.valid = 1'b1;
        mig.entry.tag = tag_t'(tag_base + 900 + 2 * frame);
        mig_queue.push_back(mig);
      end
      bubbles_before = bubbles;
      issue_now(write_op, write_cycle);
      filler_count = 0;
      while (!wq_done_seen.exists(
          write_op.id
      ) && filler_count < 8 * Cfg.WqAgeLimit) begin
        if (op_ready) begin
          filler_op = filler(filler_count + 1);
          lbuf[filler_op.id] = random_line();
          issue_now(filler_op, filler_cycle);
          fillers.push_back(filler_op);
          filler_count++;
        end else begin
          @(negedge clk);
        end
      end
      check(wq_done_seen.exists(write_op.id), "aged write never drained");
      check(bubbles > bubbles_before, "no bubble for an aged queued write");
      check(wq_done_seen.exists(write_op.id
            ) && wq_done_seen[write_op.id] >= write_cycle + Cfg.WqAgeLimit,
            "queued write drained before it aged, so some P5 was free");
      check_write(write_op, 1'b0);
      foreach (fillers[index]) begin
        check_write(fillers[index], 1'b1);
      end
      while (mig_queue.size() != 0) @(negedge clk);
      repeat (8) @(negedge clk);
      read_line(DomainA, write_op.addr, 1'b1, ResDataSent);
      check_victims();
    end

    // An owner write-back removes its filter entry. A first pass to another line of the set two
    // cycles behind it takes the emptied way as its victim, although the write-back's tracker is
    // still active, and pushes nothing.
    $display("tb_tag_pipe: filter entry removed two cycles ahead of a lookup");
    begin
      pipe_op_t writeback_op;
      pipe_op_t filler_op;
      pipe_op_t read_op;
      int unsigned writeback_cycle;
      int unsigned filler_cycle;
      int unsigned read_cycle;
      offset = 10;
      for (int unsigned line = 0; line < 2 * ColumnWays; line++) begin
        pipe_op_t miss_op;
        int unsigned miss_cycle;
        miss_op = make_op(PopRead, DomainA, make_addr(tag_base + 1500 + 2 * line, 0, offset));
        wait_count(0);
        issue_now(miss_op, miss_cycle);
        check_read(miss_op, miss_cycle, 1'b0, ResMiss);
        check(results[miss_op.id].lookup.sf_victim_ok && !results[miss_op.id].lookup.sf_victim_valid,
              "filter entry of a read miss not placed in a free way");
      end
      writeback_op = make_op(PopWriteback, DomainA, make_addr(tag_base + 1500, 0, offset));
      writeback_op.dirty = 1'b1;
      lbuf[writeback_op.id] = random_line();
      filler_op = filler(1);
      lbuf[filler_op.id] = random_line();
      read_op = make_op(PopRead, DomainA, make_addr(tag_base + 1600, 0, offset));
      tracker_active[0] = 1'b1;
      tracker_addr[0] = writeback_op.addr;
      wait_count(0);
      issue_now(writeback_op, writeback_cycle);
      issue_now(filler_op, filler_cycle);
      issue_now(read_op, read_cycle);
      check(read_cycle == writeback_cycle + 2, "read not two cycles behind the write-back");
      check_write(writeback_op, 1'b0);
      check_write(filler_op, 1'b1);
      check_read(read_op, read_cycle, 1'b0, ResMiss);
      check(results[writeback_op.id].lookup.sf_hit && !results[writeback_op.id].action.sf_new_valid,
            "owner write-back kept its filter entry");
      check(results[read_op.id].lookup.sf_victim_ok && !results[read_op.id].lookup.sf_victim_valid
            && results[read_op.id].lookup.sf_victim_way == results[writeback_op.id].lookup.sf_hit_way,
            $sformatf("read took filter way %0d (valid %0b), the emptied way is %0d",
                      results[read_op.id].lookup.sf_victim_way,
                      results[read_op.id].lookup.sf_victim_valid,
                      results[writeback_op.id].lookup.sf_hit_way));
      check(!results[read_op.id].binv_pushed, "read behind the write-back pushed a victim");
      tracker_active[0] = 1'b0;
      check_victims();
    end

    // Snoop data of RD_SHARED that finds every owned way uncorrectable goes to memory and is not
    // turned back, because no way will come free
    $display("tb_tag_pipe: snoop data with every owned way uncorrectable");
    begin
      pipe_op_t snoop_op;
      int unsigned set;
      int unsigned issue_cycle;
      offset = 13;
      for (int unsigned line = 0; line < ColumnWays; line++) begin
        write_line(PopFill, DomainA, make_addr(tag_base + 1300 + 2 * line, 1, offset), 1'b0);
      end
      set = model_set(DomainA, make_addr(tag_base + 1300, 1, offset));
      for (int unsigned way = 0; way < Cfg.LlcWays; way++) begin
        if (model_owned(DomainA, set, way)) begin
          flip_tag_bits(set, way, CodeWidth'(3) << 2);
          model_tags[set][way].valid = 1'b0;
        end
      end
      snoop_op = make_op(PopSnoopData, DomainA, make_addr(tag_base + 1400, 1, offset));
      lbuf[snoop_op.id] = random_line();
      wait_count(0);
      issue_now(snoop_op, issue_cycle);
      wait_result(snoop_op.id);
      check(results[snoop_op.id].action.status == ResMiss, $sformatf(
            "snoop data with no usable way: status %s, expected ResMiss",
            results[snoop_op.id].action.status.name()));
      check(!results[snoop_op.id].action.llc_tag_we, "snoop data with no usable way wrote a tag");
      check_victims();
    end

    repeat (20) @(negedge clk);
    foreach (dout_expect[expected_cycle]) begin
      check(1'b0, $sformatf(
            "read line of pass %0d due at cycle %0d never arrived",
            dout_expect[expected_cycle],
            expected_cycle
            ));
    end
    $display("tb_tag_pipe: %0d checks, %0d failures", checks, failures);
    if (failures != 0) begin
      $fatal(1, "tb_tag_pipe: FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
