// Protocol race tests

// Give domain 1 the first columns of chunk 0 in both arrays and map logical chunk 0 there
task automatic protocol_partition(int unsigned llc_columns, int unsigned sf_first,
                                  int unsigned sf_columns);
  longint unsigned ready;
  bit error;

  reset_dut(16);
  wait_ready(ready);
  for (int unsigned column = 0; column < llc_columns; column++)
    table_write_ok(TblLlcOwner, 0, 0, column, owner_value(1'b0, 1), "LLC owner");
  for (int unsigned column = sf_first; column < sf_first + sf_columns; column++)
    table_write_ok(TblSfOwner, 0, 0, column, owner_value(1'b0, 1), "filter owner");
  table_write_ok(TblLlcMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "LLC map");
  table_write_ok(TblSfMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "filter map");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
  reg_write(RegBudgetBase + 4, 32'd16, error);
  expect_true(!error, "budget written");
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);
  tb_info($sformatf(
          "partition: domain 1 owns LLC columns 0..%0d and filter columns %0d..%0d of chunk 0",
          llc_columns - 1,
          sf_first,
          sf_first + sf_columns - 1
          ));
endtask

task automatic protocol_wait_sent(int unsigned core);
  longint unsigned start;
  start = tb_cycle;
  while (cores[core].req_q.size() > 0) begin
    tick(1);
    if (tb_cycle - start > 5000) fail_now($sformatf("core %0d request never sent", core));
  end
endtask

// Take a request flit back from the core before the mesh sends it
function automatic mesh_req_t protocol_hold_flit(int unsigned core);
  return cores[core].req_q.pop_back();
endfunction

function automatic int unsigned protocol_txn(int unsigned core, int uid);
  foreach (cores[core].txns[number]) if (cores[core].txns[number].uid == uid) return number;
  return 0;
endfunction

task automatic protocol_wait_snoop(int unsigned core, snp_op_e op, int unsigned seen, string what);
  longint unsigned start;
  start = tb_cycle;
  while (cores[core].snoops_got[op] == seen) begin
    tick(1);
    if (tb_cycle - start > 5000) fail_now($sformatf("%s never arrived", what));
  end
endtask

// Run a command and check its status and its hold time on the observation port
task automatic protocol_migrate_done(bit sf, string label);
  logic [31:0] result;
  int unsigned length;
  int unsigned expected;

  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("%s: command status %0d", label, result[2:0]));
  tick(16);
  expected = sf ? SpecSfWindow : SpecLlcWindow;
  if (sf) length = mesh.sf_windows.size() > 0 ? mesh.sf_windows[$] : 0;
  else length = mesh.llc_windows.size() > 0 ? mesh.llc_windows[$] : 0;
  $display("MEASURE %s_hold %0d %0d", label, length, expected);
  expect_true(length == expected, $sformatf(
              "%s: window of %0d cycles, expected %0d", label, length, expected));
endtask

// Fill filter column 1 at the offset, then give column 0 to the domain, so
// that the line allocated next lands in column 0 and a MIGRATE of column 0
// into column 1 displaces it
task automatic protocol_full_destination(int unsigned offset);
  core_done_t done;
  bit error;

  protocol_partition(2, 1, 1);
  for (int unsigned tag = 11; tag <= 14; tag++) begin
    do_request(tag - 7, ReqRdShared, tb_addr(1, 0, offset, tag), done);
    expect_true(!done.error, $sformatf("filler %0d read", tag));
  end
  table_write(TblSfOwner, 0, 0, 0, owner_value(1'b0, 1), error);
  expect_true(!error, "empty filter column 0 given to the domain");
endtask

// BACK_INV of a displaced entry waits behind a grant that the core has not taken
task automatic test_binv_after_grant();
  core_done_t done;
  line_addr_t addr;
  int uid;
  bit error;
  int unsigned back_invs;
  int unsigned version;
  int unsigned offset;

  watchdog_limit = 300000;
  offset = 5;
  addr = tb_addr(1, 0, offset, 1);
  protocol_full_destination(offset);

  // Hold core 1's grant on the data-out link
  mesh.out_take_percent[LinkDout] = 0;
  request(1, ReqRdUnique, addr, uid);
  begin
    longint unsigned start;
    start = tb_cycle;
    while (mesh.dout_buf.size() < 2) begin
      tick(1);
      if (tb_cycle - start > 5000) fail_now("RD_UNIQUE grant never sent");
    end
  end
  tb_info("grant to core 1 sent and held");

  // Filter MIGRATE of column 0 into the full column 1
  back_invs = cores[1].snoops_got[SnpBackInv];
  push_command(CmdMigrate, 1'b1, 1, 0, 0, 0, 0, 1, error);
  expect_true(!error, "filter MIGRATE pushed");
  protocol_migrate_done(1'b1, "binv_after_grant");
  tb_info("filter window committed with the grant still held");
  tick(200);
  expect_true(cores[1].snoops_got[SnpBackInv] == back_invs,
              "no BACK_INV to core 1 while its grant is held");

  // Deliver the grant, which the core takes as M and stores to
  mesh.out_take_percent[LinkDout] = 100;
  wait_done(1, uid, done);
  expect_true(!done.error && done.state == MesiM, "core 1 granted M");
  version = model.latest_of(addr);
  expect_true(cores[1].state_of(addr) == MesiM, "core 1 holds its store");
  protocol_wait_snoop(1, SnpBackInv, back_invs, "BACK_INV to core 1 after its CompAck");
  tb_info("BACK_INV reached core 1 after its CompAck");
  tick(20);
  expect_true(cores[1].state_of(addr) == MesiI, "core 1 gave up the line to BACK_INV");

  // Core 0 must see core 1's store
  do_request(0, ReqRdShared, addr, done);
  expect_true(!done.error && done.with_data, "core 0 read completes");
  expect_true(cores[0].cache.exists(addr) && cores[0].cache[addr].version == version, $sformatf(
              "core 0 read version %0d of core 1's store", version));
  wait_idle(5000);
endtask

// A read turned back by a closed block waits for the BACK_INV of its line
task automatic test_first_pass_behind_binv();
  core_done_t done;
  line_addr_t addr;
  int uid;
  bit error;
  int unsigned version;
  int unsigned offset;
  longint unsigned start;
  longint unsigned released;

  watchdog_limit = 300000;
  offset = 9;
  addr = tb_addr(1, 0, offset, 2);
  protocol_full_destination(offset);
  do_request(1, ReqRdShared, addr, done);
  expect_true(done.state == MesiE, "core 1 holds the line E");
  cores[1].hold_back_inv = 1'b1;

  // Read of core 0 while the filter blocks are closed
  push_command(CmdMigrate, 1'b1, 1, 0, 0, 0, 0, 1, error);
  expect_true(!error, "filter MIGRATE pushed");
  start = tb_cycle;
  while (!mesh.sf_closed_prev) begin
    tick(1);
    if (tb_cycle - start > 20000) fail_now("filter window never opened");
  end
  request(0, ReqRdShared, addr, uid);
  protocol_wait_sent(0);
  expect_true(mesh.sf_closed_prev, "core 0's read sent while the filter blocks are closed");
  expect_true(cores[1].store(addr), "core 1 stores to its E copy");
  version = model.latest_of(addr);

  // Answer BACK_INV only after a delay
  start   = tb_cycle;
  while (cores[1].held_q.size() == 0) begin
    tick(1);
    if (tb_cycle - start > 5000) fail_now("BACK_INV to core 1 never arrived");
  end
  tb_info("BACK_INV to core 1 held for 60 cycles");
  tick(60);
  expect_true(!cores[0].done_log.exists(uid), "no grant to core 0 before core 1 answers BACK_INV");
  released = tb_cycle;
  cores[1].hold_back_inv = 1'b0;
  cores[1].release_held();

  wait_done(0, uid, done);
  expect_true(!done.error && (done.state == MesiS || done.state == MesiE), $sformatf(
              "core 0 granted %s, expected S or E", mesi_str(done.state)));
  expect_true(done.cycle > released, "core 0 granted after the BACK_INV answer");
  expect_true(cores[0].cache.exists(addr) && cores[0].cache[addr].version == version, $sformatf(
              "core 0 read version %0d of core 1's store", version));
  protocol_migrate_done(1'b1, "first_pass_behind_binv");
  wait_idle(5000);
endtask

// Write-backs sent right behind a read that needs a filter victim among their lines
task automatic test_first_pass_binv_push();
  core_done_t done;
  line_addr_t lines[4];
  line_addr_t target;
  int uids[4];
  int uid;
  int unsigned txns[4];
  int unsigned txn;
  int unsigned back_invs[4];
  int unsigned pulls[4];
  int unsigned pushed;
  int unsigned covered;
  int unsigned offset;
  int victim;
  bit all_done;
  longint unsigned start;
  longint unsigned read_issue;
  longint unsigned sent_at;
  longint unsigned wb_issue[4];

  watchdog_limit = 300000;
  protocol_partition(2, 0, 1);
  covered = 0;

  for (int unsigned gap = 0; gap < 12; gap++) begin
    offset = gap + 2;
    target = tb_addr(1, 0, offset, 30);

    // Four cores hold one line each in M, which fills the domain's filter ways
    for (int unsigned index = 0; index < 4; index++) begin
      lines[index] = tb_addr(1, 0, offset, 20 + index);
      do_request(index + 1, ReqRdUnique, lines[index], done);
      expect_true(done.state == MesiM, $sformatf("gap %0d: line %0d held M", gap, index));
      back_invs[index] = cores[index+1].snoops_got[SnpBackInv];
      pulls[index] = cores[index+1].pulls;
      wb_issue[index] = 0;
    end

    // Read of a fifth line, then the write-backs of all four, noting the
    // first issue of each pass
    request(0, ReqRdShared, target, uid);
    txn = protocol_txn(0, uid);
    read_issue = 0;
    sent_at = 0;
    start = tb_cycle;
    do begin
      tick(1);
      if (sent_at == 0 && cores[0].req_q.size() == 0) sent_at = tb_cycle;
      if (sent_at != 0 && tb_cycle == sent_at + gap) begin
        for (int unsigned index = 0; index < 4; index++) begin
          request(index + 1, ReqWriteback, lines[index], uids[index]);
          txns[index] = protocol_txn(index + 1, uids[index]);
        end
      end
      if (obs_o.issue_valid && obs_o.issue_first) begin
        if (read_issue == 0 && obs_o.issue_core == 0 && obs_o.issue_txn == txn_id_t'(txn))
          read_issue = tb_cycle;
        for (int unsigned index = 0; index < 4; index++)
        if (sent_at != 0 && tb_cycle >= sent_at + gap && wb_issue[index] == 0 &&
              obs_o.issue_core == core_id_t'(index + 1) &&
              obs_o.issue_req == ReqWriteback && obs_o.issue_txn == txn_id_t'(txns[index]))
          wb_issue[index] = tb_cycle;
      end
      all_done = cores[0].done_log.exists(uid) && sent_at != 0 && tb_cycle > sent_at + gap;
      for (int unsigned index = 0; index < 4; index++)
      all_done = all_done && cores[index+1].done_log.exists(uids[index]);
      if (tb_cycle - start > 5000) fail_now($sformatf("gap %0d: requests never completed", gap));
    end while (!all_done);

    done = cores[0].done_log[uid];
    expect_true(!done.error && done.state == MesiE, $sformatf(
                "gap %0d: read of the fifth line granted E", gap));
    for (int unsigned index = 0; index < 4; index++) begin
      expect_true(!cores[index+1].done_log[uids[index]].error, $sformatf(
                  "gap %0d: write-back %0d completes", gap, index));
      expect_true(cores[index+1].pulls == pulls[index] + 1, $sformatf(
                  "gap %0d: write-back %0d pulled once", gap, index));
    end
    wait_idle(5000);

    // At most one entry was the victim, and only while it was still listed
    pushed = 0;
    victim = -1;
    for (int unsigned index = 0; index < 4; index++) begin
      if (cores[index+1].snoops_got[SnpBackInv] != back_invs[index]) victim = int'(index);
      pushed += cores[index+1].snoops_got[SnpBackInv] - back_invs[index];
    end
    expect_true(pushed <= 1, $sformatf("gap %0d: %0d BACK_INV for the four lines", gap, pushed));
    tb_info($sformatf(
            "gap %0d: read issued at %0d, write-backs %0d %0d %0d %0d, victim %0d",
            gap,
            read_issue,
            wb_issue[0],
            wb_issue[1],
            wb_issue[2],
            wb_issue[3],
            victim
            ));
    if (victim >= 0) covered++;

    // Every write-back value must be readable
    for (int unsigned index = 0; index < 4; index++) begin
      do_request(5, ReqRdShared, lines[index], done);
      expect_true(!done.error && done.with_data, $sformatf("gap %0d: line %0d read back", gap, index
                  ));
      expect_true(cores[5].cache.exists(lines[index]
                  ) && cores[5].cache[lines[index]].version == model.latest_of(lines[index]),
                  $sformatf("gap %0d: line %0d returns the written-back version", gap, index));
      void'(cores[5].drop(lines[index]));
    end
    void'(cores[0].drop(target));
  end
  expect_true(covered >= 1, $sformatf(
              "%0d rounds in which a write-back met the BACK_INV of its own line", covered));
  wait_idle(5000);
endtask

// UPGRADE of a sharer that lost its copy to an earlier RD_UNIQUE
task automatic test_stale_upgrade_after_snoop();
  core_done_t done;
  line_addr_t addr;
  mesh_req_t flit;
  int upgrade_uid;
  int unique_uid;
  int unsigned version;
  longint unsigned unique_done;

  addr = tb_addr(1, 1, 6, 3);
  start_block(1);
  do_request(0, ReqRdShared, addr, done);
  do_request(1, ReqRdShared, addr, done);
  expect_true(cores[0].state_of(addr) == MesiS && cores[1].state_of(addr) == MesiS,
              "both cores hold the line S");

  // Core 0's UPGRADE is held back while core 1's RD_UNIQUE goes first. Core 1
  // drops its copy silently first, because the L2 sends RD_UNIQUE only for a
  // line that it does not hold.
  request(0, ReqUpgrade, addr, upgrade_uid);
  flit = protocol_hold_flit(0);
  expect_true(!cores[0].drop(addr), "the L2 keeps its copy while its UPGRADE is pending");
  expect_true(cores[1].drop(addr), "core 1 drops its S copy");
  request(1, ReqRdUnique, addr, unique_uid);
  wait_done(1, unique_uid, done);
  unique_done = done.cycle;
  expect_true(!done.error && done.state == MesiM, "core 1 granted M");
  version = model.latest_of(addr);
  expect_true(cores[0].snoops_got[SnpInv] == 1, "core 0 got SNP_INV");
  expect_true(cores[0].state_of(addr) == MesiI, "core 0 dropped its copy");

  tb_info("core 1 holds M, sending core 0's UPGRADE");
  tick(20);
  cores[0].req_q.push_back(flit);
  wait_done(0, upgrade_uid, done);
  expect_true(!done.error && done.with_data && done.state == MesiM,
              "stale UPGRADE answered with data and M");
  expect_true(cores[1].snoops_got[SnpInv] == 1, "core 1 got SNP_INV before the grant");
  expect_true(cores[1].state_of(addr) == MesiI, "core 1 gave up the line");
  expect_true(done.cycle > unique_done, "the UPGRADE was served second");
  expect_true(model.latest_of(addr) == version + 1, $sformatf(
              "core 0 stored over version %0d (latest %0d)", version, model.latest_of(addr)));
  wait_idle(2000);
endtask

// A write-back buffer that gave its data to one snoop answers the next with NO_COPY
task automatic test_wb_buffer_second_snoop();
  core_done_t done;
  line_addr_t addr;
  mesh_req_t flit;
  int wb_uid;
  int unsigned pulls;
  longint unsigned held_at;

  addr = tb_addr(1, 2, 8, 4);
  start_block(1);
  do_request(1, ReqRdUnique, addr, done);
  expect_true(done.state == MesiM && model.latest_of(addr) == 1, "core 1 holds version 1 in M");

  // Core 1 writes the line back, and the flit is held for 100 cycles
  pulls = cores[1].pulls;
  request(1, ReqWriteback, addr, wb_uid);
  flit = protocol_hold_flit(1);
  held_at = tb_cycle;

  do_request(0, ReqRdShared, addr, done);
  expect_true(!done.error && done.state == MesiS, $sformatf(
              "core 0 granted %s, expected S", mesi_str(done.state)));
  expect_true(cores[1].snoops_got[SnpShared] == 1, "core 1 got SNP_SHARED");
  expect_true(cores[0].cache[addr].version == 1, "core 0 read version 1 from the buffer");

  do_request(0, ReqUpgrade, addr, done);
  expect_true(!done.error && !done.with_data && done.state == MesiM,
              "core 0's UPGRADE gets a dataless grant of M");
  expect_true(cores[1].snoops_got[SnpInv] == 1, "core 1 got SNP_INV for its stale entry");

  tb_info("core 0 holds M, sending core 1's late WRITEBACK");
  while (tb_cycle < held_at + 100) tick(1);
  cores[1].req_q.push_back(flit);
  wait_done(1, wb_uid, done);
  expect_true(!done.error, "the late WRITEBACK completes");
  expect_true(cores[1].pulls == pulls + 1, "its data was pulled once");

  // Core 0's store must survive the discarded write-back
  do_request(1, ReqRdShared, addr, done);
  expect_true(!done.error && done.with_data, "core 1 reads the line again");
  expect_true(
      cores[1].cache[addr].version == model.latest_of(addr), $sformatf(
      "core 1 read version %0d, latest %0d", cores[1].cache[addr].version, model.latest_of(addr)));
  expect_true(model.latest_of(addr) == 2, "core 0's store is the latest version");
  wait_idle(2000);
endtask

// A memory fill that returns while its block is closed goes to the requester at once and is
// placed in the LLC after the commit
task automatic test_fill_closed_block();
  core_done_t done;
  line_addr_t addr;
  int uid;
  bit error;
  int unsigned reads;
  int unsigned column;

  watchdog_limit = 300000;
  protocol_partition(2, 0, 1);

  for (int unsigned round = 0; round < 2; round++) begin
    column = round;
    addr = tb_addr(1, 0, 9 + round, 7);
    memory.latency = 600;

    // Miss first, then the MIGRATE, so the fill returns inside the window
    reg_write(RegCmdSrc, cmd_block_value(0, column, 0), error);
    reg_write(RegCmdDst, cmd_block_value(0, 1 - column, 0), error);
    request(0, ReqRdShared, addr, uid);
    protocol_wait_sent(0);
    reg_write(RegCmdCtrl, cmd_ctrl_value(CmdMigrate, 1'b0, 1'b0, 1, 0, 0), error);
    expect_true(!error, $sformatf("round %0d: MIGRATE pushed", round));

    wait_done(0, uid, done);
    expect_true(!done.error && done.state == MesiE, $sformatf(
                "round %0d: core 0 granted %s, expected E", round, mesi_str(done.state)));
    expect_true(cores[0].cache[addr].version == 0, $sformatf(
                "round %0d: core 0 read the memory value", round));
    expect_true(mesh.llc_closed_prev && done.cycle >= mesh.llc_closed_from, $sformatf(
                "round %0d: the grant came while the blocks were closed", round));
    tb_info($sformatf(
            "round %0d: grant at cycle %0d, blocks closed from cycle %0d",
            round,
            done.cycle,
            mesh.llc_closed_from
            ));
    protocol_migrate_done(1'b0, $sformatf("fill_closed_block_%0d", round));

    // The fill was placed after the commit, so the next read hits
    memory.latency = 80;
    expect_true(cores[0].drop(addr), "core 0 drops its clean copy");
    reads = memory.reads;
    do_request(1, ReqRdShared, addr, done);
    expect_true(!done.error && done.with_data, $sformatf("round %0d: core 1 read completes", round
                ));
    expect_true(cores[1].cache[addr].version == 0, $sformatf(
                "round %0d: core 1 read the memory value", round));
    expect_true(memory.reads == reads, $sformatf(
                "round %0d: the fill for the closed block was kept (%0d memory reads)",
                round,
                memory.reads - reads
                ));
    void'(cores[1].drop(addr));
  end
  wait_idle(5000);
endtask

// Read first passes issued in the last request slots before a commit
task automatic test_closed_pass_after_commit();
  core_done_t done;
  line_addr_t addr;
  int uid;
  bit error;
  int unsigned txn;
  int unsigned version;
  int unsigned covered;
  longint unsigned delay;
  longint unsigned start;
  longint unsigned commit;
  longint unsigned first_issue;
  longint unsigned send_at;

  watchdog_limit = 300000;
  addr = tb_addr(1, 0, 3, 5);
  protocol_partition(2, 0, 1);

  // Place a dirty line in the LLC
  do_request(2, ReqRdUnique, addr, done);
  do_request(2, ReqWriteback, addr, done);
  version = model.latest_of(addr);

  // Measure the request-to-issue delay of an idle block
  request(1, ReqRdShared, addr, uid);
  txn = protocol_txn(1, uid);
  start = cores[1].txns[txn].start;
  first_issue = 0;
  while (!cores[1].done_log.exists(
      uid
  )) begin
    tick(1);
    if (first_issue == 0 && obs_o.issue_valid && obs_o.issue_first && obs_o.issue_core == 1 &&
        obs_o.issue_txn == txn_id_t'(txn))
      first_issue = tb_cycle;
    if (tb_cycle - start > 5000) fail_now("read before the windows never completed");
  end
  expect_true(first_issue != 0, "issue of the read seen on the observation port");
  delay = first_issue - start;
  tb_info($sformatf("a request issues %0d cycles after the core sends it", delay));
  void'(cores[1].drop(addr));

  // Aim one read at each slot from 7 before the commit to 1 after it
  covered = 0;
  for (int unsigned round = 0; round < 9; round++) begin
    push_command(CmdMigrate, 1'b0, 1, 0, 0, round % 2, 0, 1 - round % 2, error);
    expect_true(!error, $sformatf("round %0d: MIGRATE pushed", round));
    start = tb_cycle;
    while (!mesh.llc_closed_prev) begin
      tick(1);
      if (tb_cycle - start > 20000) fail_now("LLC window never opened");
    end
    commit  = mesh.llc_closed_from + SpecLlcWindow - 9;
    send_at = commit - 7 + round - delay;
    while (tb_cycle < send_at) tick(1);

    request(1, ReqRdShared, addr, uid);
    txn = protocol_txn(1, uid);
    first_issue = 0;
    start = tb_cycle;
    while (!cores[1].done_log.exists(
        uid
    )) begin
      tick(1);
      if (first_issue == 0 && obs_o.issue_valid && obs_o.issue_first && obs_o.issue_core == 1 &&
          obs_o.issue_txn == txn_id_t'(txn))
        first_issue = tb_cycle;
      if (tb_cycle - start > 5000)
        fail_now($sformatf("round %0d: read near the commit never completed", round));
    end
    done = cores[1].done_log[uid];
    tb_info($sformatf(
            "round %0d: first pass issued %0d cycles from the commit slot, done %0d after it",
            round,
            longint'(first_issue) - longint'(commit),
            longint'(done.cycle) - longint'(commit)
            ));
    if (first_issue + 3 >= commit && first_issue < commit) covered++;
    expect_true(!done.error && done.with_data, $sformatf("round %0d: read completes", round));
    expect_true(
        done.cycle <= commit + 100, $sformatf(
        "round %0d: read done %0d cycles after the commit, limit 100", round, done.cycle - commit));
    expect_true(cores[1].cache[addr].version == version, $sformatf(
                "round %0d: read returned version %0d", round, version));
    void'(cores[1].drop(addr));
    protocol_migrate_done(1'b0, $sformatf("closed_pass_after_commit_%0d", round));
  end
  expect_true(covered >= 1, $sformatf(
              "%0d first passes issued in request slots 4 to 6 of the commit frame", covered));
  wait_idle(5000);
endtask

// Two fills of one set, issued a few slots apart, take different free ways
task automatic test_bypass_read_during_write();
  core_done_t done;
  line_addr_t first_addr;
  line_addr_t second_addr;
  int first_uid;
  int second_uid;
  int unsigned reads;
  int unsigned offset;

  watchdog_limit = 300000;
  protocol_partition(1, 0, 1);

  for (int unsigned gap = 0; gap < 8; gap++) begin
    offset = gap;

    // Two clean lines leave two free ways in the set
    for (int unsigned tag = 1; tag <= 2; tag++) begin
      do_request(2, ReqRdShared, tb_addr(1, 0, offset, tag), done);
      void'(cores[2].drop(tb_addr(1, 0, offset, tag)));
    end

    first_addr  = tb_addr(1, 0, offset, 40);
    second_addr = tb_addr(1, 0, offset, 41);
    request(0, ReqRdShared, first_addr, first_uid);
    tick(gap);
    request(1, ReqRdShared, second_addr, second_uid);
    wait_done(0, first_uid, done);
    expect_true(!done.error && done.with_data, $sformatf("gap %0d: first miss completes", gap));
    wait_done(1, second_uid, done);
    expect_true(!done.error && done.with_data, $sformatf("gap %0d: second miss completes", gap));
    void'(cores[0].drop(first_addr));
    void'(cores[1].drop(second_addr));

    tb_info($sformatf("gap %0d: both misses granted", gap));

    // Both fills found a free way, so both lines must hit
    reads = memory.reads;
    do_request(0, ReqRdShared, first_addr, done);
    expect_true(!done.error && cores[0].cache[first_addr].version == 0, $sformatf(
                "gap %0d: first line reads its memory value", gap));
    do_request(1, ReqRdShared, second_addr, done);
    expect_true(!done.error && cores[1].cache[second_addr].version == 0, $sformatf(
                "gap %0d: second line reads its memory value", gap));
    expect_true(
        memory.reads == reads, $sformatf(
        "gap %0d: both filled lines stayed in the LLC (%0d memory reads)", gap, memory.reads - reads
        ));
    void'(cores[0].drop(first_addr));
    void'(cores[1].drop(second_addr));
  end
  wait_idle(5000);
endtask

// Passes seen on the observation port while a test watches them
typedef struct {
  longint unsigned cycle;
  int unsigned     core;
  int unsigned     txn;
  int unsigned     domain;
  pipe_kind_e      kind;
  bit              first;
} protocol_pass_t;

protocol_pass_t protocol_passes[$];
bit protocol_watch_on;

task automatic protocol_watch();
  while (protocol_watch_on) begin
    tick(1);
    if (hold_is_pass(obs_o))
      protocol_passes.push_back('{cycle: tb_cycle, core: obs_o.issue_core,
                                  txn: obs_o.issue_txn, domain: obs_o.issue_domain,
                                  kind: obs_o.issue_kind, first: obs_o.issue_first});
  end
endtask

task automatic protocol_watch_start();
  protocol_passes.delete();
  protocol_watch_on = 1'b1;
  fork
    protocol_watch();
  join_none
endtask

// Cycle of the first pass of a request since a cycle, of one kind or (PopNone) its first pass
function automatic longint unsigned protocol_pass_at(int unsigned core, int unsigned txn,
                                                     pipe_kind_e kind, longint unsigned since);
  foreach (protocol_passes[index]) begin
    protocol_pass_t pass;
    pass = protocol_passes[index];
    if (pass.cycle < since || pass.core != core || pass.txn != txn) continue;
    if (kind == PopNone ? pass.first : pass.kind == kind) return pass.cycle;
  end
  return 0;
endfunction

// Read offered one cycle behind a fill that replaces its line
task automatic test_adjacent_pass_same_set();
  core_done_t done;
  line_addr_t a;
  line_addr_t b;
  int a_uid;
  int b_uid;
  int unsigned fill_delay;
  int unsigned read_delay;
  int unsigned held;
  int unsigned replaced;
  int unsigned covered;
  longint unsigned a_sent;
  longint unsigned b_sent;
  longint unsigned fill_issue;
  longint unsigned a_issue;
  longint unsigned a_ready;

  watchdog_limit = 400000;
  protocol_partition(1, 0, 2);
  hold_watch_start();
  protocol_watch_start();

  // Calibrate on a set of its own: a miss to its fill pass, and a request to its first pass
  fill_delay = '1;
  read_delay = '1;
  for (int unsigned tries = 0; tries < 4; tries++) begin
    line_addr_t line;
    line = tb_addr(1, 0, 15, 20 + tries);
    tick(tries + 1);
    b_sent = tb_cycle;
    request(1, ReqRdShared, line, b_uid);
    b_uid = protocol_txn(1, b_uid);
    while (cores[1].txns.exists(b_uid)) tick(1);
    tick(4);
    fill_issue = protocol_pass_at(1, b_uid, PopFill, b_sent);
    a_issue = protocol_pass_at(1, b_uid, PopNone, b_sent);
    expect_true(fill_issue != 0 && a_issue != 0, "calibration miss and its fill seen");
    if (fill_issue - b_sent < fill_delay) fill_delay = fill_issue - b_sent;
    if (a_issue - b_sent < read_delay) read_delay = a_issue - b_sent;
    void'(cores[1].drop(line));
  end
  tb_info($sformatf("idle block: first pass %0d cycles after the request, fill pass after %0d",
                    read_delay, fill_delay));

  held = 0;
  replaced = 0;
  covered = 0;
  for (int unsigned round = 0; round < 12; round++) begin
    int shift;
    int unsigned offset;
    bit missed;
    bit ready_at_fill;
    offset = round;
    shift = int'(round % 4) - 2;
    a = tb_addr(1, 0, offset, 1);
    b = tb_addr(1, 0, offset, 5);

    // A first, then three more lines, so that A is the least recently used of the four ways.
    // A is placed by a write-back of its unchanged value, because only a write-back leaves a
    // line in the LLC that no filter entry lists.
    cores[2].store_on_unique = 1'b0;
    do_request(2, ReqRdUnique, a, done);
    do_request(2, ReqWriteback, a, done);
    cores[2].store_on_unique = 1'b1;
    for (int unsigned tag = 2; tag <= 4; tag++) begin
      do_request(2, ReqRdShared, tb_addr(1, 0, offset, tag), done);
      void'(cores[2].drop(tb_addr(1, 0, offset, tag)));
    end

    // B's miss, then A's read timed so that its first pass is ready when B's fill issues
    b_sent = tb_cycle;
    request(1, ReqRdShared, b, b_uid);
    b_uid = protocol_txn(1, b_uid);
    while (longint'(tb_cycle) < longint'(b_sent + fill_delay - read_delay) + shift) tick(1);
    a_sent = tb_cycle;
    request(0, ReqRdShared, a, a_uid);
    a_uid = protocol_txn(0, a_uid);
    while (cores[0].txns.exists(a_uid) || cores[1].txns.exists(b_uid)) begin
      tick(1);
      if (tb_cycle - b_sent > 5000) fail_now($sformatf("round %0d: reads never completed", round));
    end
    tick(4);

    fill_issue = protocol_pass_at(1, b_uid, PopFill, b_sent);
    a_issue = protocol_pass_at(0, a_uid, PopNone, a_sent);
    a_ready = a_sent + read_delay;
    missed = model.last_mem_read.exists(a) && model.last_mem_read[a] >= a_sent;
    ready_at_fill = a_ready <= fill_issue + 1 && a_issue > fill_issue;
    tb_info($sformatf(
            "round %0d: fill of B issued at %0d, A ready at %0d and issued at %0d, A missed %0d",
            round, fill_issue - b_sent, a_ready - b_sent, a_issue - b_sent, missed));
    expect_true(fill_issue != 0 && a_issue != 0, $sformatf("round %0d: both passes seen", round));
    expect_true(a_issue != fill_issue + 1 && fill_issue != a_issue + 1, $sformatf(
                "round %0d: A's first pass and B's fill not in adjacent cycles", round));
    if (ready_at_fill) begin
      held++;
      expect_true(a_issue >= fill_issue + 2, $sformatf(
                  "round %0d: A's pass issued %0d cycles after the fill", round,
                  a_issue - fill_issue));
    end
    if (missed) replaced++;
    if (ready_at_fill && missed) covered++;
    expect_true(cores[0].cache.exists(a) && cores[0].cache[a].version == 0, $sformatf(
                "round %0d: core 0 read A's memory value", round));

    // B stays readable with its memory value
    void'(cores[0].drop(a));
    void'(cores[1].drop(b));
    do_request(3, ReqRdShared, b, done);
    expect_true(!done.error && cores[3].cache.exists(b) && cores[3].cache[b].version == 0,
                $sformatf("round %0d: B reads its memory value", round));
    void'(cores[3].drop(b));
  end
  protocol_watch_on = 1'b0;
  tb_info($sformatf("%0d rounds with A ready beside the fill, %0d in which the fill replaced A, %0d both",
                    held, replaced, covered));
  $display("MEASURE adjacent_pass_same_set_rounds %0d 1", covered);
  expect_true(covered >= 1, $sformatf(
              "%0d rounds in which A was ready beside the fill that replaced it", covered));
  wait_idle(5000);
  hold_watch_check();
endtask

// Another domain's write-back one cycle ahead of a fill on the same set, and one behind it
task automatic test_adjacent_other_domain_row();
  longint unsigned ready;
  core_done_t done;
  line_addr_t a;
  line_addr_t e;
  int a_uid;
  int e_uid;
  int unsigned fill_delay;
  int unsigned wb_delay;
  int unsigned after_wb;
  int unsigned before_wb;
  int unsigned evicted;
  longint unsigned a_sent;
  longint unsigned e_sent;
  longint unsigned fill_issue;
  longint unsigned wb_issue;

  watchdog_limit = 400000;
  reset_dut(16);
  wait_ready(ready);

  // Domains 1 and 2 own columns 0 and 1 of chunk 0 in both arrays, for logical chunk 0
  for (int unsigned domain = 1; domain <= 2; domain++) begin
    table_write_ok(TblLlcOwner, 0, 0, domain - 1, owner_value(1'b0, domain), "LLC owner");
    table_write_ok(TblSfOwner, 0, 0, domain - 1, owner_value(1'b0, domain), "filter owner");
    table_write_ok(TblLlcMap, domain - 1, 0, 0, map_value(0, 0, 1'b1, domain), "LLC map");
    table_write_ok(TblSfMap, domain - 1, 0, 0, map_value(0, 0, 1'b1, domain), "filter map");
    table_write_ok(TblCam, domain - 1, 0, 0, cam_value(1'b1, domain), "CAM");
  end
  foreach (cores[core]) cores[core].domain = domain_id_t'(core == 2 || core == 3 ? 2 : 1);
  hold_watch_start();
  protocol_watch_start();

  // Calibrate on a set of its own: a miss to its fill pass, and a write-back to its pass
  fill_delay = '1;
  wb_delay = '1;
  for (int unsigned tries = 0; tries < 4; tries++) begin
    line_addr_t line;
    tick(tries + 1);
    line = tb_addr(1, 0, 15, 20 + tries);
    a_sent = tb_cycle;
    request(0, ReqRdShared, line, a_uid);
    a_uid = protocol_txn(0, a_uid);
    while (cores[0].txns.exists(a_uid)) tick(1);
    tick(4);
    fill_issue = protocol_pass_at(0, a_uid, PopFill, a_sent);
    expect_true(fill_issue != 0, "calibration fill seen");
    if (fill_issue - a_sent < fill_delay) fill_delay = fill_issue - a_sent;
    void'(cores[0].drop(line));

    line = tb_addr(2, 0, 15, 20 + tries);
    do_request(2, ReqRdUnique, line, done);
    tick(tries + 1);
    e_sent = tb_cycle;
    request(2, ReqWriteback, line, e_uid);
    e_uid = protocol_txn(2, e_uid);
    while (cores[2].txns.exists(e_uid)) tick(1);
    tick(4);
    wb_issue = protocol_pass_at(2, e_uid, PopNone, e_sent);
    expect_true(wb_issue != 0, "calibration write-back pass seen");
    if (wb_issue - e_sent < wb_delay) wb_delay = wb_issue - e_sent;
  end
  tb_info($sformatf("idle block: fill pass %0d cycles after the miss, write-back pass %0d after its request",
                    fill_delay, wb_delay));

  after_wb = 0;
  before_wb = 0;
  evicted = 0;
  for (int unsigned round = 0; round < 14; round++) begin
    int shift;
    int unsigned set;
    int a_way;
    int e_way;
    int unsigned version;
    bd_llc_code_t code;
    shift = int'(round % 7) - 3;
    a = tb_addr(1, 0, round, 1);
    e = tb_addr(2, 0, round, 1);
    set = bd_llc_set(0, a);

    // E clean in domain 2's way, and modified in core 2
    do_request(2, ReqRdShared, e, done);
    expect_true(!done.error && done.state == MesiE, $sformatf("round %0d: core 2 holds E", round));
    expect_true(cores[2].store(e), $sformatf("round %0d: core 2 stores to E", round));
    version = model.latest_of(e);

    // A's miss, then E's write-back timed so that its pass issues beside A's fill
    a_sent = tb_cycle;
    request(0, ReqRdShared, a, a_uid);
    a_uid = protocol_txn(0, a_uid);
    while (longint'(tb_cycle) < longint'(a_sent + fill_delay) - longint'(wb_delay) + shift) tick(1);
    e_sent = tb_cycle;
    request(2, ReqWriteback, e, e_uid);
    e_uid = protocol_txn(2, e_uid);
    while (cores[0].txns.exists(a_uid) || cores[2].txns.exists(e_uid)) begin
      tick(1);
      if (tb_cycle - a_sent > 5000)
        fail_now($sformatf("round %0d: requests never completed", round));
    end
    tick(4);
    fill_issue = protocol_pass_at(0, a_uid, PopFill, a_sent);
    wb_issue = protocol_pass_at(2, e_uid, PopNone, e_sent);
    expect_true(fill_issue != 0 && wb_issue != 0, $sformatf("round %0d: both passes seen", round));
    tb_info($sformatf("round %0d: fill of A issued %0d cycles after E's write-back pass", round,
                      longint'(fill_issue) - longint'(wb_issue)));
    if (fill_issue == wb_issue + 1) after_wb++;
    if (wb_issue == fill_issue + 1) before_wb++;

    // Both ways are as their own passes left them
    bd_find_llc_way(set, a, a_way);
    bd_find_llc_way(set, e, e_way);
    expect_true(a_way >= 0 && e_way >= 0, $sformatf("round %0d: A and E both in the set", round));
    if (a_way >= 0) begin
      bd_read_llc_tag(set, a_way, code);
      expect_true(!code[BdLlcEntryBits-2], $sformatf("round %0d: A's way is clean", round));
    end
    if (e_way >= 0) begin
      bd_read_llc_tag(set, e_way, code);
      expect_true(code[BdLlcEntryBits-2], $sformatf("round %0d: E's way is dirty", round));
    end

    // Domain 2 reads five more lines of the set, which push E out with its value
    for (int unsigned tag = 2; tag <= 6; tag++) begin
      do_request(3, ReqRdShared, tb_addr(2, 0, round, tag), done);
      void'(cores[3].drop(tb_addr(2, 0, round, tag)));
    end
    wait_idle(5000);
    bd_find_llc_way(set, e, e_way);
    if (e_way < 0) begin
      line_addr_t stored;
      int unsigned stored_version;
      evicted++;
      void'(line_decode(memory.read_line(e), stored, stored_version));
      expect_true(stored == e && stored_version == version, $sformatf(
                  "round %0d: E written to memory with version %0d (memory holds %0d)", round,
                  version, stored_version));
    end

    // Both lines read back
    do_request(3, ReqRdShared, e, done);
    expect_true(!done.error && cores[3].cache.exists(e) && cores[3].cache[e].version == version,
                $sformatf("round %0d: E reads core 2's value", round));
    void'(cores[3].drop(e));
    void'(cores[0].drop(a));
    do_request(1, ReqRdShared, a, done);
    expect_true(!done.error && cores[1].cache.exists(a) && cores[1].cache[a].version == 0,
                $sformatf("round %0d: A reads its memory value", round));
    void'(cores[1].drop(a));
  end
  protocol_watch_on = 1'b0;
  tb_info($sformatf("fill one cycle after the write-back in %0d rounds, one cycle before it in %0d, E evicted in %0d",
                    after_wb, before_wb, evicted));
  $display("MEASURE adjacent_other_domain_fill_after_writeback %0d 1", after_wb);
  $display("MEASURE adjacent_other_domain_fill_before_writeback %0d 1", before_wb);
  expect_true(after_wb >= 1, $sformatf("%0d rounds with the fill in the cycle after the write-back",
                                       after_wb));
  expect_true(before_wb >= 1, $sformatf(
              "%0d rounds with the fill in the cycle before the write-back", before_wb));
  expect_true(evicted >= 1, $sformatf("%0d rounds in which E was evicted", evicted));
  wait_idle(5000);
  hold_watch_check();
endtask

task automatic run_protocol_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "binv_after_grant": test_binv_after_grant();
    "first_pass_behind_binv": test_first_pass_behind_binv();
    "first_pass_binv_push": test_first_pass_binv_push();
    "stale_upgrade_after_snoop": test_stale_upgrade_after_snoop();
    "wb_buffer_second_snoop": test_wb_buffer_second_snoop();
    "fill_closed_block": test_fill_closed_block();
    "closed_pass_after_commit": test_closed_pass_after_commit();
    "bypass_read_during_write": test_bypass_read_during_write();
    "adjacent_pass_same_set": test_adjacent_pass_same_set();
    "adjacent_other_domain_row": test_adjacent_other_domain_row();
    default: found = 1'b0;
  endcase
endtask
