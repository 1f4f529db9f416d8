// First passes after a back-invalidation entry of their line

// Ports of one watched request and its line, sampled once a cycle
int unsigned recheck_core;
int unsigned recheck_txn;
line_addr_t recheck_line;
longint unsigned recheck_sent;
longint unsigned recheck_credit;
longint unsigned recheck_passes[$];
longint unsigned recheck_pull;
longint unsigned recheck_grant;
longint unsigned recheck_done;
longint unsigned recheck_binvs[$];
int unsigned recheck_binv_cores[$];
home_id_t recheck_binv_homes[$];
longint unsigned recheck_answers[$];
rsp_op_e recheck_answer_ops[$];
int unsigned recheck_conflicts;

function automatic void recheck_watch(int unsigned core, int unsigned txn, line_addr_t line);
  recheck_core = core;
  recheck_txn = txn;
  recheck_line = line;
  recheck_sent = 0;
  recheck_credit = 0;
  recheck_passes.delete();
  recheck_pull  = 0;
  recheck_grant = 0;
  recheck_done  = 0;
  recheck_binvs.delete();
  recheck_binv_cores.delete();
  recheck_binv_homes.delete();
  recheck_answers.delete();
  recheck_answer_ops.delete();
endfunction

function automatic bit recheck_match(core_id_t core, txn_id_t txn);
  return int'(core) == recheck_core && int'(txn) == recheck_txn;
endfunction

// A grant of the watched request may not pass an unanswered BACK_INV of its line
function automatic void recheck_grant_seen();
  recheck_grant = tb_cycle;
  foreach (recheck_binvs[index]) begin
    if (recheck_answers[index] != 0) continue;
    recheck_conflicts++;
    tb_error($sformatf(
             "recheck: grant of %s to core %0d in cycle %0d while core %0d has not answered the BACK_INV of cycle %0d",
             addr_str(
                 recheck_line
             ),
             recheck_core,
             tb_cycle,
             recheck_binv_cores[index],
             recheck_binvs[index]
             ));
  end
endfunction

// A write-back whose line got an entry before its pass completes only after the entry's answers
function automatic void recheck_done_seen(cmp_op_e op);
  recheck_done = tb_cycle;
  foreach (recheck_binvs[index]) begin
    if (recheck_answers[index] != 0) continue;
    if (recheck_passes.size() > 0 && recheck_passes[0] < recheck_binvs[index]) continue;
    recheck_conflicts++;
    tb_error($sformatf(
             "recheck: %s of %s to core %0d in cycle %0d while core %0d has not answered the BACK_INV of cycle %0d",
             recheck_pick(
                 op == CmpWbDone, "WB_DONE", "ERROR"
             ),
             addr_str(
                 recheck_line
             ),
             recheck_core,
             tb_cycle,
             recheck_binv_cores[index],
             recheck_binvs[index]
             ));
  end
endfunction

