// Write-queue race tests

// Domain 1 is in slot 0 and sends the races from the cores with core % 4 == 0. The other
// cores belong to domains 2 to 4, whose read and write-back hits keep the data RAM port busy.
localparam int unsigned QueueDomains = 4;
localparam int unsigned QueuePushers = 6;
localparam int unsigned QueueBusyPushers = 6;
localparam int unsigned QueueReserve = 12;
localparam int unsigned QueueTrafficCores = 8;
localparam int unsigned QueueHitCores = 2;
localparam int unsigned QueueHitLines = 1;

// Own lines of each core of the other domains. A core holds at most four write-backs, and
// while domain 1's lines go its write-backs wait, so it needs more lines than that to go on
// reading.
localparam int unsigned QueueTrafficLines = 12;

// First guess of the cycles from the release of the held write-backs to the target's pass: a
// line of each pusher and the target's, two beats each, and the pass itself
localparam int unsigned QueueReleaseGuess = 2 * (QueuePushers + 1) + 6;

// Cycles for which the other domains' lines are held before domain 1's go
localparam int unsigned QueueOthersLead = 12;

int unsigned queue_cores[$];

// Watch of one line's way: when its tag was placed, when the data RAM first held its value,
// and when the tag of that way stopped holding it
bit queue_watch_on;
int queue_watch_way;
longint unsigned queue_watch_placed;
longint unsigned queue_watch_landed;
longint unsigned queue_watch_left;

