// Tests for coverage gaps

// Read the count and first line address of one error kind
task automatic cover_error_log(err_kind_e kind, output int unsigned count, output line_addr_t addr);
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  bit error;
  reg_read(reg_err(kind, 0), value, error);
  count = int'(value[15:0]);
  reg_read(reg_err(kind, 2), low, error);
  reg_read(reg_err(kind, 3), high, error);
  addr = line_addr_t'({high[9:0], low});
endtask

// AXI error responses: a failed read poisons the line and is not kept, a
// failed write is logged and not retried
task automatic test_axi_error_response();
  core_done_t done;
  line_addr_t target;
  line_addr_t dirty;
  line_addr_t logged;
  logic [31:0] result;
  int unsigned poisoned;
  int unsigned reads;
  int unsigned writes;
  int unsigned count;
  bit error;

  start_block(1);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  // Fail the memory read of one line
  target = tb_addr(1, 0, 3, 7);
  memory.fail_read[target] = 1'b1;
  reads = memory.reads;
  tb_info($sformatf("read of %s with a read error response", addr_str(target)));
  mig_read_poisoned(0, target, poisoned, done);
  expect_true(!done.error && done.with_data && poisoned == 2, $sformatf(
              "read with an AXI error returns data with poison on %0d of 2 beats", poisoned));
  expect_true(memory.read_errors == 1, "one read error response given");
  cover_error_log(ErrAxiResponse, count, logged);
  expect_true(count == 1, $sformatf("ErrAxiResponse counted %0d times, expected 1", count));
  expect_true(logged == target, $sformatf("ErrAxiResponse logs line 0x%0h, expected 0x%0h",
                                          logged, target));

  // Read it again from another core
  void'(cores[0].drop(target));
  do_request(1, ReqRdShared, target, done);
  expect_true(!done.error && done.with_data, "second read served");
  expect_true(memory.reads == reads + 2, $sformatf(
              "poisoned fill not kept, so the second read goes to memory (%0d reads)",
              memory.reads - reads));

  // Make a dirty line and fail its write to memory
  dirty = tb_addr(1, 1, 5, 9);
  do_request(2, ReqRdUnique, dirty, done);
  expect_true(!done.error, "RD_UNIQUE of the dirty line served");
  void'(cores[2].store(dirty));
  do_request(2, ReqWriteback, dirty, done);
  expect_true(!done.error, "WRITEBACK of the dirty line served");
  memory.fail_write[dirty] = 1'b1;
  writes = memory.writes;

  // Flush the domain, which writes every line to memory
  tb_info("FLUSH_DOMAIN with a write error response on the dirty line");
  mig_push(CmdFlushDomain, 1'b0, 1'b0, 1, 0, 0, 0, 0, 0, 0, 0, error);
  expect_true(!error, "FLUSH_DOMAIN pushed");
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("FLUSH_DOMAIN status %0d", result[2:0]));
  wait_idle(5000);
  expect_true(memory.write_errors == 1, "one write error response given");
  expect_true(mig_writes_of(dirty) == 1, $sformatf(
              "failed write not retried (%0d writes of the line)", mig_writes_of(dirty)));
  cover_error_log(ErrAxiResponse, count, logged);
  expect_true(count == 2, $sformatf("ErrAxiResponse counted %0d times, expected 2", count));
  expect_true(logged == target, "the log keeps the first event");
  tb_info($sformatf("%0d memory writes during the flush", memory.writes - writes));
endtask

// Read beats of different IDs interleaved by the memory, under random traffic
task automatic test_axi_read_interleave();
  int unsigned domains;
  domains = 2;
  watchdog_limit = 300000;
  start_block(domains);
  memory.interleave = 1'b1;
  memory.latency = 40;
  foreach (cores[core]) begin
    cores[core].keep_percent = 50;
    cores[core].keep_log = 1'b0;
  end
  make_pool(domains, 512);
  traffic_mix = MixRandom;
  traffic_percent = 40;
  traffic_limit = 2000;
  traffic_issued = 0;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(100);
  traffic_on = 1'b0;
  tb_info($sformatf("random traffic sent %0d requests, %0d read beats interleaved",
                    traffic_issued, memory.interleaved));
  wait_idle(20000);
  expect_true(memory.interleaved > 0, "the memory interleaved read beats of different IDs");
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  final_check(domains);
  wait_idle(5000);
endtask