function automatic void recheck_sample();
  if (req_valid_i && recheck_sent == 0 && recheck_match(req_flit_i.core, req_flit_i.txn))
    recheck_sent = tb_cycle;
  else if (req_credit_o && recheck_sent != 0 && recheck_credit == 0) recheck_credit = tb_cycle;

  // Passes, as the observation port shows them a cycle late
  if (obs_o.issue_valid && recheck_match(
          obs_o.issue_core, obs_o.issue_txn
      ) && obs_o.issue_kind != PopBinvData && obs_o.issue_kind != PopFlushData)
    recheck_passes.push_back(tb_cycle - 1);

  // Grants and completions
  if (recheck_grant == 0 && dout_valid_o && dout_flit_o.beat == 1'b0 && recheck_match(
          dout_flit_o.core, dout_flit_o.txn
      ))
    recheck_grant_seen();
  if (cmp_valid_o && recheck_match(cmp_flit_o.core, cmp_flit_o.txn)) begin
    case (cmp_flit_o.op)
      CmpGrant:  if (recheck_grant == 0) recheck_grant_seen();
      CmpWbPull: recheck_pull = tb_cycle;
      default:   recheck_done_seen(cmp_flit_o.op);
    endcase
  end

  // BACK_INV snoops of the line and their answers
  if (snp_valid_o && snp_flit_o.op == SnpBackInv && snp_flit_o.addr == recheck_line) begin
    recheck_binvs.push_back(tb_cycle);
    recheck_binv_cores.push_back(int'(snp_flit_o.core));
    recheck_binv_homes.push_back(snp_flit_o.home_id);
    recheck_answers.push_back(0);
    recheck_answer_ops.push_back(RspNoCopy);
  end
  if (rsp_valid_i && rsp_flit_i.op != RspCompAck) begin
    foreach (recheck_binvs[index]) begin
      if (recheck_answers[index] != 0 || int'(rsp_flit_i.core) != recheck_binv_cores[index] ||
          rsp_flit_i.home_id != recheck_binv_homes[index])
        continue;
      recheck_answers[index] = tb_cycle;
      recheck_answer_ops[index] = rsp_flit_i.op;
      break;
    end
  end
endfunction

task automatic recheck_tick(int unsigned cycles);
  repeat (cycles) begin
    tick(1);
    recheck_sample();
  end
endtask

// Tick until a BACK_INV of the watched line has been sent
task automatic recheck_wait_binv(int unsigned limit, string what);
  longint unsigned start;
  start = tb_cycle;
  while (recheck_binvs.size() == 0) begin
    recheck_tick(1);
    if (tb_cycle - start > limit)
      fail_now(
          $sformatf(
          "scenario: %s: no BACK_INV of %s within %0d cycles", what, addr_str(recheck_line), limit
          ));
  end
endtask

task automatic recheck_wait_window_end(string what);
  longint unsigned start;
  start = tb_cycle;
  while (!mesh.sf_closed_prev) begin
    recheck_tick(1);
    if (tb_cycle - start > 20000)
      fail_now($sformatf("scenario: %s: filter window never opened", what));
  end
  while (mesh.sf_closed_prev) recheck_tick(1);
endtask

// Tick until every BACK_INV of the watched line has its answer
task automatic recheck_wait_answers(string what);
  longint unsigned start;
  bit open;
  start = tb_cycle;
  do begin
    open = 1'b0;
    foreach (recheck_answers[index]) if (recheck_answers[index] == 0) open = 1'b1;
    if (open) recheck_tick(1);
    if (tb_cycle - start > 5000)
      fail_now($sformatf(
               "%s: a BACK_INV of %s not answered within 5000 cycles", what, addr_str(recheck_line)
               ));
  end while (open);
endtask

task automatic recheck_wait_done(int unsigned core, int uid, output core_done_t done);
  longint unsigned start;
  start = tb_cycle;
  while (!cores[core].done_log.exists(
      uid
  )) begin
    recheck_tick(1);
    if (tb_cycle - start > request_limit)
      fail_now($sformatf(
               "core %0d request %0d not completed within %0d cycles", core, uid, request_limit));
  end
  done = cores[core].done_log[uid];
endtask

// Choose between two messages. A conditional of two string literals is padded to the longer
// one's width by Verilator, so each literal is passed as a string.
function automatic string recheck_pick(bit condition, string yes, string no);
  return condition ? yes : no;
endfunction

function automatic string recheck_list(longint unsigned cycles[$]);
  string text;
  text = "";
  foreach (cycles[index]) text = {text, $sformatf(" %0d", cycles[index])};
  return cycles.size() == 0 ? " none" : text;
endfunction

function automatic string recheck_binv_text();
  string text;
  text = "";
  foreach (recheck_binvs[index])
  text = {
    text,
    $sformatf(
        " %0d to core %0d (answer %0d, %s)",
        recheck_binvs[index],
        recheck_binv_cores[index],
        recheck_answers[index],
        recheck_answer_ops[index].name()
    )
  };
  return recheck_binvs.size() == 0 ? " none" : text;
endfunction

// Read a line from another core and compare it with the newest version written
task automatic recheck_read_back(int unsigned core, line_addr_t line, string what);
  core_done_t  done;
  int unsigned latest;
  latest = model.latest_of(line);
  do_request(core, ReqRdShared, line, done);
  expect_true(!done.error && done.with_data, $sformatf("%s: %s reads back", what, addr_str(line)));
  if (!done.error && cores[core].cache.exists(line))
    expect_true(cores[core].cache[line].version == latest, $sformatf(
                "recheck: %s: %s reads back version %0d, the newest written is %0d",
                what,
                addr_str(
                    line
                ),
                cores[core].cache[line].version,
                latest
                ));
endtask

// Core 0 sends RD_SHARED, RD_UNIQUE or UPGRADE of X while the block holds no data-out credit,
// so its first pass cannot issue. A filter MIGRATE of column 0 into the full column 1
// displaces X's entry, whose BACK_INV the other holder keeps unanswered. The credits come back
// after the commit, or inside the window when early is set. With in_window set, the request
// is sent after the close, before the push of the line's offset.
task automatic recheck_read_round(req_op_e op, int unsigned offset, bit in_window, bit early);
  line_addr_t line;
  line_addr_t other;
  core_done_t done;
  int unsigned holder;
  int unsigned requester;
  int unsigned reader;
  longint unsigned commit;
  longint unsigned released;
  int uid;
  bit error;
  string what;

  requester = 0;
  holder = op == ReqUpgrade ? 2 : 1;
  reader = 3;
  line = tb_addr(1, 0, offset, 2);
  other = tb_addr(1, 0, (offset + 3) % TbCfg.BlockSets, 40);
  what = $sformatf(
      "%s at offset %0d, %s, credits back %s",
      req_str(
          op
      ),
      offset,
      recheck_pick(
          in_window, "sent in the window", "sent before the window"
      ),
      recheck_pick(
          early, "in the window", "after the commit"
      )
  );
  tb_info($sformatf("round: %s", what));

  // The block holds at most two data-out credits
  mesh.out_keep[LinkDout] = mesh.out_limit[LinkDout] - 2;
  protocol_full_destination(offset);

  // Holders of X in filter column 0
  case (op)
    ReqRdShared: begin
      do_request(holder, ReqRdShared, line, done);
      expect_true(done.state == MesiE, $sformatf("%s: core %0d holds X in E", what, holder));
    end
    ReqRdUnique: begin
      do_request(holder, ReqRdUnique, line, done);
      expect_true(cores[holder].state_of(line) == MesiM, $sformatf(
                  "%s: core %0d holds X in M", what, holder));
    end
    default: begin
      do_request(holder, ReqRdShared, line, done);
      do_request(requester, ReqRdShared, line, done);
      expect_true(cores[holder].state_of(line) == MesiS && cores[requester].state_of(line) == MesiS,
                  $sformatf("%s: cores %0d and %0d hold X in S", what, requester, holder));
    end
  endcase

  // Use up the block's two credits and return none
  mesh.out_keep[LinkDout] = mesh.out_limit[LinkDout];
  do_request(reader, ReqRdShared, other, done);
  wait_idle(2000);
  expect_true(mesh.out_held[LinkDout] == 0, $sformatf(
              "%s: the block holds no data-out credit (%0d)", what, mesh.out_held[LinkDout]));
  cores[holder].hold_back_inv = 1'b1;

  // Request and filter MIGRATE in either order
  if (in_window) begin
    push_command(CmdMigrate, 1'b1, 1, 0, 0, 0, 0, 1, error);
    expect_true(!error, "filter MIGRATE pushed");
    mig_wait_window(1'b1, what);
  end
  request(requester, op, line, uid);
  recheck_watch(requester, protocol_txn(requester, uid), line);
  while (recheck_credit == 0) begin
    recheck_tick(1);
    if (recheck_sent != 0 && tb_cycle - recheck_sent > 2000)
      fail_now($sformatf("scenario: %s: no request credit back for core 0's request", what));
  end
  if (!in_window) begin
    recheck_tick(40);
    push_command(CmdMigrate, 1'b1, 1, 0, 0, 0, 0, 1, error);
    expect_true(!error, "filter MIGRATE pushed");
  end

  // The entry's BACK_INV, then the commit
  recheck_wait_binv(4000, what);
  if (early) recheck_tick(4);
  else recheck_wait_window_end(what);
  commit = mig_commit_slot(1'b1);
  released = tb_cycle;
  mesh.out_keep[LinkDout] = mesh.out_limit[LinkDout] - 2;

  // Keep the BACK_INV unanswered, then answer it
  recheck_tick(300);
  tb_info($sformatf(
          "%s: core %0d %s after 300 cycles with the BACK_INV held",
          what,
          requester,
          recheck_pick(
              cores[requester].done_log.exists(uid), "granted", "still waits"
          )
          ));
  cores[holder].hold_back_inv = 1'b0;
  cores[holder].release_held();
  recheck_wait_answers(what);
  recheck_wait_done(requester, uid, done);
  mig_expect_result(CmdOk, "filter MIGRATE");
  recheck_tick(20);

  tb_info($sformatf(
          "%s: request sent %0d, credit (check) %0d, filter window %0d to %0d, commit slot %0d, credits back %0d",
          what,
          recheck_sent,
          recheck_credit,
          mesh.sf_closed_from,
          mesh.sf_closed_from + MigSfHold,
          commit,
          released
          ));
  tb_info($sformatf(
          "%s: passes%s, grant %0d, BACK_INV%s",
          what,
          recheck_list(
              recheck_passes
          ),
          recheck_grant,
          recheck_binv_text()
          ));

  // Fail unless the check came before the entry and the first pass after it
  if (recheck_credit == 0 || recheck_binvs.size() == 0 || recheck_credit >= recheck_binvs[0])
    tb_error($sformatf("scenario: %s: the request's check was not made before the BACK_INV", what));
  if (recheck_passes.size() == 0 || recheck_passes[0] < released ||
      recheck_passes[0] < recheck_binvs[0])
    tb_error($sformatf("scenario: %s: no first pass after the entry and the credits' return", what
             ));
  if (!early && recheck_passes.size() > 0 && recheck_passes[0] <= commit)
    tb_error($sformatf(
             "scenario: %s: first pass in cycle %0d, not after the commit slot %0d",
             what,
             recheck_passes[0],
             commit
             ));
  if (early && recheck_passes.size() > 0 && recheck_passes[0] > commit)
    tb_error($sformatf(
             "scenario: %s: first pass in cycle %0d, not inside the window", what, recheck_passes[0]
             ));
  expect_true(!done.error, $sformatf("%s: core %0d's request granted", what, requester));

  // The grant carries the newest data, and so does a later read
  recheck_read_back(reader, line, what);
  wait_idle(5000);
endtask

task automatic test_recheck_read_across_commit();
  watchdog_limit = 600000;
  recheck_conflicts = 0;
  recheck_read_round(ReqRdShared, 15, 1'b0, 1'b0);
  recheck_read_round(ReqRdUnique, 15, 1'b1, 1'b0);
  recheck_read_round(ReqUpgrade, 5, 1'b0, 1'b0);
  recheck_read_round(ReqRdShared, 5, 1'b1, 1'b1);
  tb_info($sformatf("%0d grants passed an unanswered BACK_INV", recheck_conflicts));
endtask

// Core 1 holds X in M and writes it back. WB_PULL is sent and the pulled beats wait at the
// mesh stop while a FLUSH_DOMAIN, or a filter MIGRATE into a full column, pushes X's entry.
// Core 1 keeps the entry's BACK_INV unanswered for a while after the beats have gone.
task automatic recheck_writeback_round(bit flush, int unsigned delay);
  line_addr_t line;
  core_done_t done;
  int unsigned writer;
  int unsigned reader;
  int unsigned pulls;
  int unsigned written;
  longint unsigned released;
  longint unsigned commit;
  logic [31:0] result;
  int uid;
  bit error;
  string what;

  writer = 1;
  reader = 3;
  line = tb_addr(1, 0, 15, 2);
  what = $sformatf(
      "%s, beats %0d cycles after the BACK_INV",
      recheck_pick(
          flush, "FLUSH_DOMAIN", "filter MIGRATE"
      ),
      delay
  );
  tb_info($sformatf("round: %s", what));
  mesh.out_keep[LinkDout] = 0;
  if (flush) protocol_partition(2, 0, 2);
  else protocol_full_destination(15);

  // The writer holds X in M and has stored to it
  do_request(writer, ReqRdUnique, line, done);
  expect_true(cores[writer].state_of(line) == MesiM, $sformatf(
              "%s: core %0d holds X in M", what, writer));
  written = cores[writer].cache[line].version;
  wait_idle(2000);
  cores[writer].hold_back_inv = 1'b1;
  mesh.din_hold_core[writer]  = 1'b1;

  // A flush closes the domain first, so that it does not wait for the write-back's tracker
  if (flush) begin
    push_command(CmdFlushDomain, 1'b0, 1, 0, 0, 0, 0, 0, error);
    expect_true(!error, "FLUSH_DOMAIN pushed");
    tick(100);
  end
  pulls = cores[writer].pulls;
  request(writer, ReqWriteback, line, uid);
  recheck_watch(writer, protocol_txn(writer, uid), line);
  while (recheck_pull == 0) begin
    recheck_tick(1);
    if (recheck_sent != 0 && tb_cycle - recheck_sent > 2000)
      fail_now($sformatf("scenario: %s: WRITEBACK of %s never pulled", what, addr_str(line)));
  end
  if (!flush) begin
    recheck_tick(40);
    push_command(CmdMigrate, 1'b1, 1, 0, 0, 0, 0, 1, error);
    expect_true(!error, "filter MIGRATE pushed");
  end

  // Let the beats go once the entry has been made
  recheck_wait_binv(20000, what);
  recheck_tick(delay);
  released = tb_cycle;
  mesh.din_hold_core.delete(writer);
  recheck_tick(300);
  tb_info($sformatf(
          "%s: WRITEBACK %s after 300 cycles with the BACK_INV held",
          what,
          recheck_pick(
              cores[writer].done_log.exists(uid), "completed", "still waits"
          )
          ));
  cores[writer].hold_back_inv = 1'b0;
  cores[writer].release_held();
  recheck_wait_answers(what);
  recheck_wait_done(writer, uid, done);
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("%s: command status %0d", what, result[2:0]));
  commit = flush ? 0 : mig_commit_slot(1'b1);
  wait_idle(20000);

  tb_info($sformatf(
          "%s: WB_PULL %0d, BACK_INV%s, beats released %0d, passes%s, %s %0d%s",
          what,
          recheck_pull,
          recheck_binv_text(),
          released,
          recheck_list(
              recheck_passes
          ),
          recheck_pick(
              done.error, "ERROR", "WB_DONE"
          ),
          recheck_done,
          recheck_pick(
              flush, "", $sformatf(", commit slot %0d", commit)
          )
          ));

  // Fail unless the pull came before the entry and the write-back's pass after it
  if (recheck_binvs.size() == 0 || recheck_pull >= recheck_binvs[0])
    tb_error($sformatf("scenario: %s: WB_PULL not sent before the BACK_INV", what));
  if (recheck_passes.size() == 0 || recheck_passes[0] <= released)
    tb_error($sformatf("scenario: %s: no pass of the write-back after its beats were released", what
             ));
  if (!flush && delay > MigSfHold && recheck_passes.size() > 0 && recheck_passes[0] <= commit)
    tb_error($sformatf(
             "scenario: %s: first pass in cycle %0d, not after the commit slot %0d",
             what,
             recheck_passes[0],
             commit
             ));
  expect_true(cores[writer].pulls == pulls + 1, $sformatf("%s: write-back pulled once", what));

  // The written data reaches memory, and reads back (after a re-map for the flush)
  if (flush) begin
    line_addr_t  got_addr;
    int unsigned got_version;
    got_version = 0;
    if (memory.mem.exists(line)) void'(line_decode(memory.mem[line], got_addr, got_version));
    expect_true(got_version == written, $sformatf(
                "recheck: %s: memory holds version %0d of %s after the flush, core %0d wrote back %0d",
                what,
                got_version,
                addr_str(
                    line
                ),
                writer,
                written
                ));
    setup_domain(1, 0, 0, 1, 0, std_lchunks);
  end
  recheck_read_back(reader, line, what);
  wait_idle(5000);
endtask

task automatic test_recheck_flush_writeback();
  watchdog_limit = 600000;
  request_limit  = 20000;
  recheck_writeback_round(1'b1, 0);
  recheck_writeback_round(1'b1, 600);
  recheck_writeback_round(1'b0, MigSfHold + 40);
  recheck_writeback_round(1'b0, 8);
endtask

task automatic run_recheck_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "recheck_read_across_commit": test_recheck_read_across_commit();
    "recheck_flush_writeback": test_recheck_flush_writeback();
    default: found = 1'b0;
  endcase
endtask