// LLC chunks 0 and 1 (column 0) take logical chunk 0 in turn, LLC chunk 2 (column 0) holds
// logical chunk 1, and the domain owns every filter column of chunks 0 and 1
task automatic queue_partition();
  longint unsigned ready;
  bit error;

  reset_dut(16);
  wait_ready(ready);
  for (int unsigned chunk = 0; chunk < 3; chunk++) mig_give(1'b0, chunk, 0, 1);
  for (int unsigned column = 0; column < NumColumns; column++) begin
    mig_give(1'b1, 0, column, 1);
    mig_give(1'b1, 1, column, 1);
  end
  mig_map(0, 0, 0, 0, 1);
  mig_map(0, 1, 2, 1, 1);
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM of domain 1");
  mig_set_budget(1, 64);

  // Reserve trackers for domain 1, so that the other domains' hits cannot hold them all
  reg_write(reg_reserve(1), QueueReserve, error);
  expect_true(!error, "reservation of domain 1 written");

  // Other domains on chunks 2 and up, in columns 1 to 3
  for (int unsigned index = 1; index < QueueDomains; index++)
  setup_domain(index + 1, index, 2 * index, 2, index % NumColumns, std_lchunks);
  traffic_domains = QueueDomains;
  all_hit_lines = QueueTrafficLines;
  queue_cores.delete();
  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'((core % QueueDomains) + 1);
    if (core % QueueDomains == 0) begin
      queue_cores.push_back(core);
      traffic_skip[core] = 1'b1;
      cores[core].capacity = 1024;

      // Let each core hold the pushers, the raced lines and a hit line in flight at once, which
      // the two cores of domain 1 in the small build need
      cores[core].max_txns = 16;
      cores[core].wb_capacity = 16;
    end else if (core >= QueueTrafficCores) begin
      traffic_skip[core] = 1'b1;
    end else begin
      cores[core].keep_log = 1'b0;
    end
  end
  tb_info($sformatf("domain 1 sends from %0d cores, domains 2 to %0d run hits on cores 1 to %0d",
                    queue_cores.size(), QueueDomains, QueueTrafficCores - 1));
endtask

// Hit lines of domain 1 in logical chunk 1, at offsets 8 to 13
function automatic line_addr_t queue_hit_line(int unsigned rank, int unsigned index);
  int unsigned number;
  number = rank * QueueHitLines + index;
  return tb_addr(1, 1, 8 + number % 6, 60 + number / 6);
endfunction

// Domain 1's own hits: a few of its cores, not the one that sends the target, each read a hit
// line, store to it and write it back, so that domain 1's slots also carry data accesses
bit queue_hits_on;
bit queue_hits_paused;

task automatic queue_hits();
  while (queue_hits_on) begin
    foreach (queue_cores[rank]) begin
      rl_tb_core l2;
      if (rank == 0 || rank > QueueHitCores || queue_hits_paused) continue;
      l2 = cores[queue_cores[rank]];
      for (int unsigned index = 0; index < QueueHitLines; index++) begin
        line_addr_t line;
        line = queue_hit_line(rank, index);
        if (l2.state_of(line) == MesiE) void'(l2.store(line));
        if (l2.state_of(line) == MesiM) begin
          if (l2.can_issue(ReqWriteback, line)) begin
            void'(l2.issue(ReqWriteback, line));
            break;
          end
        end else if (l2.can_issue(ReqRdUnique, line)) begin
          void'(l2.issue(ReqRdUnique, line));
          break;
        end
      end
    end
    tick(1);
  end
endtask

// Start the other domains' hits, and domain 1's when asked, and let their lines settle in the
// LLC the first time
task automatic queue_traffic_start(int unsigned settle, bit own_hits);
  traffic_mix = MixAllHit;
  traffic_percent = 100;
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  queue_hits_on = own_hits;
  queue_hits_paused = 1'b0;
  if (own_hits) begin
    fork
      queue_hits();
    join_none
  end
  tick(settle);
endtask

// Stop the hits and let every request complete
task automatic queue_traffic_stop();
  traffic_on = 1'b0;
  queue_hits_on = 1'b0;
  wait_idle(40000);
endtask

function automatic int unsigned queue_core(int unsigned index);
  return queue_cores[index%queue_cores.size()];
endfunction

// Make four lines of domain 1 the only lines of their set, each dirty. Lines found in the set
// are read first, so that a line that must leave it is the least recently used.
task automatic queue_dirty_set(int unsigned set, line_addr_t lines[4], output line_addr_t in_way[4]);
  core_done_t done;
  int way;
  int unsigned missing;

  for (int unsigned tries = 0; tries < 6; tries++) begin
    missing = 0;
    foreach (lines[index]) begin
      bd_find_llc_way(set, lines[index], way);
      if (way < 0) missing++;
    end
    if (missing == 0) break;
    foreach (lines[index]) begin
      bd_find_llc_way(set, lines[index], way);
      if (way < 0) continue;
      do_request(queue_core(1), ReqRdShared, lines[index], done);
      void'(cores[queue_core(1)].drop(lines[index]));
    end
    foreach (lines[index]) begin
      bd_find_llc_way(set, lines[index], way);
      if (way >= 0) continue;
      do_request(queue_core(0), ReqRdUnique, lines[index], done);
      do_request(queue_core(0), ReqWriteback, lines[index], done);
    end
  end

  // Name the line in each way of the domain's column
  for (int unsigned way = 0; way < TbCfg.ColumnWays; way++) in_way[way] = '0;
  foreach (lines[index]) begin
    bd_find_llc_way(set, lines[index], way);
    expect_true(way >= 0 && way < int'(TbCfg.ColumnWays), $sformatf(
                "line %s placed in the domain's column of set %0d (way %0d)", addr_str(
                lines[index]), set, way));
    if (way >= 0 && way < int'(TbCfg.ColumnWays)) in_way[way] = lines[index];
  end
endtask

// Touch ways 1, 2 and 3 in that order, so that way 0 is the least recently used under a tree
// and under a true LRU order. A read leaves the line with the core in E or M.
task automatic queue_touch(line_addr_t in_way[4], int unsigned cores_used[3], req_op_e op);
  core_done_t done;
  for (int unsigned way = 1; way < TbCfg.ColumnWays; way++) begin
    do_request(cores_used[way-1], op, in_way[way], done);
    expect_true(!done.error, $sformatf("way %0d touched", way));
    if (op == ReqRdShared) void'(cores[cores_used[way-1]].drop(in_way[way]));
  end
endtask

// Pusher lines of logical chunk 1, one in each of the sets at offsets 1 and up
function automatic line_addr_t queue_pusher(int unsigned pusher, int unsigned round);
  return tb_addr(1, 1, pusher + 1, 200 + round);
endfunction

// Hold each pusher line modified and out of the LLC, in a set that holds four dirty lines, so
// that its write-back allocates over a dirty victim and leaves its data in the write queue
task automatic queue_pushers_ready(int unsigned round, int unsigned count);
  core_done_t done;
  line_addr_t lines[4];
  line_addr_t in_way[4];
  line_addr_t line;
  int unsigned set;
  int way;

  for (int unsigned pusher = 0; pusher < count; pusher++) begin
    line = queue_pusher(pusher, round);
    for (int unsigned tag = 0; tag < 4; tag++) lines[tag] = tb_addr(1, 1, pusher + 1, tag + 1);
    set = bd_llc_set(2, line);
    do_request(queue_core(pusher), ReqRdUnique, line, done);
    void'(cores[queue_core(pusher)].store(line));
    queue_dirty_set(set, lines, in_way);
    bd_find_llc_way(set, line, way);
    expect_true(way < 0, $sformatf("round %0d: pusher %s is held modified out of the LLC",
                                   round, addr_str(line)));
  end
endtask

// Send a write-back of a held core and wait for its pull, so that the lines of each core stand
// in the order in which they were sent
task automatic queue_send_held(int unsigned round, int unsigned core, line_addr_t line,
                               ref int uids[$], ref int unsigned owners[$],
                               ref line_addr_t lines[$], output int unsigned txn);
  int uid;
  int unsigned one_owner[$];
  line_addr_t one_line[$];
  request(core, ReqWriteback, line, uid);
  txn = protocol_txn(core, uid);
  uids.push_back(uid);
  owners.push_back(core);
  lines.push_back(line);
  one_owner.push_back(core);
  one_line.push_back(line);
  queue_wait_pulled(round, one_owner, one_line);
endtask

// Wait with the data-in link held until every listed write-back has been pulled
task automatic queue_wait_pulled(int unsigned round, int unsigned owners[$], line_addr_t lines[$]);
  longint unsigned from;
  bit all_pulled;
  from = tb_cycle;
  do begin
    all_pulled = 1'b1;
    foreach (lines[index])
    all_pulled = all_pulled && cores[owners[index]].wbuf.exists(lines[index]) &&
        cores[owners[index]].wbuf[lines[index]].pulled;
    if (!all_pulled) tick(1);
  end while (!all_pulled && tb_cycle - from < 2000);
  expect_true(all_pulled, $sformatf("round %0d: the %0d held write-backs were pulled", round,
                                    lines.size()));
endtask

// A pulled write-back's beats have left its core
function automatic bit queue_line_sent(int unsigned core, line_addr_t line);
  if (!cores[core].wbuf.exists(line)) return 1'b1;
  return cores[core].wbuf[line].pulled && !cores[core].beats_queued(cores[core].wbuf[line].pull_id);
endfunction

// Hold domain 1's data-in lines while the other domains' go on. Domain 1's own hits stop
// first, so that no hit write-back stands in a core's queue ahead of a held line.
task automatic queue_hold_own();
  longint unsigned from;
  bit busy;
  queue_hits_paused = 1'b1;
  from = tb_cycle;
  do begin
    busy = 1'b0;
    foreach (queue_cores[rank]) busy = busy || cores[queue_cores[rank]].wbuf.size() > 0;
    if (busy) tick(1);
  end while (busy && tb_cycle - from < 2000);
  foreach (queue_cores[rank]) mesh.din_hold_core[queue_cores[rank]] = 1'b1;
endtask

// Hold the other domains' lines too, some cycles before domain 1's go, so that their
// write-back passes have issued by then and leave the cycles of that kind to domain 1
function automatic void queue_hold_others();
  foreach (cores[core]) if (core % QueueDomains != 0) mesh.din_hold_core[core] = 1'b1;
endfunction

// Release domain 1's held lines with the round robin at core 0, one line of each core in turn
// and each core's lines in the order in which they were pulled
function automatic void queue_release_din();
  foreach (queue_cores[rank]) mesh.din_hold_core.delete(queue_cores[rank]);
  if (!mesh.din_first_sent) mesh.din_core = -1;
  mesh.rr_din = 0;
endfunction

// Let the other domains' lines go once the given write-back's beats have left its core
task automatic queue_release_others(int unsigned core, line_addr_t line);
  longint unsigned from;
  from = tb_cycle;
  while (!queue_line_sent(core, line) && tb_cycle - from < 2000) tick(1);
  mesh.din_hold_core.delete();
  queue_hits_paused = 1'b0;
endtask

// Cycles between two cycles in which no home pass was issued
function automatic int unsigned queue_empty_slots(longint unsigned from, longint unsigned to);
  int unsigned taken;
  taken = 0;
  foreach (protocol_passes[index])
  if (protocol_passes[index].cycle > from && protocol_passes[index].cycle < to) taken++;
  return to > from + 1 ? int'(to - from - 1) - taken : 0;
endfunction

// Every pusher line reads back its latest value
task automatic queue_pushers_check(int unsigned round, int unsigned count);
  core_done_t done;
  line_addr_t line;
  for (int unsigned pusher = 0; pusher < count; pusher++) begin
    line = queue_pusher(pusher, round);
    do_request(queue_core(1), ReqRdShared, line, done);
    expect_true(!done.error && cores[queue_core(1)].cache.exists(line) &&
                cores[queue_core(1)].cache[line].version == model.latest_of(line), $sformatf(
                "round %0d: pusher %s reads its latest value %0d", round, addr_str(line),
                model.latest_of(line)));
    void'(cores[queue_core(1)].drop(line));
  end
endtask

// Follow one line in one set, a sample a cycle, until its way holds something else
task automatic queue_watch(int unsigned set, line_addr_t addr, int unsigned version);
  int way;
  bd_data_code_t code;
  line_t value;

  value = line_value(addr, version);
  queue_watch_way = -1;
  queue_watch_placed = 0;
  queue_watch_landed = 0;
  queue_watch_left = 0;
  while (queue_watch_on && queue_watch_left == 0) begin
    tick(1);
    bd_find_llc_way(set, addr, way);
    if (queue_watch_way < 0) begin
      if (way >= 0) begin
        queue_watch_way = way;
        queue_watch_placed = tb_cycle;
      end
    end else if (way != queue_watch_way) begin
      queue_watch_left = tb_cycle;
    end
    if (queue_watch_way >= 0 && queue_watch_left == 0 && queue_watch_landed == 0) begin
      bd_read_data_word(set, queue_watch_way, 0, code);
      if (code[WordWidth-1:0] == value[WordWidth-1:0]) queue_watch_landed = tb_cycle;
    end
  end
endtask

task automatic queue_watch_start(int unsigned set, line_addr_t addr, int unsigned version);
  queue_watch_on = 1'b1;
  queue_watch_way = -1;
  queue_watch_left = 0;
  fork
    queue_watch(set, addr, version);
  join_none
endtask

// Measure how long a miss takes to its fill pass, and a write-back to its pass
task automatic queue_calibrate(int unsigned tag, output longint unsigned fill_delay,
                               output longint unsigned wb_delay);
  core_done_t done;
  line_addr_t line;
  longint unsigned sent;
  longint unsigned issue;
  int uid;
  int unsigned txn;

  longint unsigned fills[$];
  longint unsigned writebacks[$];

  for (int unsigned tries = 0; tries < 8; tries++) begin
    line = tb_addr(1, 1, 15, tag + tries);
    tick(tries + 1);
    sent = tb_cycle;
    request(queue_core(0), ReqRdUnique, line, uid);
    txn = protocol_txn(queue_core(0), uid);
    wait_done(queue_core(0), uid, done);
    issue = 0;
    for (int unsigned wait_cycles = 0; wait_cycles < 3000 && issue == 0; wait_cycles++) begin
      tick(1);
      issue = protocol_pass_at(queue_core(0), txn, PopFill, sent);
    end
    expect_true(issue != 0, "calibration fill seen");
    if (issue != 0) fills.push_back(issue - sent);

    tick(tries + 1);
    sent = tb_cycle;
    request(queue_core(0), ReqWriteback, line, uid);
    txn = protocol_txn(queue_core(0), uid);
    wait_done(queue_core(0), uid, done);
    tick(8);
    issue = protocol_pass_at(queue_core(0), txn, PopNone, sent);
    expect_true(issue != 0, "calibration write-back pass seen");
    if (issue != 0) writebacks.push_back(issue - sent);
    protocol_passes.delete();
  end
  fills.sort();
  writebacks.sort();
  fill_delay = fills.size() > 0 ? fills[fills.size()/2] : 0;
  wb_delay = writebacks.size() > 0 ? writebacks[writebacks.size()/2] : 0;
  tb_info($sformatf("beside the other domains' hits: fill pass %0d cycles after the miss, write-back pass %0d after its request (medians of %0d)",
                    fill_delay, wb_delay, fills.size()));
endtask
// A write-back's data still queued for way 0 of the source block when the window's move read
// of that way comes. Write-backs of logical chunk 1 over dirty victims go just ahead of it, so
// that the close and row-read slots, which leave the data port free, drain their entries
// first.
task automatic test_window_takes_queued_write();
  core_done_t done;
  line_addr_t lines[4];
  line_addr_t in_way[4];
  line_addr_t target;
  int uids[$];
  int unsigned owners[$];
  int unsigned pusher_txns[$];
  int unsigned touch_cores[3];
  int unsigned src;
  int unsigned set;
  int unsigned covered;
  int unsigned late_writes;
  int unsigned ticket;
  int unsigned target_txn;
  int unsigned target_version;
  apb_result_t result;
  longint unsigned fill_delay;
  longint unsigned wb_delay;
  longint unsigned to_close;
  longint unsigned start;
  longint unsigned ctrl_at;
  longint unsigned ctrl_sent;
  longint unsigned wb_issue;
  longint unsigned target_delays[$];
  longint unsigned target_delay;
  longint unsigned ctrl_phase;
  longint unsigned release_at;
  longint unsigned released_at;
  line_addr_t held_lines[$];
  bit error;
  bit unused;

  watchdog_limit = 900000;
  queue_partition();
  hold_watch_start();
  protocol_watch_start();
  queue_traffic_start(1500, 1'b0);
  queue_calibrate(200, fill_delay, wb_delay);

  // Cycles from the write of CMD_CTRL to the rise of the closed flag, from one window
  reg_write(RegCmdSrc, cmd_block_value(0, 0, 0), unused);
  reg_write(RegCmdDst, cmd_block_value(1, 0, 0), unused);
  ctrl_sent = tb_cycle;
  reg_write(RegCmdCtrl, cmd_ctrl_value(CmdMigrate, 1'b0, 1'b0, 1, 0, 0), error);
  expect_true(!error, "calibration MIGRATE pushed");
  protocol_migrate_done(1'b0, "window_takes_queued_write_calibration");
  to_close = mesh.llc_closed_from - ctrl_sent;
  ctrl_phase = ctrl_sent % 8;
  tb_info($sformatf("the blocks close %0d cycles after CMD_CTRL is written", to_close));
  queue_traffic_stop();
  src = 1;
  for (int unsigned index = 0; index < 3; index++) touch_cores[index] = queue_core(index + 1);

  covered = 0;
  late_writes = 0;
  for (int unsigned round = 0; round < 16; round++) begin
    int shift;
    int way;
    line_addr_t stored;
    int unsigned stored_version;
    bit raced;

    shift = 2 + int'(round % 4);
    target = tb_addr(1, 0, 0, 20 * round + 40);
    for (int unsigned tag = 0; tag < 4; tag++) lines[tag] = tb_addr(1, 0, 0, 20 * round + 41 + tag);
    set = bd_llc_set(src, target);

    // The target held modified and out of the LLC, four dirty lines in the source set, way 0
    // least recently used
    do_request(queue_core(0), ReqRdUnique, target, done);
    queue_dirty_set(set, lines, in_way);
    bd_find_llc_way(set, target, way);
    expect_true(way < 0, $sformatf("round %0d: the target is not in the LLC", round));
    queue_touch(in_way, touch_cores, ReqRdShared);
    queue_pushers_ready(round, QueuePushers);
    target_version = model.latest_of(target);
    reg_write(RegCmdSrc, cmd_block_value(src, 0, 0), unused);
    reg_write(RegCmdDst, cmd_block_value(1 - src, 0, 0), unused);
    queue_traffic_start(300, 1'b1);

    // Hold domain 1's lines on the data-in link while the pushers' write-backs and then the
    // target's are pulled one by one. Released together, they pass about two cycles apart with
    // the target last.
    protocol_passes.delete();
    queue_watch_start(set, target, target_version);
    queue_hold_own();
    start = tb_cycle;
    uids.delete();
    owners.delete();
    pusher_txns.delete();
    held_lines.delete();
    for (int unsigned pusher = 0; pusher < QueuePushers; pusher++) begin
      int unsigned txn;
      queue_send_held(round, queue_core(pusher), queue_pusher(pusher, round), uids, owners,
                      held_lines, txn);
      pusher_txns.push_back(txn);
    end
    queue_send_held(round, queue_core(0), target, uids, owners, held_lines, target_txn);

    // The close falls in a migration slot, so CMD_CTRL goes in the cycle of the frame in which
    // the calibration wrote it, and the blocks then close to_close cycles later. The link is
    // released so that the target's pass comes shift cycles ahead of the close, with the delay
    // of that pass after the release taken from the earlier rounds once there are any.
    target_delay = QueueReleaseGuess;
    if (target_delays.size() > 0) begin
      target_delays.sort();
      target_delay = target_delays[target_delays.size()/2];
    end
    ctrl_at = tb_cycle + QueueOthersLead + target_delay;
    ctrl_at += (ctrl_phase + 8 - ctrl_at % 8) % 8;
    release_at = longint'(ctrl_at + to_close) - shift - longint'(target_delay);
    ticket = 0;
    released_at = 0;
    while (ticket == 0 || released_at == 0) begin
      // Hold the other domains only until their release. The target's beats can leave before
      // CMD_CTRL is written, and a hold set after that would never be lifted.
      if (released_at == 0 && tb_cycle + QueueOthersLead >= release_at) queue_hold_others();
      if (ticket == 0 && tb_cycle >= ctrl_at) begin
        ctrl_sent = tb_cycle;
        apb.push(1'b1, RegCmdCtrl, cmd_ctrl_value(CmdMigrate, 1'b0, 1'b0, 1, 0, 0));
        ticket = apb.next_ticket;
      end
      if (released_at == 0 && tb_cycle >= release_at) begin
        queue_release_din();
        released_at = tb_cycle;
        fork
          queue_release_others(queue_core(0), target);
        join_none
      end
      if (ticket == 0 || released_at == 0) tick(1);
    end
    while (!apb.finished(ticket)) tick(1);
    result = apb.take(ticket);
    expect_true(!result.slverr, $sformatf("round %0d: MIGRATE pushed", round));

    // Keep sampling the source way until the window ends: the target's data must not land
    // there once the move read has taken it
    mig_wait_window(1'b0, "window_takes_queued_write");
    while (mesh.llc_closed_prev) begin
      tick(1);
      if (queue_watch_left != 0 && queue_watch_way >= 0 && queue_watch_landed == 0) begin
        bd_data_code_t code;
        line_t value;
        value = line_value(target, target_version);
        bd_read_data_word(set, queue_watch_way, 0, code);
        if (code[WordWidth-1:0] == value[WordWidth-1:0]) begin
          late_writes++;
          tb_error($sformatf("round %0d: the target's queued write landed on source way %0d after the move read",
                             round, queue_watch_way));
          queue_watch_landed = tb_cycle;
        end
      end
    end
    queue_watch_on = 1'b0;
    protocol_migrate_done(1'b0, "window_takes_queued_write");
    mig_wait_all(owners, uids);
    queue_traffic_stop();
    wb_issue = protocol_pass_at(queue_core(0), target_txn, PopNone, start);
    if (wb_issue != 0) target_delays.push_back(wb_issue - released_at);
    raced = queue_watch_way == 0 && queue_watch_placed != 0 && queue_watch_left != 0 &&
        queue_watch_landed == 0 && wb_issue != 0 && wb_issue < mesh.llc_closed_from;
    tb_info($sformatf(
            "round %0d: target's write-back pass %0d cycles after the release and %0d before the blocks closed, placed in way %0d at %0d, move read at %0d, data in the RAM before it: %s",
            round, longint'(wb_issue) - longint'(released_at),
            longint'(mesh.llc_closed_from) - longint'(wb_issue), queue_watch_way,
            queue_watch_placed, queue_watch_left,
            queue_watch_landed != 0 ? $sformatf("at %0d", queue_watch_landed) : "no"));
    foreach (pusher_txns[index]) begin
      longint unsigned pusher_issue;
      pusher_issue = protocol_pass_at(queue_core(index), pusher_txns[index], PopNone, start);
      tb_info($sformatf("round %0d: pusher %0d pass %0d cycles before the target's pass",
                        round, index, longint'(wb_issue) - longint'(pusher_issue)));
    end
    if (queue_watch_left != 0)
      tb_info($sformatf("round %0d: %0d cycles without a home pass between the target's pass and the move read",
                        round, queue_empty_slots(wb_issue, queue_watch_left)));
    if (raced) covered++;

    // A target placed before the close moved with the window, and every line reads back its
    // latest value
    if (queue_watch_placed != 0) begin
      bd_find_llc_way(bd_llc_set(1 - src, target), target, way);
      expect_true(way >= 0, $sformatf("round %0d: the target moved to the destination block",
                                      round));
    end
    for (int unsigned way_index = 0; way_index < TbCfg.ColumnWays; way_index++) begin
      line_addr_t line;
      line = way_index == 0 ? target : in_way[way_index];
      do_request(queue_core(1), ReqRdShared, line, done);
      expect_true(!done.error && cores[queue_core(1)].cache.exists(line) &&
                  cores[queue_core(1)].cache[line].version == model.latest_of(line), $sformatf(
                  "round %0d: %s reads its latest value %0d", round, addr_str(line),
                  model.latest_of(line)));
      void'(cores[queue_core(1)].drop(line));
    end

    // The victim of a target placed in the source set went to memory with its latest value
    if (queue_watch_placed != 0) begin
      void'(line_decode(memory.read_line(in_way[0]), stored, stored_version));
      expect_true(stored == in_way[0] && stored_version == model.latest_of(in_way[0]),
                  $sformatf("round %0d: memory holds version %0d of the write-back's victim, the latest is %0d",
                            round, stored_version, model.latest_of(in_way[0])));
    end
    queue_pushers_check(round, QueuePushers);
    src = 1 - src;
  end
  protocol_watch_on = 1'b0;
  tb_info($sformatf("%0d rounds in which the move read of way 0 found the target's write still queued",
                    covered));
  $display("MEASURE window_takes_queued_write_rounds %0d 1", covered);
  $display("MEASURE window_takes_queued_write_late_writes %0d 0", late_writes);
  expect_true(covered >= 1, $sformatf(
              "%0d rounds in which the window read a way whose write-back data was still queued",
              covered));
  hold_watch_check();
  report_hit_latency();
endtask

// A write-back that allocates over a dirty victim queues its data, and a later write-back of
// the same set picks that way again. The ways beside it are written back in between, one
// pass every other cycle, because the way that a pass has just taken is the most recently
// used of its column and a victim pick offers it again only after the other three. Write-backs
// of logical chunk 1 over dirty victims go just ahead of the first one, so that the slots
// that leave the data port free drain their entries first.
task automatic test_allocation_busy_way();
  core_done_t done;
  line_addr_t lines[4];
  line_addr_t in_way[4];
  line_addr_t first;
  line_addr_t second;
  line_addr_t wb_lines[5];
  int unsigned senders[5];
  int uids[$];
  int unsigned owners[$];
  int unsigned touch_cores[3];
  longint unsigned issues[5];
  int unsigned wb_txns[5];
  longint unsigned fill_delay;
  longint unsigned wb_delay;
  longint unsigned start;
  int unsigned covered_close;
  int unsigned covered_later;
  int unsigned ordered;
  int unsigned set;
  line_addr_t held_lines[$];

  watchdog_limit = 600000;
  queue_partition();
  hold_watch_start();
  protocol_watch_start();
  queue_traffic_start(1500, 1'b0);
  queue_calibrate(200, fill_delay, wb_delay);
  queue_traffic_stop();
  touch_cores[0] = queue_core(1);
  touch_cores[1] = queue_core(0);
  touch_cores[2] = queue_core(1);

  covered_close = 0;
  covered_later = 0;
  ordered = 0;
  for (int unsigned round = 0; round < 16; round++) begin
    int unsigned gap;
    int unsigned offset;
    int way;
    line_addr_t stored;
    int unsigned stored_version;
    int unsigned first_version;
    bit took_way;
    bit in_order;
    bit raced;

    // Even rounds send the second write-back right behind the third touch, odd rounds later
    gap = round % 2 == 0 ? 0 : 6 + round % 4;
    offset = round;
    first = tb_addr(1, 0, offset, 1);
    second = tb_addr(1, 0, offset, 2);
    for (int unsigned tag = 0; tag < 4; tag++) lines[tag] = tb_addr(1, 0, offset, tag + 3);
    set = bd_llc_set(0, first);

    // Both write-back lines held modified and out of the LLC, four dirty lines in the set,
    // way 0 least recently used and the lines of ways 1 to 3 held modified
    do_request(queue_core(0), ReqRdUnique, first, done);
    do_request(queue_core(0), ReqRdUnique, second, done);
    queue_dirty_set(set, lines, in_way);
    bd_find_llc_way(set, first, way);
    expect_true(way < 0, $sformatf("round %0d: the first write-back line is not in the LLC", round));
    bd_find_llc_way(set, second, way);
    expect_true(way < 0, $sformatf("round %0d: the second write-back line is not in the LLC", round));
    queue_touch(in_way, touch_cores, ReqRdUnique);
    queue_pushers_ready(round, QueueBusyPushers);
    first_version = model.latest_of(first);

    // The write-backs in pass order: first, the three touched lines, second
    wb_lines[0] = first;
    senders[0] = queue_core(0);
    for (int unsigned index = 1; index < 4; index++) begin
      wb_lines[index] = in_way[index];
      senders[index] = touch_cores[index-1];
    end
    wb_lines[4] = second;
    senders[4] = queue_core(0);

    queue_traffic_start(300, 1'b1);

    // Hold domain 1's lines on the data-in link while the pushers' write-backs and then the
    // five others are pulled one by one, so that their passes follow each other in that order
    protocol_passes.delete();
    queue_watch_start(set, first, first_version);
    queue_hold_own();
    start = tb_cycle;
    uids.delete();
    owners.delete();
    held_lines.delete();
    for (int unsigned pusher = 0; pusher < QueueBusyPushers; pusher++) begin
      int unsigned txn;
      queue_send_held(round, queue_core(pusher), queue_pusher(pusher, round), uids, owners,
                      held_lines, txn);
    end
    for (int unsigned index = 0; index < 5; index++)
    queue_send_held(round, senders[index], wb_lines[index], uids, owners, held_lines,
                    wb_txns[index]);
    queue_hold_others();
    tick(QueueOthersLead);
    queue_release_din();

    // Hold the second write-back's line for the gap once the third touch has gone, and let the
    // other domains' write-backs take the link meanwhile, so that the data port stays busy
    if (gap != 0) begin
      longint unsigned from;
      from = tb_cycle;
      while (!queue_line_sent(senders[3], wb_lines[3]) && tb_cycle - from < 2000) tick(1);
      mesh.din_hold_core.delete();
      foreach (queue_cores[rank]) mesh.din_hold_core[queue_cores[rank]] = 1'b1;
      tick(gap);
      queue_hold_others();
      queue_release_din();
    end
    queue_release_others(senders[4], second);
    mig_wait_all(owners, uids);
    tick(8);
    queue_watch_on = 1'b0;
    queue_traffic_stop();
    for (int unsigned index = 0; index < 5; index++)
    issues[index] = protocol_pass_at(senders[index], wb_txns[index], PopNone, start);

    // The second write-back took the first one's way while its data was still queued
    bd_find_llc_way(set, second, way);
    took_way = queue_watch_way >= 0 && way == queue_watch_way && queue_watch_left != 0;
    raced = took_way && queue_watch_landed == 0;
    tb_info($sformatf(
            "round %0d: passes at %0d %0d %0d %0d %0d, first in way %0d, second in way %0d, first's data in the RAM before the second pass: %s",
            round, issues[0] - start, issues[1] - start, issues[2] - start, issues[3] - start,
            issues[4] - start, queue_watch_way, way,
            queue_watch_landed != 0 ? $sformatf("at %0d", queue_watch_landed) : "no"));
    in_order = issues[0] != 0;
    for (int unsigned index = 1; index < 5; index++)
    in_order = in_order && issues[index] > issues[index-1];
    if (in_order) ordered++;
    if (in_order)
      expect_true(took_way, $sformatf(
                  "round %0d: the second write-back, after the three touches, picked the first one's way",
                  round));
    if (raced && gap == 0) covered_close++;
    if (raced && gap != 0) covered_later++;

    // Memory holds the first line's value and that of its victim, and the set reads back
    if (took_way) begin
      void'(line_decode(memory.read_line(first), stored, stored_version));
      expect_true(stored == first && stored_version == first_version, $sformatf(
                  "round %0d: memory holds version %0d of the first write-back's line, expected %0d",
                  round, stored_version, first_version));
    end
    void'(line_decode(memory.read_line(in_way[0]), stored, stored_version));
    expect_true(stored == in_way[0] && stored_version == model.latest_of(in_way[0]), $sformatf(
                "round %0d: memory holds version %0d of the first victim, the latest is %0d",
                round, stored_version, model.latest_of(in_way[0])));
    for (int unsigned index = 0; index < 5; index++) begin
      line_addr_t line;
      line = index == 0 ? in_way[0] : wb_lines[index];
      do_request(queue_core(1), ReqRdShared, line, done);
      expect_true(!done.error && cores[queue_core(1)].cache.exists(line) &&
                  cores[queue_core(1)].cache[line].version == model.latest_of(line), $sformatf(
                  "round %0d: %s reads its latest value %0d", round, addr_str(line),
                  model.latest_of(line)));
      void'(cores[queue_core(1)].drop(line));
    end
    do_request(queue_core(1), ReqRdShared, first, done);
    expect_true(!done.error && cores[queue_core(1)].cache.exists(first) &&
                cores[queue_core(1)].cache[first].version == first_version, $sformatf(
                "round %0d: the first write-back's line reads version %0d", round, first_version));
    void'(cores[queue_core(1)].drop(first));
    queue_pushers_check(round, QueueBusyPushers);
  end
  protocol_watch_on = 1'b0;
  tb_info($sformatf("%0d rounds with the passes in order; rounds with the first write's data still queued at the second pick: %0d close behind, %0d later",
                    ordered, covered_close, covered_later));
  $display("MEASURE allocation_busy_way_ordered_rounds %0d -", ordered);
  $display("MEASURE allocation_busy_way_close_rounds %0d 1", covered_close);
  $display("MEASURE allocation_busy_way_later_rounds %0d 1", covered_later);
  expect_true(covered_close >= 1, $sformatf(
              "%0d rounds in which the second write-back, right behind the touches, took a way whose write was queued",
              covered_close));
  expect_true(covered_later >= 1, $sformatf(
              "%0d rounds in which the second write-back, sent later, took a way whose write was queued",
              covered_later));
  hold_watch_check();
  report_hit_latency();
endtask

task automatic run_queue_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "window_takes_queued_write": test_window_takes_queued_write();
    "allocation_busy_way": test_allocation_busy_way();
    default: found = 1'b0;
  endcase
endtask
