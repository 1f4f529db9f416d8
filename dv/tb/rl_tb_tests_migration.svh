// Migration, filter resize and error-injection tests

// Window lengths derived from the slot schedule: the close slot, for each
// offset two row reads and two slots a way of a column (LLC) or four row
// slots (filter), and the commit slot, at one migration slot a frame
localparam int unsigned MigFrameCycles = 8;
localparam int unsigned MigLlcSlots = 1 + TbCfg.BlockSets * (2 + 2 * TbCfg.ColumnWays) + 1;
localparam int unsigned MigSfSlots = 1 + TbCfg.BlockSets * 4 + 1;
localparam int unsigned MigLlcHold = MigFrameCycles * MigLlcSlots;
localparam int unsigned MigSfHold = MigFrameCycles * MigSfSlots;

// Stored entry widths, below the check bits, for the error-injection masks
localparam int unsigned MigLlcEntryBits = llc_entry_width(TbCfg);
localparam int unsigned MigSfEntryBits = sf_entry_width(TbCfg);

function automatic int unsigned mig_key(int unsigned core, int uid);
  return core * 256 + protocol_txn(core, uid);
endfunction

function automatic int unsigned mig_binv_count(int unsigned core, line_addr_t addr);
  logic [LineAddrWidth+MaxCoreWidth-1:0] key;
  key = {core_id_t'(core), addr};
  return mig_binv_seen.exists(key) ? mig_binv_seen[key] : 0;
endfunction

function automatic int unsigned mig_writes_of(line_addr_t addr);
  return mig_mem_writes.exists(addr) ? mig_mem_writes[addr] : 0;
endfunction

// Give a block of one array to a domain
task automatic mig_give(bit sf, int unsigned chunk, int unsigned column, int unsigned domain);
  table_write_ok(sf ? TblSfOwner : TblLlcOwner, 0, chunk, column, owner_value(1'b0, domain),
                 $sformatf("%s owner of chunk %0d column %0d", sf ? "filter" : "LLC", chunk, column
                 ));
endtask

// Map one logical chunk of a slot in both arrays
task automatic mig_map(int unsigned slot, int unsigned lchunk, int unsigned llc_chunk,
                       int unsigned sf_chunk, int unsigned domain);
  table_write_ok(TblLlcMap, slot, lchunk, 0, map_value(llc_chunk, 0, 1'b1, domain), "LLC map");
  table_write_ok(TblSfMap, slot, lchunk, 0, map_value(sf_chunk, 0, 1'b1, domain), "filter map");
endtask

task automatic mig_set_budget(int unsigned domain, int unsigned units);
  bit error;
  reg_write(RegBudgetBase + 16'(4 * domain), units, error);
  expect_true(!error, $sformatf("budget of domain %0d written", domain));
endtask

// Push a command with every field of CMD_CTRL given
task automatic mig_push(cmd_kind_e kind, bit sf, bit free_src, int unsigned domain,
                        int unsigned new_owner, int unsigned group, int unsigned lchunk,
                        int unsigned src_chunk, int unsigned src_column, int unsigned dst_chunk,
                        int unsigned dst_column, output bit error);
  bit unused;
  reg_write(RegCmdSrc, cmd_block_value(src_chunk, src_column, lchunk), unused);
  reg_write(RegCmdDst, cmd_block_value(dst_chunk, dst_column, 0), unused);
  reg_write(RegCmdCtrl, cmd_ctrl_value(kind, sf, free_src, domain, new_owner, group), error);
endtask

// Wait for a command result and check its status
task automatic mig_expect_result(cmd_status_e status, string label);
  logic [31:0] result;
  wait_result(result);
  expect_true(result[2:0] == status, $sformatf(
              "%s: command status %0d, expected %0d", label, result[2:0], status));
endtask

// Wait quietly for a list of requests
task automatic mig_wait_all(int unsigned owners[$], int uids[$], int unsigned limit = 20000);
  longint unsigned start;
  bit all_done;
  start = tb_cycle;
  do begin
    all_done = 1'b1;
    foreach (uids[index]) all_done = all_done && cores[owners[index]].done_log.exists(uids[index]);
    if (!all_done) tick(1);
    if (tb_cycle - start > limit) fail_now($sformatf("requests not completed within %0d cycles", limit));
  end while (!all_done);
endtask

// Send one request for each line, spread over the given cores, and wait for all
task automatic mig_batch(int unsigned core_list[$], req_op_e op, line_addr_t lines[$],
                         output int unsigned holder[$]);
  int uids[$];
  int uid;
  int unsigned core;
  holder.delete();
  foreach (lines[index]) begin
    core = core_list[index%core_list.size()];
    request(core, op, lines[index], uid);
    uids.push_back(uid);
    holder.push_back(core);
  end
  mig_wait_all(holder, uids);
  foreach (uids[index])
  expect_true(!cores[holder[index]].done_log[uids[index]].error, $sformatf(
              "%s %s completes", req_str(op), addr_str(lines[index])));
endtask

// Write back lines from the cores that hold them in M
task automatic mig_writeback(line_addr_t lines[$], int unsigned holder[$]);
  int uids[$];
  int unsigned owners[$];
  int uid;
  foreach (lines[index]) begin
    if (cores[holder[index]].state_of(lines[index]) != MesiM) continue;
    request(holder[index], ReqWriteback, lines[index], uid);
    uids.push_back(uid);
    owners.push_back(holder[index]);
  end
  mig_wait_all(owners, uids);
endtask

// Lines of a logical chunk: the first tags of every offset
function automatic void mig_lines(int unsigned domain, int unsigned lchunk, int unsigned first_tag,
                                  int unsigned tags, ref line_addr_t lines[$]);
  for (int unsigned tag = first_tag; tag < first_tag + tags; tag++)
  for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++)
  lines.push_back(tb_addr(domain, lchunk, offset, tag));
endfunction

// Commit slot of the last window of an array: it rose in the cycle after the
// close slot and the commit is the last slot of the schedule
function automatic longint unsigned mig_commit_slot(bit sf);
  return sf ? mesh.sf_closed_from + MigSfHold - MigFrameCycles - 1 :
      mesh.llc_closed_from + MigLlcHold - MigFrameCycles - 1;
endfunction

task automatic mig_wait_window(bit sf, string label);
  longint unsigned start;
  start = tb_cycle;
  while (!(sf ? mesh.sf_closed_prev : mesh.llc_closed_prev)) begin
    tick(1);
    if (tb_cycle - start > 50000) fail_now($sformatf("%s: window never opened", label));
  end
endtask

// Window constant under saturating traffic of every other domain
task automatic test_mig_window_saturated();
  longint unsigned ready;
  line_addr_t lines[$];
  line_addr_t held[$];
  int unsigned holder[$];
  int unsigned own_cores[$];
  int unsigned llc_before;
  int unsigned sf_before;
  logic [31:0] hold;
  bit error;
  string labels[4] = '{"empty", "full_clean", "full_dirty", "destination_full"};

  watchdog_limit = 3000000;
  reset_dut(16);
  wait_ready(ready);
  tb_info($sformatf(
          "derived window constants: LLC %0d slots, %0d cycles; filter %0d slots, %0d cycles",
          MigLlcSlots,
          MigLlcHold,
          MigSfSlots,
          MigSfHold
          ));

  // Domain 1 migrates. LLC scenario s moves logical chunk 8+s between the
  // columns of chunk 16+s, filter scenario s moves logical chunk 12+s between
  // the filter columns of chunk 20+s.
  for (int unsigned chunk = 0; chunk < 2; chunk++) begin
    mig_give(1'b0, chunk, 0, 1);
    mig_give(1'b1, chunk, 0, 1);
  end
  for (int unsigned s = 0; s < 4; s++) begin
    mig_give(1'b0, 16 + s, 0, 1);
    mig_give(1'b0, 16 + s, 1, 1);
    mig_give(1'b1, 16 + s, 0, 1);
    mig_give(1'b1, 16 + s, 1, 1);
    mig_give(1'b0, 20 + s, 0, 1);
    mig_give(1'b1, 20 + s, 0, 1);
    mig_give(1'b1, 20 + s, 1, 1);
    mig_map(0, 8 + s, 16 + s, 16 + s, 1);
    mig_map(0, 12 + s, 20 + s, 20 + s, 1);
  end
  for (int unsigned lchunk = 0; lchunk < 4; lchunk++) mig_map(0, lchunk, lchunk % 2, lchunk % 2, 1);
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM of domain 1");
  mig_set_budget(1, 64);

  // Seven other domains with static partitions, as the traffic generator expects
  for (int unsigned index = 1; index < 8; index++)
  setup_domain(index + 1, index, 2 * index, 2, index % NumColumns, std_lchunks);
  traffic_domains = 8;
  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'((core % 8) + 1);
    if (core % 8 == 0) begin
      own_cores.push_back(core);
      traffic_skip[core] = 1'b1;
      cores[core].capacity = 1024;
    end else begin
      cores[core].keep_log = 1'b0;
    end
  end

  // Hits of the all-hit cores and filter misses of the others, from now on
  traffic_mix = MixMixed;
  traffic_percent = 100;
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  memory.latency = 160;
  tick(500);
  tb_info($sformatf("other domains have sent %0d requests", traffic_issued));

  // LLC: clean source, dirty source, dirty source and dirty destination
  lines.delete();
  mig_lines(1, 9, 1, TbCfg.ColumnWays, lines);
  mig_batch(own_cores, ReqRdShared, lines, holder);
  foreach (lines[index]) void'(cores[holder[index]].drop(lines[index]));
  lines.delete();
  mig_lines(1, 10, 1, TbCfg.ColumnWays, lines);
  mig_batch(own_cores, ReqRdUnique, lines, holder);
  mig_writeback(lines, holder);
  lines.delete();
  mig_lines(1, 11, 1, 2 * TbCfg.ColumnWays, lines);
  mig_batch(own_cores, ReqRdUnique, lines, holder);
  mig_writeback(lines, holder);
  tb_info("LLC source and destination blocks filled");

  // Filter: entries held clean, held modified, and both columns held modified
  lines.delete();
  mig_lines(1, 13, 1, TbCfg.ColumnWays, lines);
  mig_batch(own_cores, ReqRdShared, lines, holder);
  foreach (lines[index]) held.push_back(lines[index]);
  lines.delete();
  mig_lines(1, 14, 1, TbCfg.ColumnWays, lines);
  mig_batch(own_cores, ReqRdUnique, lines, holder);
  foreach (lines[index]) held.push_back(lines[index]);
  lines.delete();
  mig_lines(1, 15, 1, 2 * TbCfg.ColumnWays, lines);
  mig_batch(own_cores, ReqRdUnique, lines, holder);
  foreach (lines[index]) held.push_back(lines[index]);
  tb_info($sformatf("filter blocks filled with %0d live entries", held.size()));

  // Queue all eight commands. The destination-full LLC window leaves its
  // displaced dirty lines draining when the first filter command starts.
  llc_before = mesh.llc_windows.size();
  sf_before = mesh.sf_windows.size();
  mig_hit_skip = domain_id_t'(1);
  mig_window_hits = 0;
  mig_hit_watch = 1'b1;
  for (int unsigned s = 0; s < 4; s++) begin
    mig_push(CmdMigrate, 1'b0, 1'b0, 1, 0, 0, 8 + s, 16 + s, 0, 16 + s, 1, error);
    expect_true(!error, $sformatf("LLC %s command pushed", labels[s]));
  end
  for (int unsigned s = 0; s < 4; s++) begin
    mig_push(CmdMigrate, 1'b1, 1'b0, 1, 0, 0, 12 + s, 20 + s, 0, 20 + s, 1, error);
    expect_true(!error, $sformatf("filter %s command pushed", labels[s]));
  end
  // Slow the memory port once the destination-full window runs, so that its
  // displaced dirty lines are still draining when the next command is taken
  for (int unsigned s = 0; s < 8; s++) begin
    mig_expect_result(CmdOk, $sformatf("%s %s", s < 4 ? "LLC" : "filter", labels[s%4]));
    if (s == 2) memory.ready_percent = 2;
    if (s == 4) memory.ready_percent = 100;
  end
  tick(16);
  reg_read(RegHold, hold, error);
  mig_hit_watch = 1'b0;

  // Compare every window with the derived constant
  expect_true(mesh.llc_windows.size() == llc_before + 4, $sformatf(
              "four LLC windows seen (%0d)", mesh.llc_windows.size() - llc_before));
  expect_true(mesh.sf_windows.size() == sf_before + 4, $sformatf(
              "four filter windows seen (%0d)", mesh.sf_windows.size() - sf_before));
  for (int unsigned s = 0; s < 4; s++) begin
    int unsigned length;
    length = mesh.llc_windows.size() > llc_before + s ? mesh.llc_windows[llc_before+s] : 0;
    $display("MEASURE window_saturated_llc_%s %0d %0d", labels[s], length, MigLlcHold);
    expect_true(length == MigLlcHold, $sformatf(
                "LLC %s window of %0d cycles, derived %0d", labels[s], length, MigLlcHold));
    length = mesh.sf_windows.size() > sf_before + s ? mesh.sf_windows[sf_before+s] : 0;
    $display("MEASURE window_saturated_filter_%s %0d %0d", labels[s], length, MigSfHold);
    expect_true(length == MigSfHold, $sformatf(
                "filter %s window of %0d cycles, derived %0d", labels[s], length, MigSfHold));
  end
  $display("MEASURE window_saturated_hold_register %0d %0d", hold[15:0], MigSfHold);
  expect_true(hold[15:0] == MigSfHold, $sformatf("HOLD reads %0d after the last filter window",
                                                 hold[15:0]));

  // The first filter command started only once the eviction buffer was empty,
  // so at most a write-back buffer of displaced lines reached AXI after it
  begin
    int unsigned late;
    int unsigned written;
    longint unsigned opened;
    late = 0;
    written = 0;
    opened = mig_sf_opens.size() > 0 ? mig_sf_opens[0] : 0;
    for (int unsigned tag = 1; tag <= 2 * TbCfg.ColumnWays; tag++)
    for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++) begin
      line_addr_t addr;
      addr = tb_addr(1, 11, offset, tag);
      if (mig_write_cycle.exists(addr) && mig_write_cycle[addr] > mesh.llc_closed_from) begin
        written++;
        if (mig_write_cycle[addr] > opened) late++;
      end
    end
    tb_info($sformatf(
            "%0d displaced dirty lines written after the destination-full window, %0d of them after the next window opened",
            written,
            late
            ));
    $display("MEASURE window_saturated_displaced_writes %0d %0d", written, TbCfg.BlockSets * TbCfg.ColumnWays);
    expect_true(late <= TbCfg.WbEntries, $sformatf(
                "%0d displaced lines written after the next window opened, at most %0d expected", late,
                TbCfg.WbEntries));
  end

  // Read hits of the other domains during the windows
  $display("MEASURE window_other_domain_hits %0d -", mig_window_hits);
  if (mig_window_hits > 0) begin
    $display("MEASURE window_other_hit_latency_min %0d %0d", mig_window_hit_min, SpecHitLatency);
    $display("MEASURE window_other_hit_latency_max %0d %0d", mig_window_hit_max, SpecHitLatency);
  end
  expect_true(mig_window_hits >= 20, $sformatf(
              "%0d read hits of other domains measured during windows", mig_window_hits));
  tb_info($sformatf("other domains sent %0d requests in all", traffic_issued));

  // Drain and read every line of domain 1 back
  traffic_on = 1'b0;
  wait_idle(40000);
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  empty_caches();
  final_check(1);
  wait_idle(5000);
  report_hit_latency();
endtask

// Filter MIGRATE and FLUSH_DOMAIN of a domain without a slot are rejected,
// and a WRITEBACK of that domain gets ERROR and a log entry
task automatic test_cmd_nonresident_reject();
  core_done_t done;
  longint unsigned ready;
  logic [31:0] result;
  logic [31:0] value;
  logic [31:0] snapshot[string];
  line_addr_t lines[$];
  line_addr_t orphan;
  int unsigned holder[$];
  int unsigned llc_windows;
  int unsigned sf_windows;
  int unsigned reads;
  int unsigned pulls;
  bit error;

  watchdog_limit = 300000;
  reset_dut(16);
  wait_ready(ready);

  // Domain 1 owns column 0 of chunk 0 and column 2 of chunk 1 in both arrays
  mig_give(1'b0, 0, 0, 1);
  mig_give(1'b1, 0, 0, 1);
  mig_give(1'b0, 1, 2, 1);
  mig_give(1'b1, 1, 2, 1);
  mig_map(0, 0, 0, 0, 1);
  mig_map(0, 1, 1, 1, 1);
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM of domain 1");
  mig_set_budget(1, 8);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  // Dirty and clean lines in the LLC, none held by a core
  mig_lines(1, 1, 1, 2, lines);
  mig_batch('{0, 1, 2, 3}, ReqRdUnique, lines, holder);
  mig_writeback(lines, holder);
  for (int unsigned offset = 0; offset < 8; offset++) begin
    lines.push_back(tb_addr(1, 0, offset, 7));
    do_request(4, ReqRdShared, lines[$], done);
    void'(cores[4].drop(lines[$]));
  end

  // Core 5 keeps one line modified, against the write-back rule
  orphan = tb_addr(1, 0, 12, 9);
  do_request(5, ReqRdUnique, orphan, done);
  expect_true(done.state == MesiM, "core 5 holds a line in M");
  wait_idle(5000);

  // Release the slot and take a snapshot of what the commands may not change
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b0, 1), "slot 0 released");
  for (int unsigned sel = TblLlcMap; sel <= TblSfOwner; sel++)
  for (int unsigned chunk = 0; chunk < 2; chunk++)
  for (int unsigned column = 0; column < NumColumns; column++) begin
    if (sel <= TblSfMap && column > 0) continue;
    table_read(tbl_sel_e'(sel), 0, chunk, column, value);
    snapshot[$sformatf("%0d.%0d.%0d", sel, chunk, column)] = value;
  end
  reg_read(RegBudgetBase + 4, value, error);
  snapshot["budget"] = value;
  reg_read(RegHold, value, error);
  snapshot["hold"] = value;
  reg_write(reg_err(ErrRegister, 0), 0, error);
  reg_write(reg_err(ErrWbNonResident, 0), 0, error);
  llc_windows = mesh.llc_windows.size();
  sf_windows = mesh.sf_windows.size();

  // Filter MIGRATE that passes every other check
  mig_push(CmdMigrate, 1'b1, 1'b0, 1, 0, 0, 1, 1, 2, 0, 0, error);
  expect_true(!error, "filter MIGRATE pushed");
  wait_result(result);
  expect_true(result[2:0] == CmdErrSlot && result[5:4] == CmdMigrate && result[13:8] == 1,
              $sformatf("filter MIGRATE of a non-resident domain: result 0x%0h, status %0d expected",
                        result, CmdErrSlot));
  // A command rejected by a check after the budget logs its source block and
  // a zero line address
  check_error_log(ErrRegister, 1, '0, 1);
  reg_read(reg_err(ErrRegister, 1), value, error);
  expect_true(value[10:0] == 11'(1 * TbCfg.BlockSets) && value[19:16] == 4'(2 * TbCfg.ColumnWays),
              $sformatf("rejection logged at set %0d way %0d, expected the source block's first (%0d, %0d)",
                        value[10:0], value[19:16], TbCfg.BlockSets, 2 * TbCfg.ColumnWays));

  // FLUSH_DOMAIN of the same domain
  mig_push(CmdFlushDomain, 1'b0, 1'b0, 1, 0, 0, 0, 0, 0, 0, 0, error);
  expect_true(!error, "FLUSH_DOMAIN pushed");
  wait_result(result);
  expect_true(result[2:0] == CmdErrSlot && result[5:4] == CmdFlushDomain && result[13:8] == 1,
              $sformatf("FLUSH_DOMAIN of a non-resident domain: result 0x%0h, status %0d expected",
                        result, CmdErrSlot));
  check_error_log(ErrRegister, 1, '0, 2);
  tick(MigLlcHold);

  // Check that neither command changed anything
  expect_true(mesh.llc_windows.size() == llc_windows && mesh.sf_windows.size() == sf_windows,
              "the rejected commands opened no window");
  for (int unsigned sel = TblLlcMap; sel <= TblSfOwner; sel++)
  for (int unsigned chunk = 0; chunk < 2; chunk++)
  for (int unsigned column = 0; column < NumColumns; column++) begin
    string key;
    if (sel <= TblSfMap && column > 0) continue;
    key = $sformatf("%0d.%0d.%0d", sel, chunk, column);
    table_read(tbl_sel_e'(sel), 0, chunk, column, value);
    expect_true(value[15:0] == snapshot[key][15:0], $sformatf(
                "table %s unchanged (0x%0h, was 0x%0h)", key, value, snapshot[key]));
  end
  reg_read(RegBudgetBase + 4, value, error);
  expect_true(value == snapshot["budget"], $sformatf("budget unchanged (%0d)", value));
  reg_read(RegHold, value, error);
  expect_true(value == snapshot["hold"], $sformatf("HOLD unchanged (%0d)", value));

  // WRITEBACK of the modified line: pulled, then ERROR, and logged once
  pulls = cores[5].pulls;
  do_request(5, ReqWriteback, orphan, done);
  expect_true(done.error && cores[5].pulls == pulls + 1,
              "WRITEBACK of a non-resident domain pulled once and refused");
  check_error_log(ErrWbNonResident, 1, orphan, 1);

  // Make the domain resident again: every line is still in the LLC
  table_write_ok(TblCam, 2, 0, 0, cam_value(1'b1, 1), "domain 1 resident in slot 2");
  table_write(TblLlcMap, 2, 0, 0, map_value(0, 0, 1'b1, 1), error);
  expect_true(error, "map write to a resident slot refused");
  table_write_ok(TblCam, 2, 0, 0, cam_value(1'b0, 1), "slot 2 released");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "domain 1 resident in slot 0 again");
  reads = memory.reads;
  foreach (lines[index]) begin
    do_request(6, ReqRdShared, lines[index], done);
    expect_true(!done.error && done.with_data, $sformatf("line %0d read back", index));
    void'(cores[6].drop(lines[index]));
  end
  expect_true(memory.reads == reads, $sformatf(
              "every line hit where it was (%0d memory reads)", memory.reads - reads));
  wait_idle(5000);
endtask

// Start a register access and return the cycle in which it completes
task automatic mig_timed_access(bit write, logic [ApbAddrWidth-1:0] addr, logic [31:0] data,
                                output longint unsigned completed, output logic [31:0] rdata,
                                output bit error);
  apb_access(write, addr, data, rdata, error);
  completed = tb_cycle;
endtask

// Table accesses during a window: one a frame, and those that touch the
// migrating domain's CAM entry, map or two blocks wait for the commit
task automatic test_regs_during_window();
  longint unsigned ready;
  longint unsigned completed;
  longint unsigned commit;
  longint unsigned previous;
  logic [31:0] value;
  logic [31:0] result;
  bit error;
  int unsigned src;
  int unsigned group;
  int unsigned spacing_min;
  int unsigned spacing_max;
  int unsigned round;
  logic [31:0] free_index[$];
  logic [31:0] held_index[$];
  string held_name[$];

  watchdog_limit = 600000;
  reset_dut(16);
  wait_ready(ready);

  // Domain 1 in slot 0 migrates between columns 0 and 1 of chunk 0 in both
  // arrays and owns column 0 of chunk 1 besides. Domain 2 sits in slot 1.
  mig_give(1'b0, 0, 0, 1);
  mig_give(1'b0, 0, 1, 1);
  mig_give(1'b1, 0, 0, 1);
  mig_give(1'b1, 0, 1, 1);
  mig_give(1'b0, 1, 0, 1);
  mig_give(1'b1, 1, 0, 1);
  mig_map(0, 0, 0, 0, 1);
  mig_map(0, 1, 1, 1, 1);
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM of domain 1");
  setup_domain(2, 1, 2, 2, 0, std_lchunks);
  mig_set_budget(1, 256);

  round = 0;
  spacing_min = 0;
  spacing_max = 0;
  for (int unsigned sf = 0; sf < 2; sf++) begin
    tbl_sel_e owner_sel;
    owner_sel = sf ? TblSfOwner : TblLlcOwner;

    // Accesses that must be served during the window, one a frame
    free_index.delete();
    free_index.push_back(tbl_index_value(TblCam, 1, 0, 0));
    free_index.push_back(tbl_index_value(TblLlcMap, 1, 0, 0));
    free_index.push_back(tbl_index_value(TblSfMap, 1, 1, 0));
    free_index.push_back(tbl_index_value(owner_sel, 0, 1, 0));
    free_index.push_back(tbl_index_value(sf ? TblLlcOwner : TblSfOwner, 0, 0, 0));
    free_index.push_back(tbl_index_value(owner_sel, 0, 2, 0));
    free_index.push_back(tbl_index_value(owner_sel, 0, 0, 2));
    free_index.push_back(tbl_index_value(TblCam, 3, 0, 0));

    // Accesses that must wait for the commit, one a window
    held_index.delete();
    held_name.delete();
    held_index.push_back(tbl_index_value(TblCam, 0, 0, 0));
    held_name.push_back("CAM entry of the migrating domain");
    held_index.push_back(tbl_index_value(TblLlcMap, 0, 1, 0));
    held_name.push_back("LLC map entry of the migrating domain");
    held_index.push_back(tbl_index_value(TblSfMap, 0, 0, 0));
    held_name.push_back("filter map entry of the migrating domain");
    held_index.push_back(tbl_index_value(owner_sel, 0, 0, 0));
    held_name.push_back("owner of the column-0 block");
    held_index.push_back(tbl_index_value(owner_sel, 0, 0, 1));
    held_name.push_back("owner of the column-1 block");

    foreach (held_index[probe]) begin
      src = round % 2;
      group = (round % 3) + 1;
      mig_push(CmdMigrate, sf[0], 1'b0, 1, 0, group, 0, 0, src, 0, 1 - src, error);
      expect_true(!error, $sformatf("round %0d: MIGRATE pushed", round));
      mig_wait_window(sf[0], $sformatf("round %0d", round));
      commit = mig_commit_slot(sf[0]);
      tick(24);

      // Back-to-back table reads of other entries, and a CAM write of another slot
      if (probe == 0) begin
        previous = 0;
        foreach (free_index[access]) begin
          mig_timed_access(1'b1, RegTblIndex, free_index[access], completed, value, error);
          expect_true(!error, $sformatf("round %0d: table read %0d accepted", round, access));
          expect_true(completed < commit, $sformatf(
                      "round %0d: table read 0x%0h of another entry served %0d cycles before the commit",
                      round, free_index[access], longint'(commit) - longint'(completed)));
          if (previous != 0) begin
            int unsigned spacing;
            spacing = int'(completed - previous);
            if (spacing_min == 0 || spacing < spacing_min) spacing_min = spacing;
            if (spacing > spacing_max) spacing_max = spacing;
            expect_true(spacing >= MigFrameCycles, $sformatf(
                        "round %0d: table accesses %0d cycles apart, one a frame expected", round,
                        spacing));
          end
          previous = completed;
        end
        table_write(TblCam, 3, 0, 0, cam_value(1'b1, 3), error);
        completed = tb_cycle;
        expect_true(!error && completed < commit, $sformatf(
                    "round %0d: CAM write of another slot served during the window", round));
        table_write_ok(TblCam, 3, 0, 0, cam_value(1'b0, 3), "slot 3 released");
        tb_info($sformatf("round %0d: other table accesses served during the %s window", round,
                          sf ? "filter" : "LLC"));
      end

      // One access to the migrating domain's tables, served after the commit
      mig_timed_access(1'b1, RegTblIndex, held_index[probe], completed, value, error);
      reg_read(RegTblData, value, error);
      tb_info($sformatf("round %0d: %s served %0d cycles after the commit slot, reads 0x%0h",
                        round, held_name[probe], longint'(completed) - longint'(commit), value));
      expect_true(completed > commit, $sformatf(
                  "round %0d: %s waited for the commit (%0d cycles from it)", round,
                  held_name[probe], longint'(completed) - longint'(commit)));
      case (probe)
        0: expect_true(value[6:0] == cam_value(1'b1, 1), $sformatf(
                       "round %0d: CAM entry reads 0x%0h", round, value));
        1: expect_true(value[9:0] == map_value(1, 0, 1'b1, 0), $sformatf(
                       "round %0d: unmoved LLC map entry reads 0x%0h", round, value));
        2: begin
          // The filter map entry of the moved chunk carries the new group after a filter commit
          if (sf) expect_true(value[9:0] == map_value(0, group, 1'b1, 0), $sformatf(
                              "round %0d: filter map entry after the commit reads 0x%0h", round,
                              value));
          else expect_true(value[9] && value[6:0] == 0, $sformatf(
                           "round %0d: filter map entry reads 0x%0h", round, value));
        end
        default: expect_true(value[6:0] == owner_value(1'b0, 1), $sformatf(
                             "round %0d: owner reads 0x%0h", round, value));
      endcase
      wait_result(result);
      expect_true(result[2:0] == CmdOk, $sformatf("round %0d: status %0d", round, result[2:0]));
      round++;
    end

    // An owner write of an unrelated block waits until the command completes
    src = round % 2;
    mig_push(CmdMigrate, sf[0], 1'b0, 1, 0, 0, 0, 0, src, 0, 1 - src, error);
    mig_wait_window(sf[0], $sformatf("round %0d", round));
    commit = mig_commit_slot(sf[0]);
    tick(24);
    reg_write(RegTblIndex, tbl_index_value(owner_sel, 0, 5, 3), error);
    mig_timed_access(1'b1, RegTblData, owner_value(1'b0, 2), completed, value, error);
    expect_true(!error && completed > commit, $sformatf(
                "round %0d: owner write of an unrelated block waited for the command (%0d cycles from the commit)",
                round, longint'(completed) - longint'(commit)));
    wait_result(result);
    expect_true(result[2:0] == CmdOk, $sformatf("round %0d: status %0d", round, result[2:0]));
    table_write_ok(owner_sel, 0, 5, 3, owner_value(1'b1, 0), "unrelated block freed");
    round++;
  end
  $display("MEASURE window_table_access_spacing_min %0d %0d", spacing_min, MigFrameCycles);
  $display("MEASURE window_table_access_spacing_max %0d -", spacing_max);
endtask

// Measure how long a request takes from the core to its first issue in an idle block
task automatic mig_issue_delay(int unsigned core, line_addr_t addr, output longint unsigned delay);
  core_done_t done;
  int uid;
  int unsigned key;
  longint unsigned start;
  mig_first_issue.delete();
  mig_issue_watch = 1'b1;
  start = tb_cycle;
  request(core, ReqRdUnique, addr, uid);
  key = mig_key(core, uid);
  wait_done(core, uid, done);
  expect_true(mig_first_issue.exists(key), "issue of the calibration read seen on the observation port");
  delay = mig_first_issue.exists(key) ? mig_first_issue[key] - start : 0;

  // Write the line back, which also removes its filter entry
  do_request(core, ReqWriteback, addr, done);
  tb_info($sformatf("a request issues %0d cycles after the core sends it", delay));
endtask

// Send the six racing requests, each only if its core still holds the line
// as set up, because a filter victim may have taken it back meanwhile
task automatic mig_race_send(line_addr_t lines[6], ref int uids[6], ref int unsigned keys[6]);
  for (int unsigned index = 0; index < 6; index++) begin
    req_op_e op;
    op = index < 3 ? ReqWriteback : ReqUpgrade;
    uids[index] = -1;
    if (!cores[index].can_issue(op, lines[index])) begin
      tb_info($sformatf("core %0d no longer holds %s, %s not sent", index, addr_str(lines[index]),
                        req_str(op)));
      continue;
    end
    request(index, op, lines[index], uids[index]);
    keys[index] = mig_key(index, uids[index]);
  end
endtask

// Write-backs and upgrades of lines in the source block (moving and staying)
// and in the destination block, placed before the close, inside the window
// and around the commit slot. The observation port places them: the window
// edges give the close and commit slots, and the issue fields give the
// cycle in which each request first entered the pipeline.
task automatic test_mig_wb_race();
  longint unsigned ready;
  longint unsigned delay;
  longint unsigned anchor;
  longint unsigned commit;
  longint unsigned close_slot;
  longint unsigned send_at;
  logic [31:0] result;
  line_addr_t lines[6];
  int unsigned requester[6];
  int unsigned keys[6];
  int unsigned pulls[3];
  int uids[6];
  int unsigned owners[$];
  int uid_list[$];
  int unsigned at[2];
  int unsigned base_chunk;
  int unsigned base_lchunk;
  int unsigned offset;
  int unsigned tag;
  int unsigned waited;
  int unsigned in_window;
  int unsigned near_commit;
  int unsigned near_close;
  int unsigned back_invs[6];
  int unsigned upgrades_dataless;
  int unsigned upgrades_with_data;
  int unsigned skipped;
  bit error;
  core_done_t done;
  string kind_name[6] = '{"WRITEBACK of a moving line", "WRITEBACK of a staying source line",
                          "WRITEBACK of a destination line", "UPGRADE of a moving line",
                          "UPGRADE of a staying source line", "UPGRADE of a destination line"};

  watchdog_limit = 1500000;
  reset_dut(16);
  wait_ready(ready);

  // LLC rounds use chunks 0 and 1 with logical chunks 0 to 2, filter rounds
  // chunks 2 and 3 with logical chunks 3 to 5. The first logical chunk of each
  // moves between the two chunks, the second stays in the first chunk and the
  // third in the second.
  for (int unsigned sf = 0; sf < 2; sf++) begin
    base_chunk  = 2 * sf;
    base_lchunk = 3 * sf;
    for (int unsigned chunk = base_chunk; chunk < base_chunk + 2; chunk++) begin
      mig_give(1'b0, chunk, 0, 1);
      mig_give(1'b1, chunk, 0, 1);
    end
    mig_map(0, base_lchunk, base_chunk, base_chunk, 1);
    mig_map(0, base_lchunk + 1, base_chunk, base_chunk, 1);
    mig_map(0, base_lchunk + 2, base_chunk + 1, base_chunk + 1, 1);
    at[sf] = 0;
  end
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM of domain 1");
  mig_set_budget(1, 64);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);
  mig_issue_delay(7, tb_addr(1, 1, 15, 999), delay);

  in_window = 0;
  near_commit = 0;
  near_close = 0;
  upgrades_dataless = 0;
  upgrades_with_data = 0;
  skipped = 0;
  for (int unsigned sf = 0; sf < 2; sf++) begin
    int unsigned hold;
    hold = sf ? MigSfHold : MigLlcHold;
    base_chunk = 2 * sf;
    base_lchunk = 3 * sf;
    for (int unsigned round = 0; round < 20; round++) begin
      int unsigned phase;
      int aim;
      int unsigned src;
      int unsigned dst;
      string label;

      // Rounds 0-5 around the close, 6-7 inside the window, 8-19 around the commit
      phase  = round < 6 ? 0 : (round < 8 ? 1 : 2);
      aim    = phase == 0 ? 2 * int'(round) : (phase == 1 ? (round == 6 ? 100 : int'(hold) / 2) :
                                                int'(round) - 18);
      offset = round % TbCfg.BlockSets;
      tag    = 20 + round;
      src    = base_chunk + at[sf];
      dst    = base_chunk + 1 - at[sf];
      label  = $sformatf("%s round %0d", sf ? "filter" : "LLC", round);

      lines[0] = tb_addr(1, base_lchunk, offset, tag);
      lines[1] = tb_addr(1, base_lchunk + 1 + at[sf], offset, tag);
      lines[2] = tb_addr(1, base_lchunk + 2 - at[sf], offset, tag);
      for (int unsigned index = 0; index < 3; index++)
      lines[index+3] = tb_addr(1, int'(lines[index][OffsetBits+:LlcChunkBits]), offset, tag + 1000);

      // Cores 0-2 hold the write-back lines in M, cores 3-5 and 6 share the others
      for (int unsigned index = 0; index < 3; index++) begin
        do_request(index, ReqRdUnique, lines[index], done);
        expect_true(done.state == MesiM, $sformatf("%s: core %0d holds its line in M", label, index));
        do_request(index + 3, ReqRdShared, lines[index+3], done);
        do_request(6, ReqRdShared, lines[index+3], done);
        expect_true(cores[index+3].state_of(lines[index+3]) == MesiS, $sformatf(
                    "%s: core %0d shares its line", label, index + 3));
        pulls[index] = cores[index].pulls;
      end
      mig_first_issue.delete();
      mig_issue_watch = 1'b1;

      for (int unsigned index = 0; index < 6; index++)
      back_invs[index] = mig_binv_count(index, lines[index]);

      if (phase == 0) begin
        // Command first, then the requests a few cycles later, so that they
        // reach the pipeline in the frames before the close slot
        mig_push(CmdMigrate, sf[0], 1'b0, 1, 0, 0, base_lchunk, src, 0, dst, 0, error);
        expect_true(!error, $sformatf("%s: MIGRATE pushed", label));
        tick(aim);
        mig_race_send(lines, uids, keys);
        mig_wait_window(sf[0], label);
      end else begin
        // Command first, then the requests at the aimed cycle
        mig_push(CmdMigrate, sf[0], 1'b0, 1, 0, 0, base_lchunk, src, 0, dst, 0, error);
        expect_true(!error, $sformatf("%s: MIGRATE pushed", label));
        mig_wait_window(sf[0], label);
        anchor = phase == 1 ? (sf ? mesh.sf_closed_from : mesh.llc_closed_from) + 64'(aim) :
            mig_commit_slot(sf[0]) + 64'(aim);
        send_at = anchor - delay;
        while (tb_cycle < send_at) tick(1);
        mig_race_send(lines, uids, keys);
      end
      close_slot = (sf ? mesh.sf_closed_from : mesh.llc_closed_from) - 1;
      commit = mig_commit_slot(sf[0]);

      owners.delete();
      uid_list.delete();
      for (int unsigned index = 0; index < 6; index++) begin
        if (uids[index] < 0) continue;
        owners.push_back(index);
        uid_list.push_back(uids[index]);
      end
      mig_wait_all(owners, uid_list);
      wait_result(result);
      expect_true(result[2:0] == CmdOk, $sformatf("%s: status %0d", label, result[2:0]));
      tick(16);
      begin
        int unsigned length;
        if (sf) length = mesh.sf_windows[$];
        else length = mesh.llc_windows[$];
        expect_true(length == hold, $sformatf("%s: window of %0d cycles", label, length));
      end
      at[sf] = 1 - at[sf];

      // Check each outcome, and that a request first issued inside the window
      // completed only after the commit
      for (int unsigned index = 0; index < 6; index++) begin
        longint issue;
        if (uids[index] < 0) begin
          skipped++;
          continue;
        end
        done = cores[index].done_log[uids[index]];
        issue = mig_first_issue.exists(keys[index]) ? longint'(mig_first_issue[keys[index]]) : -1;
        expect_true(issue >= 0, $sformatf("%s: issue of the %s seen", label, kind_name[index]));
        tb_info($sformatf(
                "%s: %s issued %0d cycles from the close slot and %0d from the commit slot, done %0d after the commit",
                label, kind_name[index], issue - longint'(close_slot), issue - longint'(commit),
                longint'(done.cycle) - longint'(commit)));
        if (index < 3) begin
          expect_true(!done.error && cores[index].pulls == pulls[index] + 1, $sformatf(
                      "%s: %s pulled once and done", label, kind_name[index]));
        end else begin
          expect_true(!done.error && done.state == MesiM, $sformatf(
                      "%s: %s granted M", label, kind_name[index]));

          // A listed sharer gets a dataless GRANT, one that lost its copy to
          // BACK_INV first is served as RD_UNIQUE
          if (mig_binv_count(index, lines[index]) != back_invs[index]) begin
            upgrades_with_data++;
            expect_true(done.with_data, $sformatf(
                        "%s: %s after BACK_INV of the sharer granted with data", label,
                        kind_name[index]));
          end else begin
            upgrades_dataless++;
            expect_true(!done.with_data, $sformatf(
                        "%s: %s of a listed sharer granted without data", label, kind_name[index]));
          end
          expect_true(cores[6].state_of(lines[index]) == MesiI, $sformatf(
                      "%s: the other sharer of the %s gave up its copy", label, kind_name[index]));
        end
        if (issue > longint'(close_slot) && issue <= longint'(commit) - MigFrameCycles) begin
          in_window++;
          expect_true(done.cycle > commit, $sformatf(
                      "%s: %s issued inside the window completed before the commit", label,
                      kind_name[index]));
        end
        if (issue >= longint'(commit) - MigFrameCycles && issue <= longint'(commit) + 2)
          near_commit++;
        if (issue >= longint'(close_slot) - 6 && issue < longint'(close_slot)) near_close++;
      end

      // The upgraded lines go back, and a seventh core reads all six. It
      // reads them for ownership and writes them back, so that no stale filter
      // entry is left for a later round at the same offset.
      for (int unsigned index = 3; index < 6; index++) begin
        if (cores[index].state_of(lines[index]) == MesiM)
          do_request(index, ReqWriteback, lines[index], done);
      end
      foreach (lines[index]) begin
        int unsigned version;
        version = model.latest_of(lines[index]);
        do_request(7, ReqRdUnique, lines[index], done);
        expect_true(!done.error && done.with_data && cores[7].cache.exists(lines[index]) &&
                    cores[7].cache[lines[index]].version == version + 1, $sformatf(
                    "%s: line %0d read at its latest version %0d", label, index, version));
        do_request(7, ReqWriteback, lines[index], done);
      end
    end
  end
  mig_issue_watch = 1'b0;
  $display("MEASURE wb_race_requests_inside_window %0d -", in_window);
  $display("MEASURE wb_race_requests_in_commit_frame %0d -", near_commit);
  $display("MEASURE wb_race_requests_in_flight_at_close %0d -", near_close);
  $display("MEASURE wb_race_upgrades_dataless %0d -", upgrades_dataless);
  $display("MEASURE wb_race_upgrades_with_data %0d -", upgrades_with_data);
  $display("MEASURE wb_race_requests_not_sent %0d 0", skipped);
  expect_true(in_window >= 12 && near_commit >= 24 && near_close >= 6, $sformatf(
              "%0d requests issued inside windows, %0d in the commit frames, %0d in the six cycles before a close",
              in_window, near_commit, near_close));
  wait_idle(5000);
endtask

// Fill lines into the filter: kind 0 modified in one core, kind 1 shared by
// two cores, kind 2 exclusive and clean in one core
task automatic mig_hold_lines(line_addr_t lines[$], int unsigned kinds[$], int unsigned first[$],
                              int unsigned second[$]);
  int uids[$];
  int unsigned owners[$];
  int uid;
  foreach (lines[index]) begin
    request(first[index], kinds[index] == 0 ? ReqRdUnique : ReqRdShared, lines[index], uid);
    uids.push_back(uid);
    owners.push_back(first[index]);
  end
  mig_wait_all(owners, uids);
  uids.delete();
  owners.delete();
  foreach (lines[index]) begin
    if (kinds[index] != 1) continue;
    request(second[index], ReqRdShared, lines[index], uid);
    uids.push_back(uid);
    owners.push_back(second[index]);
  end
  mig_wait_all(owners, uids);
endtask

// A filter MIGRATE with release into a full destination displaces every
// live entry of the source block
task automatic test_mig_sf_full_displace();
  core_done_t done;
  longint unsigned ready;
  longint unsigned start;
  longint unsigned released;
  logic [31:0] value;
  line_addr_t source[$];
  line_addr_t destination[$];
  int unsigned kinds[$];
  int unsigned first[$];
  int unsigned second[$];
  int unsigned holders[line_addr_t][$];
  int unsigned fill_cores;
  int unsigned racer_upgrade;
  int unsigned racer_writeback;
  int unsigned racer_owner;
  int unsigned racer_reader;
  line_addr_t upgrade_line;
  line_addr_t writeback_line;
  line_addr_t read_line;
  int upgrade_uid;
  int writeback_uid;
  int read_uid;
  int unsigned pulls;
  int unsigned missing;
  int unsigned extra;
  int unsigned sharers;
  int unsigned modified;
  int unsigned once;
  bit error;

  watchdog_limit = 1000000;
  reset_dut(16);
  wait_ready(ready);

  // Domain 1 owns filter columns 0 and 1 of chunk 0 and one LLC column, so
  // that some displaced dirty lines find their copy in the LLC and some not
  mig_give(1'b0, 0, 0, 1);
  mig_give(1'b1, 0, 0, 1);
  mig_give(1'b1, 0, 1, 1);
  mig_map(0, 0, 0, 0, 1);
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM of domain 1");
  mig_set_budget(1, 4);
  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'(1);
    cores[core].capacity = 256;
  end

  // The last four cores race with the back-invalidations, the others fill
  fill_cores = NumCores - 4;
  racer_upgrade = NumCores - 4;
  racer_writeback = NumCores - 3;
  racer_owner = NumCores - 2;
  racer_reader = NumCores - 1;
  upgrade_line = tb_addr(1, 0, 3, 2);
  writeback_line = tb_addr(1, 0, 7, 3);
  read_line = tb_addr(1, 0, 11, 4);

  // Source column first, because a fill takes the lowest free way
  for (int unsigned pass = 0; pass < 2; pass++) begin
    line_addr_t lines[$];
    kinds.delete();
    first.delete();
    second.delete();
    mig_lines(1, 0, 1 + pass * TbCfg.ColumnWays, TbCfg.ColumnWays, lines);
    foreach (lines[index]) begin
      kinds.push_back(index % 3);
      first.push_back(index % fill_cores);
      second.push_back((index + 1) % fill_cores);
      if (lines[index] == upgrade_line) begin
        kinds[index] = 1;
        first[index] = racer_upgrade;
      end
      if (lines[index] == writeback_line) begin
        kinds[index] = 0;
        first[index] = racer_writeback;
      end
      if (lines[index] == read_line) begin
        kinds[index] = 0;
        first[index] = racer_owner;
      end
      if (pass == 0) source.push_back(lines[index]);
      else destination.push_back(lines[index]);
    end
    mig_hold_lines(lines, kinds, first, second);
  end
  tb_info($sformatf("filter columns 0 and 1 hold %0d live entries", source.size() + destination.size()));

  // Note the holders of every source line
  sharers = 0;
  foreach (source[index]) begin
    foreach (cores[core])
    if (cores[core].holds(source[index]) != MesiI) holders[source[index]].push_back(core);
    sharers += holders[source[index]].size();
  end
  expect_true(holders[upgrade_line].size() == 2, "the upgrade line is shared by two cores");

  // Hold the racers' back-invalidations and shrink the filter partition
  cores[racer_upgrade].hold_back_inv = 1'b1;
  cores[racer_writeback].hold_back_inv = 1'b1;
  cores[racer_owner].hold_back_inv = 1'b1;
  mig_push(CmdMigrateRelease, 1'b1, 1'b1, 1, 0, 0, 0, 0, 0, 0, 1, error);
  expect_true(!error, "filter MIGRATE with release pushed");
  mig_wait_window(1'b1, "filter window");

  // Send each race once its BACK_INV is held at the core
  start = tb_cycle;
  while (cores[racer_upgrade].held_q.size() == 0 || cores[racer_writeback].held_q.size() == 0 ||
         cores[racer_owner].held_q.size() == 0) begin
    tick(1);
    if (tb_cycle - start > 5000) fail_now("BACK_INV to the racing cores never arrived");
  end
  tb_info($sformatf("BACK_INV of the three race lines held, %0d cycles after the window opened",
                    tb_cycle - mesh.sf_closed_from));
  pulls = cores[racer_writeback].pulls;
  request(racer_upgrade, ReqUpgrade, upgrade_line, upgrade_uid);
  request(racer_writeback, ReqWriteback, writeback_line, writeback_uid);
  request(racer_reader, ReqRdShared, read_line, read_uid);
  tick(200);
  expect_true(!cores[racer_upgrade].done_log.exists(upgrade_uid),
              "UPGRADE waits behind the back-invalidation of its line");
  expect_true(!cores[racer_writeback].done_log.exists(writeback_uid),
              "WRITEBACK waits behind the back-invalidation of its line");
  expect_true(!cores[racer_reader].done_log.exists(read_uid),
              "RD_SHARED waits behind the back-invalidation of its line");
  released = tb_cycle;
  cores[racer_upgrade].hold_back_inv = 1'b0;
  cores[racer_writeback].hold_back_inv = 1'b0;
  cores[racer_owner].hold_back_inv = 1'b0;
  cores[racer_upgrade].release_held();
  cores[racer_writeback].release_held();
  cores[racer_owner].release_held();

  // Check the outcomes that the specification gives for each race
  wait_done(racer_upgrade, upgrade_uid, done);
  expect_true(!done.error && done.with_data && done.state == MesiM && done.cycle > released,
              "UPGRADE behind BACK_INV answered as RD_UNIQUE, with data and M");
  wait_done(racer_writeback, writeback_uid, done);
  expect_true(!done.error && done.cycle > released && cores[racer_writeback].pulls == pulls + 1,
              "WRITEBACK behind BACK_INV pulled once and done");
  wait_done(racer_reader, read_uid, done);
  expect_true(!done.error && done.with_data && done.state == MesiE && done.cycle > released,
              $sformatf("RD_SHARED behind BACK_INV granted %s, expected E", mesi_str(done.state)));
  protocol_migrate_done(1'b1, "sf_full_displace");
  table_read(TblSfOwner, 0, 0, 0, value);
  expect_true(value[6], $sformatf("released source block is free (0x%0h)", value));
  wait_idle(20000);

  // Every sharer of every source line got exactly one BACK_INV
  missing = 0;
  extra = 0;
  foreach (source[index]) begin
    foreach (holders[source[index]][position]) begin
      int unsigned core;
      int unsigned seen;
      core = holders[source[index]][position];
      seen = mig_binv_count(core, source[index]);
      if (seen == 0) missing++;
      if (seen > 1) extra++;
      if (core != racer_upgrade)
        expect_true(cores[core].holds(source[index]) == MesiI, $sformatf(
                    "core %0d gave up %s", core, addr_str(source[index])));
    end
  end
  $display("MEASURE sf_full_displace_sharers %0d -", sharers);
  $display("MEASURE sf_full_displace_binv_missing %0d 0", missing);
  $display("MEASURE sf_full_displace_binv_repeated %0d 0", extra);
  expect_true(missing == 0 && extra == 0, $sformatf(
              "each of %0d sharers got one BACK_INV (%0d missing, %0d repeated)", sharers, missing,
              extra));

  // Write everything back and flush, then count the memory writes of each modified line
  empty_caches();
  mig_push(CmdFlushDomain, 1'b0, 1'b0, 1, 0, 0, 0, 0, 0, 0, 0, error);
  mig_expect_result(CmdOk, "FLUSH_DOMAIN");
  wait_idle(20000);
  // A line read again after its BACK_INV can be filled clean into the LLC
  // after its dirty data went to memory, and the flush then writes that
  // clean copy once more with the same data
  modified = 0;
  once = 0;
  foreach (source[index]) begin
    line_addr_t got_addr;
    int unsigned got_version;
    int unsigned newer;
    int unsigned repeated;
    if (model.latest_of(source[index]) == 0) continue;
    modified++;
    newer = mig_newer_writes.exists(source[index]) ? mig_newer_writes[source[index]] : 0;
    repeated = mig_repeat_writes.exists(source[index]) ? mig_repeat_writes[source[index]] : 0;
    if (newer == 1 && (repeated == 0 || (source[index] == read_line && repeated == 1))) once++;
    else tb_error($sformatf(
                  "modified line %s written to memory %0d times with new data and %0d times repeated",
                  addr_str(source[index]), newer, repeated));
    void'(line_decode(memory.read_line(source[index]), got_addr, got_version));
    expect_true(got_version == model.latest_of(source[index]), $sformatf(
                "memory holds version %0d of %s, latest %0d", got_version, addr_str(source[index]),
                model.latest_of(source[index])));
  end
  $display("MEASURE sf_full_displace_modified_lines %0d -", modified);
  $display("MEASURE sf_full_displace_written_once %0d %0d", once, modified);
endtask

// Save both maps of a slot through the register port
task automatic mig_save_map(int unsigned slot, ref logic [9:0] llc_map[], ref logic [9:0] sf_map[]);
  logic [31:0] value;
  llc_map = new[LlcChunks];
  sf_map  = new[SfChunks];
  for (int unsigned lchunk = 0; lchunk < LlcChunks; lchunk++) begin
    table_read(TblLlcMap, slot, lchunk, 0, value);
    llc_map[lchunk] = value[9:0];
  end
  for (int unsigned lchunk = 0; lchunk < SfChunks; lchunk++) begin
    table_read(TblSfMap, slot, lchunk, 0, value);
    sf_map[lchunk] = value[9:0];
  end
endtask

// Restore both maps into a slot, every entry, then the CAM entry last
task automatic mig_restore_map(int unsigned slot, int unsigned domain, logic [9:0] llc_map[],
                               logic [9:0] sf_map[]);
  for (int unsigned lchunk = 0; lchunk < LlcChunks; lchunk++)
  table_write_ok(TblLlcMap, slot, lchunk, 0, {16'(domain) << 10} | 32'(llc_map[lchunk]),
                 $sformatf("LLC map entry %0d restored", lchunk));
  for (int unsigned lchunk = 0; lchunk < SfChunks; lchunk++)
  table_write_ok(TblSfMap, slot, lchunk, 0, {16'(domain) << 10} | 32'(sf_map[lchunk]),
                 $sformatf("filter map entry %0d restored", lchunk));
  table_write_ok(TblCam, slot, 0, 0, cam_value(1'b1, domain), "CAM entry restored");
  tb_info($sformatf("map of domain %0d restored into slot %0d", domain, slot));
endtask

// Read lines of a domain and count those that missed
task automatic mig_read_back(int unsigned core, line_addr_t lines[$], string label,
                             output int unsigned misses);
  core_done_t done;
  int unsigned reads;
  misses = 0;
  foreach (lines[index]) begin
    reads = memory.reads;
    do_request(core, ReqRdShared, lines[index], done);
    expect_true(!done.error && done.with_data, $sformatf("%s: %s read", label, addr_str(lines[index])));
    if (memory.reads != reads) misses++;
    void'(cores[core].drop(lines[index]));
  end
endtask

// A map restored over lines still resident, unchanged, updated by a
// migration while the domain was away, and changed against the rules
task automatic test_mig_map_restore();
  core_done_t done;
  longint unsigned ready;
  logic [9:0] llc_map[];
  logic [9:0] sf_map[];
  line_addr_t lines[$];
  line_addr_t stale[$];
  int unsigned holder[$];
  int unsigned misses;
  int unsigned expected;
  bit error;

  watchdog_limit = 800000;
  reset_dut(16);
  wait_ready(ready);

  // Domain 1 in slot 0 owns column 0 of chunks 0 to 2 in both arrays, and
  // maps logical chunks 0 and 2 to chunk 0, 1 and 3 to chunk 1
  for (int unsigned chunk = 0; chunk < 3; chunk++) begin
    mig_give(1'b0, chunk, 0, 1);
    mig_give(1'b1, chunk, 0, 1);
  end
  for (int unsigned lchunk = 0; lchunk < 4; lchunk++) mig_map(0, lchunk, lchunk % 2, lchunk % 2, 1);
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM of domain 1");
  mig_set_budget(1, 4);
  setup_domain(2, 1, 4, 2, 1, std_lchunks);
  traffic_domains = 3;
  foreach (cores[core]) cores[core].domain = domain_id_t'((core % 3) + 1);

  // Dirty lines at even offsets and clean lines at odd ones, none held by a core
  for (int unsigned lchunk = 0; lchunk < 4; lchunk++)
  for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++)
  lines.push_back(tb_addr(1, lchunk, offset, 3));
  foreach (lines[index]) begin
    if (index % 2 == 0) begin
      do_request(0, ReqRdUnique, lines[index], done);
      do_request(0, ReqWriteback, lines[index], done);
    end else begin
      do_request(3, ReqRdShared, lines[index], done);
      void'(cores[3].drop(lines[index]));
    end
  end
  tb_info($sformatf("domain 1 has %0d lines in the LLC", lines.size()));

  // Save the map, release the slot and give it to domain 3
  mig_save_map(0, llc_map, sf_map);
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b0, 1), "slot 0 released");
  setup_domain(3, 0, 8, 2, 2, std_lchunks);

  // Domains 2 and 3 run random traffic, domain 1 is idle
  make_pool(3, 64);
  foreach (cores[core]) begin
    if (core % 3 == 0) traffic_skip[core] = 1'b1;
    else cores[core].keep_log = 1'b0;
  end
  traffic_mix = MixRandom;
  traffic_percent = 40;
  traffic_issued = 0;
  traffic_limit = 1500;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(100);
  traffic_on = 1'b0;
  wait_idle(20000);
  tb_info($sformatf("domains 2 and 3 sent %0d requests", traffic_issued));

  // Restore unchanged into slot 2: every line hits with its latest data
  mig_restore_map(2, 1, llc_map, sf_map);
  mig_read_back(6, lines, "unchanged map", misses);
  $display("MEASURE map_restore_unchanged_misses %0d 0", misses);
  expect_true(misses == 0, $sformatf("%0d of %0d lines missed after an unchanged restore", misses,
                                     lines.size()));

  // While the domain is away, an LLC MIGRATE moves logical chunk 1 to chunk 2
  table_write_ok(TblCam, 2, 0, 0, cam_value(1'b0, 1), "slot 2 released");
  mig_push(CmdMigrate, 1'b0, 1'b0, 1, 0, 0, 1, 1, 0, 2, 0, error);
  expect_true(!error, "LLC MIGRATE of the non-resident domain pushed");
  mig_expect_result(CmdOk, "LLC MIGRATE of a non-resident domain");
  begin
    logic [31:0] value;
    table_read(TblLlcMap, 2, 1, 0, value);
    expect_true(value[9:0] == llc_map[1], $sformatf(
                "the MIGRATE wrote no map entry (0x%0h, saved 0x%0h)", value, llc_map[1]));
  end

  // Restore into slot 3 with the saved copy updated by that migration
  llc_map[1] = map_value(2, 0, 1'b1, 0);
  mig_restore_map(3, 1, llc_map, sf_map);
  mig_read_back(6, lines, "updated map", misses);
  $display("MEASURE map_restore_updated_misses %0d 0", misses);
  expect_true(misses == 0, $sformatf("%0d of %0d lines missed after the updated restore", misses,
                                     lines.size()));

  // Restore into slot 4 with logical chunk 3 pointed at chunk 2 against the
  // rules: its lines cannot be reached, so reads miss and return what memory
  // holds, which is stale for the dirty ones
  table_write_ok(TblCam, 3, 0, 0, cam_value(1'b0, 1), "slot 3 released");
  llc_map[3] = map_value(2, 0, 1'b1, 0);
  mig_restore_map(4, 1, llc_map, sf_map);
  stale.delete();
  expected = 0;
  foreach (lines[index]) begin
    if (int'(lines[index][OffsetBits+:LlcChunkBits]) != 3) continue;
    stale.push_back(lines[index]);
    if (model.latest_of(lines[index]) != model.mem_version_of(lines[index])) begin
      model.mark_lost(lines[index]);
      expected++;
    end
  end
  foreach (stale[index]) begin
    int unsigned reads;
    int unsigned version;
    version = model.mem_version_of(stale[index]);
    reads = memory.reads;
    do_request(6, ReqRdShared, stale[index], done);
    expect_true(!done.error && memory.reads == reads + 1, $sformatf(
                "line %s of the changed chunk missed", addr_str(stale[index])));
    expect_true(cores[6].cache.exists(stale[index]) && cores[6].cache[stale[index]].version == version,
                $sformatf("line %s returned the memory version %0d", addr_str(stale[index]), version));
    void'(cores[6].drop(stale[index]));
  end
  $display("MEASURE map_restore_changed_stale_lines %0d -", expected);
  tb_info($sformatf("%0d lines of the changed chunk read from memory, %0d of them stale", stale.size(),
                    expected));

  // Lines of the other logical chunks are still found
  stale.delete();
  foreach (lines[index]) if (int'(lines[index][OffsetBits+:LlcChunkBits]) != 3) stale.push_back(lines[index]);
  mig_read_back(6, stale, "unchanged chunks", misses);
  expect_true(misses == 0, $sformatf("%0d lines of the unchanged chunks missed", misses));
  wait_idle(5000);
endtask

// Line of a logical chunk of either array: the filter has more logical chunks
// than the LLC in the small build, and its extra chunk bits sit above the LLC's
function automatic line_addr_t mig_fold_addr(int unsigned lchunk, int unsigned offset,
                                             int unsigned tag);
  line_addr_t addr;
  addr = tb_addr(1, lchunk % LlcChunks, offset, tag);
  addr[OffsetBits+LlcChunkBits+:2] = 2'(lchunk / LlcChunks);
  return addr;
endfunction

// Run one command and check that it committed
task automatic mig_run(cmd_kind_e kind, bit sf, bit free_src, int unsigned lchunk,
                       int unsigned src_chunk, int unsigned dst_chunk, string label);
  bit error;
  mig_push(kind, sf, free_src, 1, 0, 0, lchunk, src_chunk, 0, dst_chunk, 0, error);
  expect_true(!error, $sformatf("%s: command pushed", label));
  mig_expect_result(CmdOk, label);
endtask

// Every logical chunk of domain 1 folded onto its minimum partition, one
// block in each array, under random traffic with the widened-tag compare.
// The partition then grows to five blocks an array by migrations and shrinks
// back to one.
task automatic test_mig_fold_min_partition();
  longint unsigned ready;
  logic [31:0] value;
  int unsigned chunks;
  int unsigned llc_step;
  int unsigned sf_step;
  int unsigned llc_before;
  int unsigned sf_before;
  int unsigned wrong;

  watchdog_limit = 3000000;
  reset_dut(16);
  wait_ready(ready);
  chunks = LlcChunks > SfChunks ? LlcChunks : SfChunks;

  // Minimum partition: column 0 of chunk 0 in each array
  mig_give(1'b0, 0, 0, 1);
  mig_give(1'b1, 0, 0, 1);
  for (int unsigned lchunk = 0; lchunk < LlcChunks; lchunk++)
  table_write_ok(TblLlcMap, 0, lchunk, 0, map_value(0, lchunk % 4, 1'b1, 1), "LLC map");
  for (int unsigned lchunk = 0; lchunk < SfChunks; lchunk++)
  table_write_ok(TblSfMap, 0, lchunk, 0, map_value(0, lchunk % 4, 1'b1, 1), "filter map");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM of domain 1");
  mig_set_budget(1, 256);
  tb_info($sformatf("%0d LLC and %0d filter logical chunks folded onto one block each", LlcChunks,
                    SfChunks));

  // Two lines of every logical chunk, whose tag and offset bits repeat
  // across chunks, so that only the logical chunk in the tag tells them apart
  traffic_domains = 1;
  traffic_pool[0].delete();
  for (int unsigned lchunk = 0; lchunk < chunks; lchunk++)
  for (int unsigned tag = 1; tag <= 2; tag++)
  traffic_pool[0].push_back(mig_fold_addr(lchunk, lchunk % TbCfg.BlockSets, tag));
  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'(1);
    cores[core].keep_log = 1'b0;
    cores[core].keep_percent = 50;
  end
  traffic_mix = MixRandom;
  traffic_percent = 15;
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  while (traffic_issued < 2000) tick(100);
  tb_info($sformatf("folded partition: %0d requests, %0d plain read hits", traffic_issued,
                    mesh.hits));
  $display("MEASURE fold_folded_read_hits %0d -", mesh.hits);
  expect_true(mesh.hits >= 50, $sformatf("%0d read hits among the folded chunks", mesh.hits));

  // Grow: sixteen logical chunks of each array move out to chunks 1 to 4
  llc_step = LlcChunks / 16;
  sf_step  = SfChunks / 16;
  for (int unsigned chunk = 1; chunk <= 4; chunk++) begin
    mig_give(1'b0, chunk, 0, 1);
    mig_give(1'b1, chunk, 0, 1);
  end
  llc_before = mesh.llc_windows.size();
  sf_before  = mesh.sf_windows.size();
  for (int unsigned k = 0; k < 16; k++) begin
    mig_run(CmdMigrate, 1'b0, 1'b0, 1 + k * llc_step, 0, 1 + k % 4, $sformatf("grow LLC %0d", k));
    mig_run(CmdMigrate, 1'b1, 1'b0, 1 + k * sf_step, 0, 1 + k % 4, $sformatf("grow filter %0d", k));
  end
  tb_info($sformatf("grown to five blocks an array: %0d requests", traffic_issued));
  tick(2000);

  // Shrink back, releasing and freeing each block with its last logical chunk
  for (int unsigned k = 0; k < 16; k++) begin
    bit last;
    last = k >= 12;
    mig_run(last ? CmdMigrateRelease : CmdMigrate, 1'b0, last, 1 + k * llc_step, 1 + k % 4, 0,
            $sformatf("shrink LLC %0d", k));
    mig_run(last ? CmdMigrateRelease : CmdMigrate, 1'b1, last, 1 + k * sf_step, 1 + k % 4, 0,
            $sformatf("shrink filter %0d", k));
  end
  tb_info($sformatf("shrunk back to one block an array: %0d requests", traffic_issued));
  tick(2000);
  traffic_on = 1'b0;
  wait_idle(40000);

  // Check every window, the tables and the freed blocks
  wrong = 0;
  for (int unsigned index = llc_before; index < mesh.llc_windows.size(); index++)
  if (mesh.llc_windows[index] != MigLlcHold) wrong++;
  for (int unsigned index = sf_before; index < mesh.sf_windows.size(); index++)
  if (mesh.sf_windows[index] != MigSfHold) wrong++;
  expect_true(mesh.llc_windows.size() == llc_before + 32 && mesh.sf_windows.size() == sf_before + 32,
              "64 windows seen");
  $display("MEASURE fold_windows_off_constant %0d 0", wrong);
  expect_true(wrong == 0, $sformatf("%0d windows differ from the constant", wrong));
  for (int unsigned chunk = 1; chunk <= 4; chunk++) begin
    table_read(TblLlcOwner, 0, chunk, 0, value);
    expect_true(value[6], $sformatf("LLC block of chunk %0d freed (0x%0h)", chunk, value));
    table_read(TblSfOwner, 0, chunk, 0, value);
    expect_true(value[6], $sformatf("filter block of chunk %0d freed (0x%0h)", chunk, value));
  end
  for (int unsigned k = 0; k < 16; k++) begin
    table_read(TblLlcMap, 0, 1 + k * llc_step, 0, value);
    expect_true(value[9] && value[6:0] == 0, $sformatf("LLC map entry %0d points to chunk 0 (0x%0h)",
                                                       1 + k * llc_step, value));
    table_read(TblSfMap, 0, 1 + k * sf_step, 0, value);
    expect_true(value[9] && value[6:0] == 0, $sformatf(
                "filter map entry %0d points to chunk 0 (0x%0h)", 1 + k * sf_step, value));
  end

  // Read every line back
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  empty_caches();
  final_check(1);
  wait_idle(5000);
  report_hit_latency();
endtask

// A migration starts while a dirty back-invalidation and a snoop that finds
// no copy are in flight on its source chunk, and both are answered inside
// the window
task automatic test_mig_inflight_passes();
  core_done_t done;
  longint unsigned ready;
  longint unsigned start;
  longint unsigned commit;
  line_addr_t dirty_lines[4];
  line_addr_t pusher;
  line_addr_t snooped;
  int read_uid;
  int unsigned held;
  int unsigned holder;
  bit error;

  watchdog_limit = 400000;
  reset_dut(16);
  wait_ready(ready);

  // Chunk 0 for the LLC round and chunk 1 for the filter round. The domain
  // owns two LLC columns and one filter column of each, the second filter
  // column of chunk 1 is given before its window.
  for (int unsigned chunk = 0; chunk < 2; chunk++) begin
    mig_give(1'b0, chunk, 0, 1);
    mig_give(1'b0, chunk, 1, 1);
    mig_give(1'b1, chunk, 0, 1);
    mig_map(0, chunk, chunk, chunk, 1);
  end
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM of domain 1");
  mig_set_budget(1, 4);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  for (int unsigned sf = 0; sf < 2; sf++) begin
    string label;
    label = sf ? "filter round" : "LLC round";

    // Cores 1 to 4 hold a line of one set each in M, which fills the filter set
    for (int unsigned index = 0; index < 4; index++) begin
      dirty_lines[index] = tb_addr(1, sf, 5, index + 1);
      do_request(index + 1, ReqRdUnique, dirty_lines[index], done);
      expect_true(done.state == MesiM, $sformatf("%s: core %0d holds its line in M", label, index + 1));
      cores[index+1].hold_back_inv = 1'b1;
    end

    // A fifth line pushes one of them out, and its BACK_INV answer is held
    pusher = tb_addr(1, sf, 5, 9);
    do_request(5, ReqRdShared, pusher, done);
    start = tb_cycle;
    do begin
      held = 0;
      for (int unsigned index = 1; index <= 4; index++) begin
        if (cores[index].held_q.size() > 0) holder = index;
        held += cores[index].held_q.size();
      end
      if (held == 0) tick(1);
      if (tb_cycle - start > 5000) fail_now($sformatf("%s: BACK_INV of a dirty line never arrived", label));
    end while (held == 0);
    tb_info($sformatf("%s: BACK_INV to core %0d held", label, holder));

    // Core 6 read a line and dropped it silently, so core 7's RD_UNIQUE
    // sends it a SNP_INV, whose NO_COPY answer is held back
    snooped = tb_addr(1, sf, 9, 3);
    do_request(6, ReqRdShared, snooped, done);
    void'(cores[6].drop(snooped));
    cores[6].snoop_delay_max = 1 << 30;
    request(7, ReqRdUnique, snooped, read_uid);
    start = tb_cycle;
    while (cores[6].snoop_q.size() == 0) begin
      tick(1);
      if (tb_cycle - start > 5000) fail_now($sformatf("%s: SNP_INV to core 6 never arrived", label));
    end
    cores[6].snoop_q[0].due = tb_cycle + 100000;
    cores[6].snoop_delay_max = 3;
    tb_info($sformatf("%s: SNP_INV to core 6 held", label));

    // Migrate the source block, and answer both snoops inside the window
    if (sf) mig_give(1'b1, 1, 1, 1);
    mig_push(CmdMigrate, sf[0], 1'b0, 1, 0, 0, sf, sf, 0, sf, 1, error);
    expect_true(!error, $sformatf("%s: MIGRATE pushed", label));
    mig_wait_window(sf[0], label);
    commit = mig_commit_slot(sf[0]);
    tick(sf ? 200 : 400);
    cores[6].snoop_q[0].due = tb_cycle;
    for (int unsigned index = 1; index <= 4; index++) begin
      cores[index].hold_back_inv = 1'b0;
      cores[index].release_held();
    end
    tb_info($sformatf("%s: both answers released %0d cycles before the commit slot", label,
                      commit - tb_cycle));

    wait_done(7, read_uid, done);
    expect_true(!done.error && done.with_data && done.state == MesiM, $sformatf(
                "%s: RD_UNIQUE behind the held snoop granted M with data", label));
    expect_true(done.cycle > commit, $sformatf(
                "%s: its read pass after the snoop waited for the commit (done %0d cycles after it)",
                label, longint'(done.cycle) - longint'(commit)));
    protocol_migrate_done(sf[0], $sformatf("inflight_%s", sf ? "filter" : "llc"));
    wait_idle(5000);
    expect_true(cores[holder].holds(dirty_lines[holder-1]) == MesiI, $sformatf(
                "%s: core %0d gave its dirty line to BACK_INV", label, holder));

    // Every line reads back at its latest version
    for (int unsigned index = 1; index <= 4; index++)
    if (cores[index].state_of(dirty_lines[index-1]) == MesiM)
      do_request(index, ReqWriteback, dirty_lines[index-1], done);
    if (cores[7].state_of(snooped) == MesiM) do_request(7, ReqWriteback, snooped, done);
    for (int unsigned index = 0; index < 4; index++) begin
      do_request(0, ReqRdShared, dirty_lines[index], done);
      expect_true(!done.error && cores[0].cache[dirty_lines[index]].version ==
                  model.latest_of(dirty_lines[index]), $sformatf(
                  "%s: line %0d reads its latest version", label, index));
      void'(cores[0].drop(dirty_lines[index]));
    end
    do_request(0, ReqRdShared, snooped, done);
    expect_true(!done.error && cores[0].cache[snooped].version == model.latest_of(snooped),
                $sformatf("%s: the snooped line reads its latest version", label));
    void'(cores[0].drop(snooped));
  end
  wait_idle(5000);
endtask

// Check the count and the whole first-event log of one error kind
task automatic mig_check_log(err_kind_e kind, int unsigned count, int unsigned domain,
                             int unsigned set, int unsigned way, line_addr_t addr,
                             bit check_addr = 1'b1, bit check_place = 1'b1);
  logic [31:0] value;
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  bit error;
  reg_read(reg_err(kind, 0), value, error);
  reg_read(reg_err(kind, 1), info, error);
  reg_read(reg_err(kind, 2), low, error);
  reg_read(reg_err(kind, 3), high, error);
  tb_info($sformatf("error kind %0d: count %0d, set %0d, way %0d, domain %0d, line 0x%0h", kind,
                    value[15:0], info[10:0], info[19:16], info[29:24], {high[9:0], low}));
  expect_true(value[15:0] == count, $sformatf("error kind %0d counted %0d times, expected %0d", kind,
                                              value[15:0], count));
  expect_true(info[31], $sformatf("error kind %0d log valid", kind));
  expect_true(info[29:24] == domain, $sformatf("error kind %0d logged domain %0d, expected %0d", kind,
                                               info[29:24], domain));
  if (check_place)
    expect_true(info[10:0] == set && info[19:16] == way, $sformatf(
              "error kind %0d logged set %0d way %0d, expected set %0d way %0d", kind, info[10:0],
              info[19:16], set, way));
  if (check_addr)
    expect_true({high[9:0], low} == 42'(addr), $sformatf(
                "error kind %0d logged line 0x%0h, expected 0x%0h", kind, {high[9:0], low}, addr));
endtask

task automatic mig_err_count(err_kind_e kind, output int unsigned count);
  logic [31:0] value;
  bit error;
  reg_read(reg_err(kind, 0), value, error);
  count = value[15:0];
endtask

// Check the error interrupt, then clear it by writing one to its status bit
task automatic mig_check_irq(bit expected, string label);
  logic [31:0] value;
  bit error;
  reg_read(RegIrqStatus, value, error);
  expect_true(value[2] == expected && irq_o == expected, $sformatf(
              "%s: IRQ_STATUS.ERROR %0d and irq_o %0d, expected %0d", label, value[2], irq_o,
              expected));
  reg_write(RegIrqStatus, 32'h4, error);
  tick(2);
  reg_read(RegIrqStatus, value, error);
  expect_true(!value[2] && !irq_o, $sformatf("%s: interrupt cleared by writing one", label));
endtask

// Read a line whose data must come back poisoned. The core model takes no
// poisoned beat, so the beats are held at the mesh stop, their poison bits
// are counted and cleared, and then they are delivered.
task automatic mig_read_poisoned(int unsigned core, line_addr_t addr, output int unsigned poisoned,
                                 output core_done_t done);
  int uid;
  int unsigned txn;
  int unsigned beats;
  longint unsigned start;
  mesh.out_take_percent[LinkDout] = 0;
  request(core, ReqRdShared, addr, uid);
  txn = protocol_txn(core, uid);
  start = tb_cycle;
  do begin
    tick(1);
    beats = 0;
    foreach (mesh.dout_buf[index])
    if (int'(mesh.dout_buf[index].core) == core && int'(mesh.dout_buf[index].txn) == txn) beats++;
    if (tb_cycle - start > 5000) fail_now($sformatf("read of %s never returned data", addr_str(addr)));
  end while (beats < 2 && !cores[core].done_log.exists(uid));
  poisoned = 0;
  foreach (mesh.dout_buf[index]) begin
    if (int'(mesh.dout_buf[index].core) != core || int'(mesh.dout_buf[index].txn) != txn) continue;
    if (mesh.dout_buf[index].poison) poisoned++;
    mesh.dout_buf[index].poison = 1'b0;
  end
  mesh.out_take_percent[LinkDout] = 100;
  wait_done(core, uid, done);
endtask

// Domain 1 in slot 0: LLC columns 0 and 1 of chunk 0 and column 0 of chunks
// 1 and 2, filter column 0 of chunks 0 to 2, logical chunk c on chunk c
task automatic mig_ecc_partition();
  longint unsigned ready;
  bit error;
  reset_dut(16);
  wait_ready(ready);
  mig_give(1'b0, 0, 1, 1);
  for (int unsigned chunk = 0; chunk < 3; chunk++) begin
    mig_give(1'b0, chunk, 0, 1);
    mig_give(1'b1, chunk, 0, 1);
  end
  mig_map(0, 0, 0, 0, 1);
  mig_map(0, 1, 1, 1, 1);
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM of domain 1");
  mig_set_budget(1, 8);
  reg_write(RegIrqEnable, 32'h4, error);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);
endtask

// Place a dirty line in the LLC and return its set and way
task automatic mig_dirty_line(line_addr_t addr, output int unsigned set, output int way);
  core_done_t done;
  do_request(0, ReqRdUnique, addr, done);
  do_request(0, ReqWriteback, addr, done);
  set = bd_llc_set(int'(addr[OffsetBits+:LlcChunkBits]), addr);
  bd_find_llc_way(set, addr, way);
  expect_true(way >= 0, $sformatf("line %s found in the LLC", addr_str(addr)));
endtask

// Corrected tag, filter and data reads, their logs and the interrupt
task automatic test_ecc_corrected_reads();
  core_done_t done;
  line_addr_t addr;
  logic [127:0] tag_before;
  logic [127:0] tag_after;
  logic [127:0] word_before;
  logic [127:0] word_after;
  logic [31:0] value;
  int unsigned set;
  int unsigned reads;
  int unsigned count;
  int way;
  bit error;

  watchdog_limit = 200000;
  mig_ecc_partition();
  expect_true(!irq_o, "no interrupt after reset");

  // Tag: one flipped tag bit is corrected, used and written back
  addr = tb_addr(1, 0, 4, 1);
  mig_dirty_line(addr, set, way);
  bd_read_llc_tag(set, way, tag_before);
  bd_flip_llc_tag(set, way, 128'(1) << 3);
  reads = memory.reads;
  do_request(1, ReqRdShared, addr, done);
  expect_true(!done.error && memory.reads == reads, "read of a line with a corrected tag hits");
  bd_read_llc_tag(set, way, tag_after);
  expect_true(tag_after == tag_before, "corrected tag written back in the same pass");
  mig_check_log(ErrTagCorrected, 1, 1, set, way, addr);
  mig_check_irq(1'b1, "corrected tag");
  void'(cores[1].drop(addr));
  do_request(1, ReqRdShared, addr, done);
  mig_err_count(ErrTagCorrected, count);
  expect_true(count == 1, "the written-back tag reads clean");
  void'(cores[1].drop(addr));

  // Filter: one flipped bit of an exclusive entry, which the next reader uses
  addr = tb_addr(1, 0, 6, 2);
  do_request(2, ReqRdShared, addr, done);
  expect_true(done.state == MesiE, "core 2 holds the line E");
  begin
    int sf_way;
    int unsigned sf_set;
    sf_set = bd_sf_set(0, addr);
    bd_find_sf_way(sf_set, addr, sf_way);
    expect_true(sf_way >= 0, "filter entry found");
    bd_flip_sf_entry(sf_set, sf_way, 128'(1) << 1);
    do_request(3, ReqRdShared, addr, done);
    expect_true(!done.error && done.state == MesiS && cores[2].snoops_got[SnpShared] == 1,
                "reader of a corrected exclusive entry snoops the owner and is granted S");
    mig_check_log(ErrSfCorrected, 1, 1, sf_set, sf_way, addr);
    mig_check_irq(1'b1, "corrected filter entry");
    do_request(4, ReqRdShared, addr, done);
    mig_err_count(ErrSfCorrected, count);
    expect_true(count == 1, "the written-back filter entry reads clean");
  end

  // Data: one flipped data bit, with its kind masked from the interrupt
  reg_write(RegErrMask, 32'h7ff & ~32'h10, error);
  addr = tb_addr(1, 0, 8, 3);
  mig_dirty_line(addr, set, way);
  bd_read_data_word(set, way, 5, word_before);
  bd_flip_data_word(set, way, 5, 128'(1) << 17);
  do_request(5, ReqRdShared, addr, done);
  expect_true(!done.error && done.with_data, "read of a line with a corrected data word completes");
  wait_idle(2000);
  bd_read_data_word(set, way, 5, word_after);
  expect_true(word_after == word_before, "corrected data word written back");
  mig_check_log(ErrDataCorrected, 1, 1, set, way, addr);
  mig_check_irq(1'b0, "corrected data word with its kind masked");
  void'(cores[5].drop(addr));
  do_request(5, ReqRdShared, addr, done);
  mig_err_count(ErrDataCorrected, count);
  expect_true(count == 1, "the written-back data word reads clean");
  reg_write(RegErrMask, 32'h7ff, error);

  // A write to ERR_COUNT clears the count and the log
  reg_write(reg_err(ErrTagCorrected, 0), 0, error);
  reg_read(reg_err(ErrTagCorrected, 0), value, error);
  expect_true(value[15:0] == 0, "ERR_COUNT cleared");
  reg_read(reg_err(ErrTagCorrected, 1), value, error);
  expect_true(!value[31], "ERR_INFO no longer valid");
  wait_idle(2000);
endtask

// An uncorrectable data word returns the line poisoned, and the poisoned
// dirty line is logged when it is written to memory. The flipped bits are
// check bits, so the data bits stay right and the memory model can check them.
task automatic test_ecc_data_poison();
  core_done_t done;
  line_addr_t addr;
  logic [31:0] result;
  int unsigned set;
  int unsigned poisoned;
  int way;
  bit error;

  watchdog_limit = 200000;
  mig_ecc_partition();
  addr = tb_addr(1, 0, 9, 1);
  mig_dirty_line(addr, set, way);
  bd_flip_data_word(set, way, 2, 128'(3) << WordWidth);

  mig_read_poisoned(1, addr, poisoned, done);
  expect_true(!done.error && done.with_data && poisoned == 2, $sformatf(
              "read of an uncorrectable word returns the line with poison on %0d of 2 beats",
              poisoned));
  mig_check_log(ErrDataUncorrected, 1, 1, set, way, addr);
  mig_check_irq(1'b1, "uncorrectable data word");
  void'(cores[1].drop(addr));

  // The line stays poisoned for the next reader
  mig_read_poisoned(2, addr, poisoned, done);
  expect_true(poisoned == 2, $sformatf("second read poisoned on %0d of 2 beats", poisoned));
  void'(cores[2].drop(addr));

  // FLUSH_DOMAIN writes the dirty poisoned line to memory as it is
  mig_push(CmdFlushDomain, 1'b0, 1'b0, 1, 0, 0, 0, 0, 0, 0, 0, error);
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("FLUSH_DOMAIN status %0d", result[2:0]));
  wait_idle(5000);
  expect_true(mig_writes_of(addr) == 1, $sformatf("poisoned line written to memory %0d times",
                                                  mig_writes_of(addr)));
  mig_check_log(ErrPoisonToMemory, 1, 1, 0, 0, addr, 1'b1, 1'b0);
endtask

// Make domain 1 resident again after a flush, on the same blocks and maps
task automatic mig_ecc_restore();
  mig_give(1'b0, 0, 1, 1);
  for (int unsigned chunk = 0; chunk < 3; chunk++) begin
    mig_give(1'b0, chunk, 0, 1);
    mig_give(1'b1, chunk, 0, 1);
  end
  mig_map(0, 0, 0, 0, 1);
  mig_map(0, 1, 1, 1, 1);
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM of domain 1");
endtask

// An uncorrectable tag of a dirty line, then a migration of its chunk: reads
// at that offset get ERROR, never stale data, until FLUSH_DOMAIN
task automatic test_ecc_mark_migration();
  core_done_t done;
  line_addr_t dirty;
  line_addr_t clean;
  line_addr_t owned;
  line_addr_t other_chunk;
  logic [31:0] result;
  int unsigned set;
  int unsigned reads;
  int unsigned pulls;
  int unsigned count;
  int way;
  bit error;

  watchdog_limit = 300000;
  mig_ecc_partition();

  // Logical chunk 0 lives in column 0 of chunk 0 only for this test
  table_write_ok(TblLlcOwner, 0, 0, 1, owner_value(1'b1, 0), "column 1 of chunk 0 freed");
  dirty = tb_addr(1, 0, 6, 1);
  clean = tb_addr(1, 0, 6, 2);
  owned = tb_addr(1, 0, 6, 3);
  other_chunk = tb_addr(1, 1, 6, 4);
  mig_dirty_line(dirty, set, way);
  do_request(1, ReqRdShared, clean, done);
  void'(cores[1].drop(clean));
  do_request(3, ReqRdUnique, owned, done);
  expect_true(done.state == MesiM, "core 3 holds a line of the same set in M");

  // Two check bits of the dirty line's tag: the tag is intact but uncorrectable
  bd_flip_llc_tag(set, way, 128'(3) << MigLlcEntryBits);
  reads = memory.reads;
  do_request(2, ReqRdShared, dirty, done);
  expect_true(done.error, "read of the line behind the uncorrectable tag answered with ERROR");
  expect_true(memory.reads == reads, "no stale memory data read for it");
  // Every lookup of the set by the domain finds the bad way again, a later
  // pass of core 3's request included, so the count is at least one. An
  // uncorrectable entry is logged with a zero line address.
  mig_err_count(ErrTagUncorrected, count);
  mig_check_log(ErrTagUncorrected, count > 0 ? count : 1, 1, set, way, '0);
  mig_check_irq(1'b1, "uncorrectable tag");

  // Hits at the marked offset still work, misses there get ERROR in any chunk
  do_request(2, ReqRdShared, clean, done);
  expect_true(!done.error && done.with_data, "hit at the marked offset served");
  void'(cores[2].drop(clean));
  do_request(2, ReqRdShared, other_chunk, done);
  expect_true(done.error, "miss at the marked offset of another chunk answered with ERROR");
  do_request(2, ReqRdShared, tb_addr(1, 0, 7, 1), done);
  expect_true(!done.error, "miss at an unmarked offset served");
  void'(cores[2].drop(tb_addr(1, 0, 7, 1)));

  // Move the chunk: the mark stays with the domain and the offset
  mig_push(CmdMigrate, 1'b0, 1'b0, 1, 0, 0, 0, 0, 0, 2, 0, error);
  protocol_migrate_done(1'b0, "ecc_mark_migration");
  reads = memory.reads;
  do_request(2, ReqRdShared, dirty, done);
  expect_true(done.error && memory.reads == reads,
              "after the migration the lost line is still answered with ERROR, not stale data");
  do_request(2, ReqRdShared, clean, done);
  expect_true(!done.error && done.with_data, "the moved clean line hits in its new block");
  void'(cores[2].drop(clean));

  // The owner's write-back at the marked offset is accepted
  pulls = cores[3].pulls;
  do_request(3, ReqWriteback, owned, done);
  expect_true(!done.error && cores[3].pulls == pulls + 1,
              "owner's WRITEBACK at an LLC-marked offset accepted and pulled");
  do_request(4, ReqRdShared, owned, done);
  if (done.error)
    expect_true(model.mem_version_of(owned) == model.latest_of(owned),
                "a written-back line that now misses was written to memory");
  else void'(cores[4].drop(owned));
  mig_err_count(ErrTagUncorrected, count);
  tb_info($sformatf("%0d uncorrectable tag events logged", count));

  // FLUSH_DOMAIN clears the mark; the line behind the bad tag was lost
  mig_push(CmdFlushDomain, 1'b0, 1'b0, 1, 0, 0, 0, 0, 0, 0, 0, error);
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("FLUSH_DOMAIN status %0d", result[2:0]));
  wait_idle(5000);
  model.mark_lost(dirty);
  mig_ecc_restore();
  do_request(2, ReqRdShared, other_chunk, done);
  expect_true(!done.error, "after the flush the offset is no longer marked");
  do_request(5, ReqRdShared, dirty, done);
  expect_true(!done.error && cores[5].cache[dirty].version == model.mem_version_of(dirty),
              "after the flush the lost line reads what memory holds");
  do_request(6, ReqRdShared, owned, done);
  expect_true(!done.error && cores[6].cache[owned].version == model.latest_of(owned),
              "the written-back line survived the flush");
  wait_idle(5000);
endtask

// An uncorrectable filter entry of a modified line: the next reader gets
// ERROR, not stale data, and the owner's write-back is refused and logged
task automatic test_ecc_sf_uncorrectable();
  core_done_t done;
  line_addr_t addr;
  line_addr_t neighbour;
  logic [31:0] result;
  int unsigned sf_set;
  int unsigned pulls;
  int unsigned count;
  int sf_way;
  bit error;

  watchdog_limit = 300000;
  mig_ecc_partition();
  addr = tb_addr(1, 0, 10, 1);
  neighbour = tb_addr(1, 1, 10, 2);
  do_request(2, ReqRdUnique, addr, done);
  expect_true(done.state == MesiM, "core 2 holds the line in M");
  sf_set = bd_sf_set(0, addr);
  bd_find_sf_way(sf_set, addr, sf_way);
  expect_true(sf_way >= 0, "filter entry found");
  bd_flip_sf_entry(sf_set, sf_way, 128'(3) << MigSfEntryBits);

  do_request(3, ReqRdShared, addr, done);
  expect_true(done.error, "reader of a line whose filter entry is lost answered with ERROR");
  expect_true(cores[2].snoops_got[SnpShared] == 0 && cores[2].state_of(addr) == MesiM,
              "the owner keeps its modified copy");
  mig_err_count(ErrSfUncorrected, count);
  mig_check_log(ErrSfUncorrected, count > 0 ? count : 1, 1, sf_set, sf_way, '0);
  mig_check_irq(1'b1, "uncorrectable filter entry");
  do_request(3, ReqRdShared, neighbour, done);
  expect_true(done.error, "filter miss at the marked offset of another chunk answered with ERROR");

  // The owner's write-back misses in the filter at the marked offset
  mig_err_count(ErrRequest, count);
  pulls = cores[2].pulls;
  do_request(2, ReqWriteback, addr, done);
  expect_true(done.error && cores[2].pulls == pulls + 1,
              "WRITEBACK that misses at a filter-marked offset pulled once and refused");
  mig_check_log(ErrRequest, count + 1, 1, 0, 0, addr, 1'b1, 1'b0);

  // FLUSH_DOMAIN clears the mark
  mig_push(CmdFlushDomain, 1'b0, 1'b0, 1, 0, 0, 0, 0, 0, 0, 0, error);
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("FLUSH_DOMAIN status %0d", result[2:0]));
  wait_idle(5000);
  mig_ecc_restore();
  do_request(3, ReqRdShared, neighbour, done);
  expect_true(!done.error, "after the flush the filter offset is no longer marked");
  do_request(4, ReqRdShared, addr, done);
  expect_true(!done.error && cores[4].cache[addr].version == model.mem_version_of(addr),
              "after the flush the lost line reads what memory holds");
  wait_idle(5000);
endtask

// A correctable data error inside a migrated line arrives corrected and is
// logged once, and an uncorrectable one stays poisoned through the move
task automatic test_ecc_data_migrated();
  core_done_t done;
  line_addr_t fixed;
  line_addr_t poisoned_line;
  logic [31:0] result;
  logic [127:0] word_before;
  logic [127:0] word_after;
  int unsigned fixed_set;
  int unsigned poison_set;
  int unsigned poisoned;
  int unsigned count;
  int fixed_way;
  int poison_way;
  int moved_way;
  bit error;

  watchdog_limit = 300000;
  mig_ecc_partition();
  fixed = tb_addr(1, 0, 3, 1);
  poisoned_line = tb_addr(1, 0, 12, 1);
  mig_dirty_line(fixed, fixed_set, fixed_way);
  mig_dirty_line(poisoned_line, poison_set, poison_way);
  bd_read_data_word(fixed_set, fixed_way, 4, word_before);
  bd_flip_data_word(fixed_set, fixed_way, 4, 128'(1) << 40);
  bd_flip_data_word(poison_set, poison_way, 1, 128'(3) << (WordWidth + 2));

  // Move the source column into column 1 of the same chunk
  mig_push(CmdMigrate, 1'b0, 1'b0, 1, 0, 0, 0, 0, fixed_way / TbCfg.ColumnWays, 0,
           1 - fixed_way / TbCfg.ColumnWays, error);
  protocol_migrate_done(1'b0, "ecc_data_migrated");
  // A move read logs the command's domain and the source set and way, with a
  // zero line address
  mig_check_log(ErrDataCorrected, 1, 1, fixed_set, fixed_way, '0);
  mig_check_log(ErrDataUncorrected, 1, 1, poison_set, poison_way, '0);

  // The corrected line was written corrected at the destination
  bd_find_llc_way(fixed_set, fixed, moved_way);
  expect_true(moved_way >= 0 && moved_way / TbCfg.ColumnWays != fixed_way / TbCfg.ColumnWays,
              $sformatf("corrected line moved to way %0d", moved_way));
  if (moved_way >= 0) begin
    bd_read_data_word(fixed_set, moved_way, 4, word_after);
    expect_true(word_after == word_before, "moved word stored corrected");
  end
  do_request(1, ReqRdShared, fixed, done);
  expect_true(!done.error && cores[1].cache[fixed].version == model.latest_of(fixed),
              "moved line reads its latest data");
  mig_err_count(ErrDataCorrected, count);
  expect_true(count == 1, $sformatf("the correctable error logged once (%0d)", count));

  // The poisoned line is still poisoned after the move
  mig_read_poisoned(2, poisoned_line, poisoned, done);
  expect_true(!done.error && poisoned == 2, $sformatf(
              "moved poisoned line returned with poison on %0d of 2 beats", poisoned));
  wait_idle(5000);
endtask

// A corrected data read of a dirty line queues its corrected write-back, and
// the fill pass of a miss of the same domain in the same set, issued two cycles
// later, must not take that way. Two cycles is the closest that the issue hold
// allows, and a fill in the adjacent slot is an error. The miss is sent first,
// and the read is aimed so that its hit pass enters the pipeline two cycles
// before the fill pass.
task automatic test_corrected_writeback_victim();
  core_done_t done;
  line_addr_t victim;
  line_addr_t fill;
  longint unsigned start;
  longint unsigned read_delay;
  longint unsigned fill_delay;
  int unsigned set;
  int unsigned count;
  int unsigned key_read;
  int unsigned key_fill;
  int unsigned adjacent;
  int unsigned held_out;
  int way;
  int uid_read;
  int uid_fill;

  watchdog_limit = 300000;
  mig_ecc_partition();
  adjacent = 0;
  held_out = 0;

  // Measure when a request and a memory fill pass issue after they are sent
  mig_issue_delay(5, tb_addr(1, 0, 15, 77), read_delay);
  mig_fill_issue.delete();
  mig_issue_watch = 1'b1;
  start = tb_cycle;
  request(5, ReqRdShared, tb_addr(1, 0, 14, 78), uid_fill);
  key_fill = mig_key(5, uid_fill);
  wait_done(5, uid_fill, done);
  expect_true(mig_fill_issue.exists(key_fill), "fill pass seen on the observation port");
  fill_delay = mig_fill_issue.exists(key_fill) ? mig_fill_issue[key_fill] - start : 0;
  tb_info($sformatf("a miss issues its fill pass %0d cycles after it is sent", fill_delay));

  // Logical chunk 1 has one LLC column, so four lines fill a set
  for (int unsigned round = 0; round < TbCfg.BlockSets; round++) begin
    int aim;
    victim = tb_addr(1, 1, round, 1);
    mig_dirty_line(victim, set, way);
    for (int unsigned tag = 2; tag <= TbCfg.ColumnWays; tag++) begin
      do_request(1, ReqRdShared, tb_addr(1, 1, round, tag), done);
      void'(cores[1].drop(tb_addr(1, 1, round, tag)));
    end
    bd_flip_data_word(set, way, round % WordsPerLine, 128'(1) << (round * 3));

    fill = tb_addr(1, 1, round, 40);
    aim = int'(fill_delay) - int'(read_delay) - 2 + int'(round % 7) - 3;
    mig_first_issue.delete();
    mig_fill_issue.delete();
    request(3, ReqRdShared, fill, uid_fill);
    key_fill = mig_key(3, uid_fill);
    tick(aim);
    request(2, ReqRdShared, victim, uid_read);
    key_read = mig_key(2, uid_read);
    wait_done(2, uid_read, done);
    expect_true(!done.error && done.with_data, $sformatf("round %0d: corrected read completes", round));
    wait_done(3, uid_fill, done);
    expect_true(!done.error && done.with_data, $sformatf("round %0d: fill completes", round));
    wait_idle(2000);
    if (mig_first_issue.exists(key_read) && mig_fill_issue.exists(key_fill)) begin
      longint gap;
      gap = longint'(mig_fill_issue[key_fill]) - longint'(mig_first_issue[key_read]);
      tb_info($sformatf("round %0d: fill pass issued %0d cycles after the corrected read", round,
                        gap));
      if (gap == 2) adjacent++;
      if (gap == 1 || gap == -1) begin
        held_out++;
        tb_error($sformatf("round %0d: fill pass and corrected read of one domain in adjacent cycles",
                           round));
      end
    end
    void'(cores[2].drop(victim));
    void'(cores[3].drop(fill));

    // Both lines read back with their own data
    do_request(4, ReqRdShared, fill, done);
    expect_true(!done.error && cores[4].cache[fill].version == model.latest_of(fill), $sformatf(
                "round %0d: the filled line reads its own data", round));
    void'(cores[4].drop(fill));
    do_request(4, ReqRdShared, victim, done);
    expect_true(!done.error && cores[4].cache[victim].version == model.latest_of(victim), $sformatf(
                "round %0d: the corrected line reads its latest data", round));
    void'(cores[4].drop(victim));
  end
  mig_issue_watch = 1'b0;
  $display("MEASURE corrected_writeback_victim_two_cycle_rounds %0d -", adjacent);
  expect_true(adjacent >= 1, $sformatf(
              "%0d rounds with the fill pass two cycles after the corrected read", adjacent));
  expect_true(held_out == 0, $sformatf(
              "%0d rounds with the fill pass and the corrected read in adjacent cycles", held_out));
  mig_err_count(ErrDataCorrected, count);
  $display("MEASURE corrected_writeback_victim_corrections %0d %0d", count, TbCfg.BlockSets);
  expect_true(count == TbCfg.BlockSets, $sformatf("%0d corrected data reads logged", count));
  wait_idle(5000);
endtask

// Push a dirty line out of a one-column set with other lines, until the
// block writes it to memory. Each filler is written back, which removes its
// filter entry, so that no filter victim takes a core's copy of the line.
task automatic mig_evict(line_addr_t addr, int unsigned core, int unsigned first_tag,
                         output bit evicted);
  core_done_t done;
  int unsigned writes;
  line_addr_t filler;
  writes = mig_writes_of(addr);
  evicted = 1'b0;
  for (int unsigned tag = first_tag; tag < first_tag + 16 && !evicted; tag++) begin
    filler = tb_addr(1, int'(addr[OffsetBits+:LlcChunkBits]), int'(addr[OffsetBits-1:0]), tag);
    do_request(core, ReqRdUnique, filler, done);
    do_request(core, ReqWriteback, filler, done);
    evicted = mig_writes_of(addr) > writes;
  end
endtask

// Memory reads and writes of one line never overlap: a line is written to
// memory twice in a row, then read again, while the memory holds back its
// write responses and reorders responses of different IDs. The memory model
// flags an AR or AW of a line whose earlier write has no response yet, and
// the reference model a write that takes a line back to an older version.
task automatic test_axi_same_line_order();
  core_done_t done;
  line_addr_t addr;
  bit evicted;
  int unsigned raced_reads;
  int unsigned raced_writes;
  int unsigned tag_base;

  watchdog_limit = 600000;
  mig_ecc_partition();
  memory.write_latency = 400;
  raced_reads = 0;
  raced_writes = 0;
  tag_base = 100;

  for (int unsigned round = 0; round < 8; round++) begin
    addr = tb_addr(1, 1, round, 1);

    // The LLC holds the line dirty while core 2 holds a newer copy in M
    do_request(0, ReqRdUnique, addr, done);
    do_request(0, ReqWriteback, addr, done);
    do_request(2, ReqRdUnique, addr, done);
    expect_true(done.state == MesiM, $sformatf("round %0d: core 2 holds the line in M", round));

    // First write: the LLC's dirty copy is pushed out
    mig_evict(addr, 1, tag_base, evicted);
    tag_base += 16;

    // Second write: core 2's copy is placed and pushed out at once
    do_request(2, ReqWriteback, addr, done);
    if (memory.wr_open.exists(addr) && memory.wr_open[addr] > 0) raced_writes++;
    mig_evict(addr, 3, tag_base, evicted);
    tag_base += 16;
    expect_true(evicted, $sformatf("round %0d: written-back line pushed out to memory", round));

    // A read right behind the last write
    if (memory.wr_open.exists(addr) && memory.wr_open[addr] > 0) raced_reads++;
    do_request(4, ReqRdShared, addr, done);
    expect_true(!done.error && cores[4].cache[addr].version == model.latest_of(addr), $sformatf(
                "round %0d: the line read back at its latest version %0d", round,
                model.latest_of(addr)));
    void'(cores[4].drop(addr));
  end
  wait_idle(5000);
  tick(500);

  // Memory holds the last version of every line
  for (int unsigned round = 0; round < 8; round++) begin
    line_addr_t got_addr;
    int unsigned got_version;
    addr = tb_addr(1, 1, round, 1);
    void'(line_decode(memory.read_line(addr), got_addr, got_version));
    expect_true(got_version == model.latest_of(addr), $sformatf(
                "round %0d: memory holds version %0d, latest %0d", round, got_version,
                model.latest_of(addr)));
  end
  $display("MEASURE axi_reads_behind_open_write %0d -", raced_reads);
  $display("MEASURE axi_writes_behind_open_write %0d -", raced_writes);
  expect_true(raced_reads >= 4 && raced_writes >= 4, $sformatf(
              "%0d reads and %0d second writes of a line met its open write", raced_reads,
              raced_writes));
endtask

task automatic run_migration_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "mig_window_saturated": test_mig_window_saturated();
    "cmd_nonresident_reject": test_cmd_nonresident_reject();
    "regs_during_window": test_regs_during_window();
    "mig_wb_race": test_mig_wb_race();
    "mig_sf_full_displace": test_mig_sf_full_displace();
    "mig_map_restore": test_mig_map_restore();
    "mig_fold_min_partition": test_mig_fold_min_partition();
    "mig_inflight_passes": test_mig_inflight_passes();
    "ecc_corrected_reads": test_ecc_corrected_reads();
    "ecc_data_poison": test_ecc_data_poison();
    "ecc_mark_migration": test_ecc_mark_migration();
    "ecc_sf_uncorrectable": test_ecc_sf_uncorrectable();
    "ecc_data_migrated": test_ecc_data_migrated();
    "corrected_writeback_victim": test_corrected_writeback_victim();
    "axi_same_line_order": test_axi_same_line_order();
    default: found = 1'b0;
  endcase
endtask

// Find a written-back line by its stored bits, flip and restore a bit of each array, and read
// the line through the block afterwards
task automatic test_backdoor_access();
  core_done_t done;
  line_addr_t addr;
  line_t expected;
  int unsigned set;
  int llc_way;
  int sf_way;
  bd_llc_code_t tag_before;
  bd_llc_code_t tag_after;
  bd_sf_code_t entry_before;
  bd_sf_code_t entry_after;
  bd_data_code_t word_before;
  bd_data_code_t word_after;

  // Domain 1 maps logical chunk 1 onto physical chunk 1, column 0, in both arrays
  addr = tb_addr(1, 1, 7, 9);
  set  = bd_llc_set(1, addr);
  start_block(1);

  do_request(0, ReqRdUnique, addr, done);
  expect_true(done.state == MesiM, "RD_UNIQUE is granted M");
  bd_find_sf_way(bd_sf_set(1, addr), addr, sf_way);
  expect_true(sf_way >= 0 && sf_way < TbCfg.ColumnWays, $sformatf(
              "filter entry found in the owned column (way %0d)", sf_way));
  if (sf_way >= 0) begin
    bd_read_sf_entry(bd_sf_set(1, addr), sf_way, entry_before);
    expect_true(entry_before[BdSfEntryBits-2] && entry_before[SfChunkBits+BdSfTagBits],
                "filter entry is exclusive with core 0 as its sharer");
    bd_flip_sf_entry(bd_sf_set(1, addr), sf_way, bd_mask_t'(1) << (BdSfEntryBits + 1));
    bd_read_sf_entry(bd_sf_set(1, addr), sf_way, entry_after);
    expect_true(entry_after == (entry_before ^ (bd_sf_code_t'(1) << (BdSfEntryBits + 1))),
                "filter check bit flipped");
    bd_flip_sf_entry(bd_sf_set(1, addr), sf_way, bd_mask_t'(1) << (BdSfEntryBits + 1));
    bd_read_sf_entry(bd_sf_set(1, addr), sf_way, entry_after);
    expect_true(entry_after == entry_before, "filter entry restored");
  end

  do_request(0, ReqWriteback, addr, done);
  expect_true(!done.error, "the write-back completes");
  wait_idle(2000);
  expected = line_value(addr, model.latest_of(addr));

  bd_find_llc_way(set, addr, llc_way);
  expect_true(llc_way >= 0 && llc_way < TbCfg.ColumnWays, $sformatf(
              "LLC line found in the owned column (way %0d)", llc_way));
  if (llc_way >= 0) begin
    bd_read_llc_tag(set, llc_way, tag_before);
    expect_true(tag_before[BdLlcEntryBits-2], "the written-back line is dirty");
    bd_flip_llc_tag(set, llc_way, bd_mask_t'(1) << 2);
    bd_read_llc_tag(set, llc_way, tag_after);
    expect_true(tag_after == (tag_before ^ bd_llc_code_t'(4)), "tag bit 2 flipped");
    bd_flip_llc_tag(set, llc_way, bd_mask_t'(1) << 2);
    bd_read_llc_tag(set, llc_way, tag_after);
    expect_true(tag_after == tag_before, "tag restored");

    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      bd_read_data_word(set, llc_way, word, word_before);
      expect_true(word_before[WordWidth-1:0] == expected[word*WordWidth+:WordWidth], $sformatf(
                  "stored data word %0d holds the written-back value", word));
    end
    bd_read_data_word(set, llc_way, 3, word_before);
    bd_flip_data_word(set, llc_way, 3, bd_mask_t'(1) << 70);
    bd_read_data_word(set, llc_way, 3, word_after);
    expect_true(word_after == (word_before ^ (bd_data_code_t'(1) << 70)),
                "check bit 6 of data word 3 flipped");
    bd_flip_data_word(set, llc_way, 3, bd_mask_t'(1) << 70);
    bd_read_data_word(set, llc_way, 3, word_after);
    expect_true(word_after == word_before, "data word 3 restored");
  end

  // The block still returns the written-back line
  do_request(1, ReqRdShared, addr, done);
  expect_true(!done.error, "the read after the backdoor accesses completes");
  wait_idle(2000);
endtask