// Domain 1 on columns 0 and 1 of chunk 0, domain 2 on chunks 2 and 3
task automatic cover_window_partition();
  bit error;
  table_write_ok(TblLlcOwner, 0, 0, 0, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblLlcOwner, 0, 0, 1, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblSfOwner, 0, 0, 0, owner_value(1'b0, 1), "filter owner");
  table_write_ok(TblSfOwner, 0, 0, 1, owner_value(1'b0, 1), "filter owner");
  table_write_ok(TblLlcMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "LLC map");
  table_write_ok(TblSfMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "filter map");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
  setup_domain(2, 1, 2, 2, 0, std_lchunks);
  reg_write(RegBudgetBase + 4, 32'd16, error);
  expect_true(!error, "budget written");
  foreach (cores[core]) cores[core].domain = domain_id_t'((core % 2) + 1);
endtask

// Reset in the middle of an LLC window, with other traffic and a held
// register access, then a request at the first credit and the same window again
task automatic test_reset_in_window();
  core_done_t done;
  longint unsigned ready;
  longint unsigned start;
  logic [31:0] value;
  int uid;
  bit error;

  watchdog_limit = 300000;
  reset_dut(16);
  wait_ready(ready);
  cover_window_partition();

  // Dirty lines of domain 1 in the source column
  for (int unsigned tag = 1; tag <= 2; tag++) begin
    for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++) begin
      do_request(0, ReqRdUnique, tb_addr(1, 0, offset, tag), done);
      do_request(0, ReqWriteback, tb_addr(1, 0, offset, tag), done);
    end
  end

  // Start traffic of domain 2 and the migration
  make_pool(2, 64);
  foreach (cores[core]) if (core % 2 == 0) traffic_skip[core] = 1'b1;
  foreach (cores[core]) cores[core].keep_log = 1'b0;
  traffic_mix = MixRandom;
  traffic_percent = 50;
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  push_command(CmdMigrate, 1'b0, 1, 0, 0, 0, 0, 1, error);
  expect_true(!error, "MIGRATE pushed");
  start = tb_cycle;
  while (!obs_o.llc_blocks_closed) begin
    tick(1);
    if (tb_cycle - start > 20000) fail_now("the LLC window never opened");
  end
  tick(SpecLlcWindow / 2);
  expect_true(obs_o.llc_blocks_closed, "window still running at its middle");

  // Cut the window, the traffic and a table access
  apb.push(1'b0, RegTblIndex, tbl_index_value(TblLlcMap, 0, 0, 0));
  tick(2);
  tb_info($sformatf("reset in the window with %0d requests sent, register port %s", traffic_issued,
                    apb_req_i.psel ? "busy" : "idle"));
  reset_dut(16);
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  traffic_skip.delete();
  cores[0].domain = domain_id_t'(1);
  request(0, ReqRdShared, tb_addr(1, 0, 3, 1), uid);
  wait_ready(ready);
  wait_done(0, uid, done);
  expect_true(done.error, "request at the first credit finds no resident domain");
  expect_true(!obs_o.llc_blocks_closed && !obs_o.sf_blocks_closed, "no window after reset");

  // Control state is back at its reset values
  reg_read(RegCmdStatus, value, error);
  expect_true(!error && value == 32'd0, $sformatf("CMD_STATUS 0x%0h after reset", value));
  reg_read(RegStatus, value, error);
  expect_true(!error && value[2:1] == 2'b00, $sformatf("STATUS 0x%0h after reset", value));
  reg_read(RegBudgetBase + 4, value, error);
  expect_true(!error && value == 32'd0, $sformatf("BUDGET[1] %0d after reset", value));
  table_read(TblCam, 0, 0, 0, value);
  expect_true(value[6] == 1'b0, "CAM entry of slot 0 invalid after reset");
  table_read(TblLlcOwner, 0, 0, 1, value);
  expect_true(value[6] == 1'b1, "destination block free after reset");
  expect_true(!irq_o, "interrupt low after reset");

  // The same partition and window again
  cover_window_partition();
  for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++)
    do_request(0, ReqRdShared, tb_addr(1, 0, offset, 1), done);
  migrate_and_measure(1'b0, 0, 0, 1, "after_reset");
  wait_idle(20000);
  final_check(2);
  wait_idle(5000);
endtask

// Clear the log of one error kind
task automatic cover_clear_log(err_kind_e kind);
  bit error;
  reg_write(reg_err(kind, 0), 32'd0, error);
endtask

// Expect one refused write, logged once at its own offset
task automatic cover_refused_write(logic [ApbAddrWidth-1:0] addr, logic [31:0] data, string what);
  int unsigned count;
  line_addr_t logged;
  bit error;
  cover_clear_log(ErrRegister);
  reg_write(addr, data, error);
  expect_true(error, $sformatf("%s refused with PSLVERR", what));
  cover_error_log(ErrRegister, count, logged);
  expect_true(count == 1 && logged == line_addr_t'(addr), $sformatf(
              "%s logged %0d times at 0x%0h", what, count, logged));
endtask

// Refusals of TBL_INDEX and CMD_CTRL, the full command queue included
task automatic test_reg_refusals();
  longint unsigned ready;
  logic [31:0] value;
  logic [31:0] result;
  int unsigned accepted;
  int unsigned count;
  line_addr_t logged;
  bit error;

  reset_dut(16);
  wait_ready(ready);

  // Table selects past the last table leave the index as it was
  reg_write(RegTblIndex, tbl_index_value(TblLlcMap, 1, 3, 0), error);
  expect_true(!error, "TBL_INDEX of LLC map slot 1 written");
  for (int unsigned sel = 5; sel < 8; sel++) begin
    cover_refused_write(RegTblIndex, 32'(sel), $sformatf("TBL_INDEX with SEL %0d", sel));
    reg_read(RegTblIndex, value, error);
    expect_true(value == model.tbl_index && value == tbl_index_value(TblLlcMap, 1, 3, 0),
                $sformatf("TBL_INDEX 0x%0h after the refused SEL %0d, model 0x%0h", value, sel,
                          model.tbl_index));
  end

  // Slot past the build's slots, where the field can name one. The table refused the read, so
  // the index keeps the new value and a write of the entry is refused as well.
  if (NumSlots < 16) begin
    cover_refused_write(RegTblIndex, tbl_index_value(TblCam, NumSlots, 0, 0),
                        $sformatf("TBL_INDEX of slot %0d", NumSlots));
    reg_read(RegTblIndex, value, error);
    expect_true(value == model.tbl_index && value == tbl_index_value(TblCam, NumSlots, 0, 0),
                $sformatf("TBL_INDEX 0x%0h after the refused slot, model 0x%0h", value,
                          model.tbl_index));
    cover_refused_write(RegTblData, cam_value(1'b1, 1),
                        $sformatf("CAM write of slot %0d through the kept index", NumSlots));
    expect_true(!model.cam.exists(NumSlots), "the model holds no entry for the refused slot");
  end

  // Command kind 3
  cover_refused_write(RegCmdCtrl, 32'h0000_0103, "CMD_CTRL with KIND 3");
  reg_read(RegCmdStatus, value, error);
  expect_true(value == 32'd0, $sformatf("CMD_STATUS 0x%0h after the refused push", value));

  // Fill the result FIFO and then the queue with commands that fail their slot check
  tb_info("pushing FLUSH_DOMAIN of a domain without a slot until the queue is full");
  cover_clear_log(ErrRegister);
  accepted = 0;
  for (int push = 0; push < 20; push++) begin
    reg_write(RegCmdCtrl, cmd_ctrl_value(CmdFlushDomain, 1'b0, 1'b0, 3, 0, 0), error);
    if (error) break;
    accepted++;
    tick(40);
  end
  expect_true(accepted == 16, $sformatf("%0d pushes accepted, expected 8 results and 8 queued",
                                        accepted));
  reg_read(RegStatus, value, error);
  expect_true(value[3] && value[4], $sformatf("STATUS 0x%0h shows a full queue and a result",
                                              value));
  reg_read(RegCmdStatus, value, error);
  expect_true(value[3:0] == 4'd8 && value[11:8] == 4'd8 && value[23:16] == 8'd16, $sformatf(
              "CMD_STATUS 0x%0h, expected 8 queued, 8 results and tag 16", value));
  cover_error_log(ErrRegister, count, logged);
  expect_true(count == 9, $sformatf(
              "%0d ErrRegister events, expected 8 rejected commands and the refused push", count));

  // Drain the results in tag order
  for (int unsigned tag = 0; tag < 16; tag++) begin
    wait_result(result);
    expect_true(result[2:0] == CmdErrSlot && result[5:4] == 2'(CmdFlushDomain) &&
                    result[13:8] == 6'd3 && result[23:16] == 8'(tag), $sformatf(
                "result 0x%0h, expected slot rejection of FLUSH_DOMAIN tag %0d", result, tag));
  end
  reg_read(RegCmdStatus, value, error);
  expect_true(value == 32'h0010_0000, $sformatf("CMD_STATUS 0x%0h after the drain", value));
endtask

// Push one command, wait for its result and check its status
task automatic cover_command(cmd_kind_e kind, bit sf, bit free_src, int unsigned domain,
                             int unsigned new_owner, int unsigned lchunk, int unsigned src_chunk,
                             int unsigned src_column, int unsigned dst_chunk,
                             int unsigned dst_column, cmd_status_e expected, string what);
  logic [31:0] result;
  bit error;
  mig_push(kind, sf, free_src, domain, new_owner, 0, lchunk, src_chunk, src_column, dst_chunk,
           dst_column, error);
  expect_true(!error, $sformatf("%s: pushed", what));
  wait_result(result);
  expect_true(result[2:0] == expected, $sformatf("%s %s: status %0d, expected %0d",
                                                 sf ? "filter" : "LLC", what, result[2:0],
                                                 expected));
endtask

// Each command check of each array, then commits with and without release
task automatic test_cmd_checks();
  longint unsigned ready;
  logic [31:0] value;
  bit error;

  watchdog_limit = 400000;
  reset_dut(16);
  wait_ready(ready);
  cover_window_partition();
  mig_give(1'b0, 4, 0, 1);
  mig_give(1'b1, 4, 0, 1);
  reg_write(RegBudgetBase + 12, 32'd4, error);
  expect_true(!error, "budget of domain 3 written");

  for (int sf = 0; sf < 2; sf++) begin
    tb_info($sformatf("command checks of the %s", sf ? "filter" : "LLC"));
    cover_command(CmdMigrate, sf, 0, 2, 0, 0, 2, 0, 3, 0, CmdErrBudget, "domain without budget");
    cover_command(CmdMigrate, sf, 0, 3, 0, 0, 0, 0, 0, 1, sf ? CmdErrSlot : CmdErrOwner,
                  "domain without a slot");
    cover_command(CmdMigrate, sf, 0, 1, 0, 0, 0, 0, 5, 0, CmdErrOwner, "destination not owned");
    cover_command(CmdMigrate, sf, 0, 1, 0, 0, 0, 0, 0, 0, CmdErrRule, "source is destination");
    cover_command(CmdMigrate, sf, 0, 1, 0, 0, 0, 0, 4, 0, CmdErrColumns,
                  "another chunk while two columns are owned");
    cover_command(CmdMigrate, sf, 0, 1, 0, 1, 0, 0, 0, 1, CmdErrRule, "invalid map entry");
    if (NumDomains < 64)
      cover_command(CmdMigrateRelease, sf, 0, 1, NumDomains, 0, 0, 0, 0, 1, CmdErrRule,
                    "new owner out of range");

    // Commit, release freeing the source, and release giving it away
    cover_command(CmdMigrate, sf, 0, 1, 0, 0, 0, 0, 0, 1, CmdOk, "move inside the chunk");
    cover_command(CmdMigrateRelease, sf, 1, 1, 0, 0, 0, 1, 0, 0, CmdOk, "release freeing");
    table_read(sf ? TblSfOwner : TblLlcOwner, 0, 0, 1, value);
    expect_true(value[6], "released block is free");
    mig_give(sf, 0, 1, 1);
    cover_command(CmdMigrateRelease, sf, 0, 1, 2, 0, 0, 0, 0, 1, CmdOk, "release giving");
    table_read(sf ? TblSfOwner : TblLlcOwner, 0, 0, 0, value);
    expect_true(!value[6] && value[5:0] == 6'd2, $sformatf(
                "released block given to domain 2 (0x%0h)", value));
  end

  // FLUSH_DOMAIN checks and commit
  cover_command(CmdFlushDomain, 0, 0, 3, 0, 0, 0, 0, 0, 0, CmdErrSlot, "flush without a slot");
  if (NumDomains < 64)
    cover_command(CmdFlushDomain, 0, 0, NumDomains, 0, 0, 0, 0, 0, 0, CmdErrRule,
                  "flush of a domain out of range");
  cover_command(CmdFlushDomain, 0, 0, 1, 0, 0, 0, 0, 0, 0, CmdOk, "flush");
  table_read(TblCam, 0, 0, 0, value);
  expect_true(!value[6], "flushed domain has no slot");
  wait_idle(5000);
endtask

// Random traffic while the mesh stop hands out the fewest outbound credits
// that the links allow: one snoop, one completion and two data-out credits
task automatic test_link_credit_starve();
  int unsigned domains;
  int unsigned snoops;
  domains = 2;
  watchdog_limit = 400000;
  mesh.out_limit[LinkSnp] = 1;
  mesh.out_limit[LinkCmp] = 1;
  mesh.out_limit[LinkDout] = 2;
  start_block(domains);
  foreach (cores[core]) begin
    cores[core].keep_percent = 50;
    cores[core].snoop_delay_max = 4;
    cores[core].keep_log = 1'b0;
  end
  make_pool(domains, 32);
  snoops = mesh.flits_in[LinkSnp];
  traffic_mix = MixRandom;
  traffic_percent = 30;
  traffic_limit = 1500;
  traffic_issued = 0;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(100);
  traffic_on = 1'b0;
  tb_info($sformatf("random traffic sent %0d requests, %0d snoops", traffic_issued,
                    mesh.flits_in[LinkSnp] - snoops));
  wait_idle(40000);
  expect_true(mesh.flits_in[LinkSnp] > snoops, "snoops sent with one snoop credit");
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  final_check(domains);
  wait_idle(5000);
endtask

// WRITEBACK of a modified line whose map entry was made invalid while the
// domain was not resident: pulled, refused and logged
task automatic test_wb_map_invalid();
  core_done_t done;
  line_addr_t addr;
  line_addr_t logged;
  int unsigned count;

  start_block(1);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);
  addr = tb_addr(1, 0, 4, 3);
  do_request(0, ReqRdUnique, addr, done);
  expect_true(!done.error && done.state == MesiM, "RD_UNIQUE granted M");
  void'(cores[0].store(addr));

  // Restore the domain with its map entry invalid
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b0, 1), "CAM entry cleared");
  table_write_ok(TblLlcMap, 0, 0, 0, map_value(0, 0, 1'b0, 1), "LLC map entry invalid");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM entry restored");

  cover_clear_log(ErrRequest);
  do_request(0, ReqWriteback, addr, done);
  expect_true(done.error, "WRITEBACK through an invalid map entry answered with ERROR");
  expect_true(cores[0].pulls > 0, "the refused write-back was pulled first");
  cover_error_log(ErrRequest, count, logged);
  expect_true(count == 1 && logged == addr, $sformatf(
              "ErrRequest counted %0d times at 0x%0h, expected once at 0x%0h", count, logged, addr));
  wait_idle(2000);
endtask

// WRITEBACK of a modified line whose chunk lost the domain's last LLC column
// to a release of another logical chunk mapped there
task automatic test_wb_no_column();
  core_done_t done;
  line_addr_t addr;
  line_addr_t logged;
  int unsigned count;
  bit error;

  start_block(1);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);
  reg_write(RegBudgetBase + 4, 32'd4, error);
  expect_true(!error, "budget written");
  addr = tb_addr(1, 0, 4, 3);
  do_request(0, ReqRdUnique, addr, done);
  expect_true(!done.error && done.state == MesiM, "RD_UNIQUE granted M");
  void'(cores[0].store(addr));

  // Move logical chunk 2 off chunk 0 and free the domain's only column there
  software_rules_kept = 1'b0;
  mig_give(1'b0, 4, 0, 1);
  cover_command(CmdMigrateRelease, 1'b0, 1'b1, 1, 0, 2, 0, 0, 4, 0, CmdOk,
                "release of the last column of chunk 0");

  cover_clear_log(ErrRequest);
  do_request(0, ReqWriteback, addr, done);
  expect_true(done.error, "WRITEBACK to a chunk without an owned LLC column answered with ERROR");
  cover_error_log(ErrRequest, count, logged);
  expect_true(count == 1 && logged == addr, $sformatf(
              "ErrRequest counted %0d times at 0x%0h, expected once at 0x%0h", count, logged, addr));
  do_request(1, ReqRdShared, tb_addr(1, 0, 5, 3), done);
  expect_true(done.error, "read of that chunk answered with ERROR");
  wait_idle(2000);
endtask

// UPGRADE of a line whose filter entry lists only the requester. A sharer that drops its copy
// silently stays listed and is snooped, so the entry is cleared by a write-back first and the
// requester then upgrades from E, which the UPGRADE row allows for an exclusive entry.
task automatic test_upgrade_sole_sharer();
  core_done_t done;
  line_addr_t addr;
  int unsigned snoops[$];
  int unsigned reads;
  int unsigned version;

  start_block(1);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);
  cores[0].upgrade_from_e = 1'b1;
  addr = tb_addr(1, 1, 6, 4);

  // Two sharers, then the second drops its copy silently
  do_request(0, ReqRdShared, addr, done);
  expect_true(done.state == MesiE, "first reader granted E");
  do_request(1, ReqRdShared, addr, done);
  expect_true(done.state == MesiS && cores[0].state_of(addr) == MesiS, "both cores share the line");
  expect_true(cores[1].drop(addr), "core 1 drops its shared copy");

  // The dropped sharer is still listed, so the UPGRADE snoops it
  foreach (cores[core]) snoops.push_back(cores[core].snoops_got[SnpInv]);
  do_request(0, ReqUpgrade, addr, done);
  expect_true(!done.error && !done.with_data && done.state == MesiM,
              "UPGRADE beside a listed sharer granted M without data");
  expect_true(cores[1].snoops_got[SnpInv] == snoops[1] + 1,
              "the silently dropped sharer got SNP_INV");

  // A write-back clears the entry, and the line comes back E from the LLC
  do_request(0, ReqWriteback, addr, done);
  expect_true(!done.error, "write-back of the upgraded line done");
  reads = memory.reads;
  do_request(0, ReqRdShared, addr, done);
  expect_true(done.state == MesiE && memory.reads == reads, "line read back E from the LLC");

  // UPGRADE from the only listed core: GRANT alone, no snoop, no data
  snoops.delete();
  foreach (cores[core]) snoops.push_back(cores[core].snoops_got[SnpInv] +
                                         cores[core].snoops_got[SnpShared]);
  do_request(0, ReqUpgrade, addr, done);
  expect_true(!done.error && !done.with_data && done.state == MesiM,
              "UPGRADE of the only listed core granted M without data");
  foreach (cores[core])
    expect_true(cores[core].snoops_got[SnpInv] + cores[core].snoops_got[SnpShared] ==
                    snoops[core], $sformatf("core %0d got no snoop for the sole UPGRADE", core));
  expect_true(memory.reads == reads, "the sole UPGRADE read no memory");
  version = model.latest_of(addr);
  expect_true(cores[0].cache[addr].version == version, "the upgraded core wrote the line");

  // The new value reaches another core through the LLC
  do_request(0, ReqWriteback, addr, done);
  do_request(2, ReqRdShared, addr, done);
  expect_true(!done.error && cores[2].cache[addr].version == version,
              "another core reads the value written after the sole UPGRADE");
  empty_caches();
  final_check(1);
  wait_idle(5000);
endtask

// Modified lines in several cores, snooped by reads of the others while the mesh holds one
// inbound link. A DATA answer and its beats are not ordered, so the block must take either
// without the other, serve no read until both have come, and return every credit.
task automatic inbound_hold_round(bit hold_din, int unsigned round, output int unsigned snooped);
  int unsigned owners;
  int unsigned served;
  int uids[$];
  int unsigned readers[$];
  line_addr_t lines[$];
  core_done_t done;

  owners = NumCores / 2;
  snooped = 0;
  for (int unsigned core = 0; core < owners; core++) begin
    for (int unsigned line = 0; line < 4; line++) begin
      lines.push_back(tb_addr(1, line, core, 20 + round));
      do_request(core, ReqRdUnique, lines[$], done);
      expect_true(done.state == MesiM, $sformatf("core %0d holds %s modified", core,
                                                 addr_str(lines[$])));
    end
  end

  // Hold the link, then let each reader take its owner's lines
  if (hold_din) mesh.din_hold = 1'b1;
  else mesh.rsp_hold = 1'b1;
  foreach (lines[index]) begin
    int uid;
    int unsigned reader;
    reader = owners + index / 4;
    request(reader, index % 2 == 0 ? ReqRdShared : ReqRdUnique, lines[index], uid);
    uids.push_back(uid);
    readers.push_back(reader);
    snooped++;
  end
  tick(400);
  served = 0;
  foreach (uids[index]) if (cores[readers[index]].done_log.exists(uids[index])) served++;
  tb_info($sformatf(
          "%s held for 400 cycles: %0d of %0d reads served, %0d completion-in and %0d data-in cycles without a credit",
          hold_din ? "data-in" : "completion-in", served, uids.size(), mesh.rsp_starved,
          mesh.din_starved));
  expect_true(served == 0, $sformatf("no read served before its snoop data arrived (%0d served)",
                                     served));
  mesh.din_hold = 1'b0;
  mesh.rsp_hold = 1'b0;
  foreach (uids[index]) begin
    wait_done(readers[index], uids[index], done);
    expect_true(!done.error && done.with_data, "read of a snooped modified line served");
  end
endtask

// Data-in held with DATA answers sent, then completion-in held with beats sent
task automatic test_inbound_link_hold();
  int unsigned snooped;
  longint unsigned rsp_before;
  longint unsigned din_before;

  watchdog_limit = 400000;
  start_block(1);
  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'(1);
    cores[core].keep_percent = 0;
  end

  for (int unsigned round = 0; round < 2; round++) begin
    rsp_before = mesh.rsp_starved;
    din_before = mesh.din_starved;
    inbound_hold_round(round == 0, round, snooped);
    wait_idle(20000);
    tick(20);
    tb_info($sformatf(
            "round %0d: %0d snooped reads, %0d cycles of completion-in and %0d of data-in without a credit",
            round, snooped, mesh.rsp_starved - rsp_before, mesh.din_starved - din_before));
    expect_true(mesh.in_credits_full(), $sformatf(
                "every inbound credit returned (request %0d, completion-in %0d, data-in %0d)",
                mesh.req_credits, mesh.rsp_credits, mesh.din_credits));
  end
  empty_caches();
  final_check(1);
  wait_idle(5000);
endtask

// Random traffic while the inbound credits take a long way back to the mesh stop, so that
// completion-in flits and data-in beats wait for credits. The specification allows any credit
// loop on these links and only the throughput targets assume a short one.
task automatic test_inbound_credit_delay();
  int unsigned domains;
  longint unsigned rsp_before;
  longint unsigned din_before;

  domains = 2;
  watchdog_limit = 600000;
  start_block(domains);
  mesh.in_credit_delay = 24;
  rsp_before = mesh.rsp_starved;
  din_before = mesh.din_starved;
  foreach (cores[core]) begin
    cores[core].keep_percent = 30;
    cores[core].keep_log = 1'b0;
  end
  make_pool(domains, 64);
  traffic_mix = MixRandom;
  traffic_percent = 60;
  traffic_limit = 3000;
  traffic_issued = 0;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(100);
  traffic_on = 1'b0;
  wait_idle(40000);
  tick(2 * mesh.in_credit_delay);
  tb_info($sformatf(
          "credit return of %0d cycles: %0d requests, %0d completion-in and %0d data-in cycles without a credit",
          mesh.in_credit_delay, traffic_issued, mesh.rsp_starved - rsp_before,
          mesh.din_starved - din_before));

  // Check the waits, every credit back and every line against the model
  expect_true(mesh.rsp_starved > rsp_before, "a completion-in flit waited for a credit");
  expect_true(mesh.din_starved > din_before, "a data-in beat waited for a credit");
  expect_true(mesh.in_credits_full(), $sformatf(
              "every inbound credit returned (request %0d, completion-in %0d, data-in %0d)",
              mesh.req_credits, mesh.rsp_credits, mesh.din_credits));
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  mesh.in_credit_delay = 0;
  final_check(domains);
  wait_idle(5000);
  report_hit_latency();
endtask

task automatic run_cover_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "axi_error_response": test_axi_error_response();
    "axi_read_interleave": test_axi_read_interleave();
    "reset_in_window": test_reset_in_window();
    "reg_refusals": test_reg_refusals();
    "cmd_checks": test_cmd_checks();
    "link_credit_starve": test_link_credit_starve();
    "wb_map_invalid": test_wb_map_invalid();
    "wb_no_column": test_wb_no_column();
    "upgrade_sole_sharer": test_upgrade_sole_sharer();
    "inbound_link_hold": test_inbound_link_hold();
    "inbound_credit_delay": test_inbound_credit_delay();
    default: found = 1'b0;
  endcase
endtask
