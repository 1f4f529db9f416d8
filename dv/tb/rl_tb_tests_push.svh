// Migration pushes around a first pass

localparam int unsigned PushSteps = 41;
localparam int unsigned PushAnswerHold = 120;
localparam int unsigned PushAckHold = 40;
localparam int unsigned PushFlushOffset = 6;
localparam int unsigned PushNobody = 255;

// Grant and COMP_ACK of the watched request, and its BACK_INV conflicts
home_id_t push_grant_home;
longint unsigned push_ack;
int unsigned push_conflicts;

// Rounds whose first pass was issued again, rounds of a single pass, rounds without BACK_INV
int unsigned push_turned_back;
int unsigned push_single_pass;
int unsigned push_no_binv;

// LLC rounds granted before the window's end and after it
int unsigned push_granted_in_window;
int unsigned push_granted_after;

// Start the watch of a line before its request is sent, so that earlier BACK_INV snoops count
function automatic void push_watch_line(line_addr_t line);
  recheck_watch(PushNobody, 0, line);
  push_grant_home = '0;
  push_ack = 0;
endfunction

function automatic void push_watch(int unsigned core, int unsigned txn);
  recheck_core = core;
  recheck_txn  = txn;
endfunction

// A BACK_INV of the line may not go out between a grant of it and the grant's COMP_ACK
function automatic void push_sample();
  longint unsigned grant_before;
  grant_before = recheck_grant;
  recheck_sample();
  if (grant_before == 0 && recheck_grant != 0) begin
    if (dout_valid_o && recheck_match(dout_flit_o.core, dout_flit_o.txn))
      push_grant_home = dout_flit_o.home_id;
    else push_grant_home = cmp_flit_o.home_id;
  end
  if (snp_valid_o && snp_flit_o.op == SnpBackInv && snp_flit_o.addr == recheck_line &&
      recheck_grant != 0 && push_ack == 0) begin
    push_conflicts++;
    tb_error($sformatf(
             "push: BACK_INV of %s to core %0d in cycle %0d, after the grant to core %0d in cycle %0d and before its COMP_ACK",
             addr_str(
                 recheck_line
             ),
             snp_flit_o.core,
             tb_cycle,
             recheck_core,
             recheck_grant
             ));
  end
  if (push_ack == 0 && recheck_grant != 0 && rsp_valid_i && rsp_flit_i.op == RspCompAck &&
      int'(rsp_flit_i.core) == recheck_core && rsp_flit_i.home_id == push_grant_home)
    push_ack = tb_cycle;
endfunction

task automatic push_tick(int unsigned cycles);
  repeat (cycles) begin
    tick(1);
    push_sample();
  end
endtask

function automatic bit push_answers_open();
  foreach (recheck_answers[index]) if (recheck_answers[index] == 0) return 1'b1;
  return 1'b0;
endfunction

// Held data-in beats go beat_hold cycles after the WB_PULL or after a DATA answer, because the
// write-back can wait for the entry whose answer carries them
function automatic bit push_beats_due(int unsigned beat_hold);
  if (recheck_pull != 0 && tb_cycle >= recheck_pull + beat_hold) return 1'b1;
  foreach (recheck_answers[index])
  if (recheck_answers[index] != 0 && tb_cycle >= recheck_answers[index] + beat_hold) return 1'b1;
  return 1'b0;
endfunction

// Answer the held BACK_INV snoops PushAnswerHold cycles after the first of them or after
// hold_from, whichever is later, hold the completion-in link for ack_hold cycles after the
// grant, and tick until the request is done, its COMP_ACK sent and, with need_binv, a BACK_INV
// of the line sent
task automatic push_finish(int unsigned holder, int unsigned core, int uid,
                           longint unsigned hold_from, int unsigned beat_hold,
                           int unsigned ack_hold, bit need_binv, string what);
  longint unsigned start;
  start = tb_cycle;
  while (!cores[core].done_log.exists(
      uid
  ) || push_answers_open() || !cores[holder].idle() || (need_binv && recheck_binvs.size() == 0) ||
      (recheck_grant != 0 && push_ack == 0)) begin
    mesh.rsp_hold = recheck_grant != 0 && tb_cycle < recheck_grant + ack_hold;
    if (cores[holder].hold_back_inv && recheck_binvs.size() > 0 &&
        tb_cycle >= (recheck_binvs[0] > hold_from ? recheck_binvs[0] : hold_from) + PushAnswerHold)
    begin
      cores[holder].hold_back_inv = 1'b0;
      cores[holder].release_held();
    end
    if (mesh.din_hold_core.exists(core) && push_beats_due(beat_hold))
      mesh.din_hold_core.delete(core);
    push_tick(1);
    if (tb_cycle - start > 20000) begin
      push_report(what);
      tb_info($sformatf(
              "%s: WB_PULL %0d, %0d BACK_INV held by core %0d, completion-in link %s, data-in %s",
              what,
              recheck_pull,
              cores[holder].held_q.size(),
              holder,
              recheck_pick(
                  mesh.rsp_hold, "held", "open"
              ),
              recheck_pick(
                  mesh.din_hold_core.exists(core), "held", "open"
              )
              ));
      fail_now($sformatf(
               "%s: request or BACK_INV answers of %s open after 20000 cycles",
               what,
               addr_str(
                   recheck_line
               )
               ));
    end
  end
  mesh.rsp_hold = 1'b0;
  cores[holder].hold_back_inv = 1'b0;
  cores[holder].release_held();
endtask

// Count the round by its passes before the grant or completion
function automatic void push_classify();
  int unsigned passes;
  longint unsigned ended;
  passes = 0;
  ended  = recheck_grant != 0 ? recheck_grant : recheck_done;
  foreach (recheck_passes[index]) if (recheck_passes[index] < ended) passes++;
  if (recheck_binvs.size() == 0) push_no_binv++;
  if (passes > 1) push_turned_back++;
  else push_single_pass++;
endfunction

function automatic void push_report(string what);
  tb_info($sformatf(
          "%s: sent %0d, check %0d, passes%s, grant %0d, COMP_ACK %0d, done %0d, BACK_INV%s",
          what,
          recheck_sent,
          recheck_credit,
          recheck_list(
              recheck_passes
          ),
          recheck_grant,
          push_ack,
          recheck_done,
          recheck_binv_text()
          ));
endfunction

// Start a sweep at a later step with +PUSH_FIRST to repeat one round
function automatic int push_first_step();
  int first;
  if (!$value$plusargs("PUSH_FIRST=%d", first)) first = 0;
  return first;
endfunction

// Both outcomes of the race must have been seen
task automatic push_sweep_summary(string what);
  tb_info($sformatf(
          "%s: %0d rounds with the first pass issued again, %0d with one pass, %0d without BACK_INV, %0d conflicts",
          what,
          push_turned_back,
          push_single_pass,
          push_no_binv,
          push_conflicts + recheck_conflicts
          ));
  if (push_turned_back == 0)
    tb_error($sformatf("scenario: %s: no round issued its first pass again", what));
  if (push_single_pass == 0)
    tb_error($sformatf("scenario: %s: no round was served in one pass", what));
endtask

// Empty the requester and the reader, then give the holder X in M, so that the filter entry
// lists the holder alone
task automatic push_take_line(int unsigned holder, int unsigned first, int unsigned second,
                              line_addr_t line, string what);
  core_done_t  done;
  int unsigned others[2];
  others = '{first, second};
  foreach (others[index]) begin
    if (cores[others[index]].state_of(line) == MesiM)
      do_request(others[index], ReqWriteback, line, done);
    else void'(cores[others[index]].drop(line));
  end
  do_request(holder, ReqRdUnique, line, done);
  expect_true(!done.error && cores[holder].state_of(line) == MesiM, $sformatf(
              "%s: core %0d holds %s in M", what, holder, addr_str(line)));
endtask

// A data grant in the expected state that carries the holder's version. The requester does
// not store to its grant, so its copy keeps the granted version.
task automatic push_expect_grant(int unsigned core, int uid, mesi_e state, line_addr_t line,
                                 int unsigned version, string what);
  core_done_t done;
  done = cores[core].done_log[uid];
  expect_true(!done.error && done.with_data, $sformatf("%s: core %0d granted with data", what, core
              ));
  expect_true(
      done.state == state, $sformatf(
      "%s: core %0d granted %s, expected %s", what, core, mesi_str(done.state), mesi_str(state)));
  if (!done.error && cores[core].cache.exists(line))
    expect_true(
        cores[core].cache[line].version == version, $sformatf(
        "%s: grant of version %0d, core 1 wrote %0d", what, cores[core].cache[line].version, version
        ));
endtask

// Filter MIGRATE of column 0 into column 1, which is full at X's offset, so X's entry is
// displaced at the offset's row slots. Core 0 sends its request step cycles after the window
// shows on the observation port, while the block holds no data-out credit, and the credits
// come back after the commit.
task automatic push_filter_round(req_op_e op, int unsigned offset, int unsigned step);
  line_addr_t line;
  int unsigned holder;
  int unsigned requester;
  int unsigned version;
  longint unsigned shown;
  longint unsigned released;
  int uid;
  bit error;
  string what;

  holder = 1;
  requester = 0;
  line = tb_addr(1, 0, offset, 2);
  what =
      $sformatf("%s of %s, %0d cycles into the filter window", req_str(op), addr_str(line), step);

  // Give the holder X with the block's last two data-out credits
  mesh.out_keep[LinkDout] = mesh.out_limit[LinkDout] - 2;
  wait_idle(2000);
  mesh.out_keep[LinkDout] = mesh.out_limit[LinkDout];
  push_take_line(holder, requester, 3, line, what);
  version = cores[holder].cache[line].version;
  wait_idle(2000);
  expect_true(mesh.out_held[LinkDout] == 0, $sformatf(
              "%s: the block holds no data-out credit (%0d)", what, mesh.out_held[LinkDout]));
  cores[holder].hold_back_inv = 1'b1;

  // Open the window, then send the request
  mig_set_budget(1, 16);
  push_command(CmdMigrate, 1'b1, 1, 0, 0, 0, 0, 1, error);
  expect_true(!error, "filter MIGRATE pushed");
  mig_wait_window(1'b1, what);
  shown = tb_cycle;
  push_watch_line(line);
  push_tick(step);
  request(requester, op, line, uid);
  push_watch(requester, protocol_txn(requester, uid));

  // Return the credits after the commit
  while (mesh.sf_closed_prev) push_tick(1);
  released = tb_cycle;
  mesh.out_keep[LinkDout] = mesh.out_limit[LinkDout] - 2;
  push_finish(holder, requester, uid, released, 0, 0, 1'b1, what);
  mig_expect_result(CmdOk, what);
  push_tick(20);
  push_report($sformatf("%s (window shown %0d, credits back %0d)", what, shown, released));

  // Check the displacement and the request's service after it
  push_classify();
  expect_true(recheck_binvs.size() > 0, $sformatf("%s: BACK_INV of the displaced entry sent", what
              ));
  if (recheck_credit == 0 || recheck_passes.size() == 0 || recheck_passes[0] < released)
    tb_error($sformatf("scenario: %s: no check in the window or no first pass after it", what));
  // Expect no other holder, since the entry was displaced
  push_expect_grant(requester, uid, op == ReqRdShared ? MesiE : MesiM, line, version, what);
  recheck_read_back(3, line, what);
  wait_idle(5000);
endtask

task automatic push_filter_sweep(req_op_e op);
  watchdog_limit = 400000;
  push_conflicts = 0;
  recheck_conflicts = 0;
  mesh.out_keep[LinkDout] = mesh.out_limit[LinkDout] - 2;
  protocol_full_destination(0);
  cores[0].store_on_unique = 1'b0;
  for (int step = push_first_step(); step < PushSteps; step++) push_filter_round(op, 0, step);
  push_sweep_summary($sformatf("filter MIGRATE against %s", req_str(op)));
endtask

task automatic test_push_filter_read_shared();
  push_filter_sweep(ReqRdShared);
endtask

task automatic test_push_filter_read_unique();
  push_filter_sweep(ReqRdUnique);
endtask

// The same filter MIGRATE with the block's credits free. Core 0 sends its request step cycles
// after the command, so that its first pass issues before the close slot and the entry waits
// for it, or in the window. The completion-in link is held for PushAckHold cycles after the
// grant, so that a BACK_INV sent before the COMP_ACK shows.
task automatic push_close_round(req_op_e op, int unsigned step);
  line_addr_t line;
  int unsigned holder;
  int unsigned requester;
  int unsigned version;
  longint unsigned pushed;
  int uid;
  bit error;
  string what;

  holder = 1;
  requester = 0;
  line = tb_addr(1, 0, 0, 2);
  what = $sformatf("%s of %s %0d cycles after a filter MIGRATE", req_str(op), addr_str(line), step);
  push_take_line(holder, requester, 3, line, what);
  version = cores[holder].cache[line].version;
  wait_idle(2000);
  cores[holder].hold_back_inv = 1'b1;

  mig_set_budget(1, 16);
  push_watch_line(line);
  push_command(CmdMigrate, 1'b1, 1, 0, 0, 0, 0, 1, error);
  expect_true(!error, "filter MIGRATE pushed");
  pushed = tb_cycle;
  push_tick(step);
  request(requester, op, line, uid);
  push_watch(requester, protocol_txn(requester, uid));
  push_finish(holder, requester, uid, 0, 0, PushAckHold, 1'b1, what);
  mig_expect_result(CmdOk, what);
  push_tick(20);
  push_report($sformatf("%s (command %0d, window shown %0d)", what, pushed, mesh.sf_closed_from));

  // Expect S beside core 1 before the displacement, or E after it
  if (recheck_grant < mesh.sf_closed_from + MigSfHold) push_granted_in_window++;
  else push_granted_after++;
  if (op == ReqRdShared)
    push_expect_grant(requester, uid, recheck_grant < recheck_binvs[0] ? MesiS : MesiE, line,
                      version, what);
  else push_expect_grant(requester, uid, MesiM, line, version, what);
  recheck_read_back(3, line, what);
  wait_idle(5000);
endtask

task automatic test_push_filter_close();
  watchdog_limit = 400000;
  push_conflicts = 0;
  recheck_conflicts = 0;
  protocol_full_destination(0);
  cores[0].store_on_unique = 1'b0;
  for (int step = push_first_step(); step < PushSteps; step++)
    push_close_round(step % 4 < 2 ? ReqRdShared : ReqRdUnique, step);
  tb_info($sformatf(
          "filter MIGRATE against reads: %0d rounds granted before the window's end, %0d after it, %0d conflicts",
          push_granted_in_window,
          push_granted_after,
          push_conflicts + recheck_conflicts
          ));
  if (push_granted_in_window == 0 || push_granted_after == 0)
    tb_error(
        "scenario: filter MIGRATE against reads: the reads did not fall on both sides of the close");
endtask

// FLUSH_DOMAIN of domain 1 while core 1 writes back X, which it holds in M. The write-back is
// sent lead + step cycles after the command, after the domain's close and around the filter
// sweep's push of X, and the writer's data-in beats wait beat_hold cycles at the mesh stop.
// Core 0 reads Y, a line of the same row held by core 2, at the same time.
task automatic push_flush_round(int step, int unsigned lead, int unsigned beat_hold,
                                output longint unsigned binv_delay);
  line_addr_t line;
  line_addr_t other;
  core_done_t done;
  int unsigned writer;
  int unsigned written;
  int unsigned pulls;
  longint unsigned pushed;
  logic [31:0] result;
  int uid;
  int read_uid;
  bit error;
  bit held_beats;
  string what;

  writer = 1;
  line = tb_addr(1, 0, PushFlushOffset, 2);
  other = tb_addr(1, 0, PushFlushOffset, 3);
  held_beats = step >= 0 && beat_hold > 0;
  what = recheck_pick(
      step < 0,
      "FLUSH_DOMAIN alone",
      $sformatf(
          "WRITEBACK of %s %0d cycles after FLUSH_DOMAIN%s",
          addr_str(
              line
          ),
          lead + step,
          recheck_pick(
              held_beats, $sformatf(", beats held %0d cycles", beat_hold), ""
          ))
  );
  setup_domain(1, 0, 0, 1, 0, std_lchunks);

  // Give the writer X in M and core 2 Y
  push_take_line(writer, 0, 3, line, what);
  written = cores[writer].cache[line].version;
  do_request(2, ReqRdShared, other, done);
  expect_true(!done.error, $sformatf("%s: core 2 reads %s", what, addr_str(other)));
  wait_idle(2000);
  pulls = cores[writer].pulls;
  cores[writer].hold_back_inv = 1'b1;
  push_watch_line(line);

  // Push the command, then send the write-back and the read
  push_command(CmdFlushDomain, 1'b0, 1, 0, 0, 0, 0, 0, error);
  expect_true(!error, "FLUSH_DOMAIN pushed");
  pushed = tb_cycle;
  if (step >= 0) begin
    push_tick(lead + step);
    if (held_beats) mesh.din_hold_core[writer] = 1'b1;
    request(writer, ReqWriteback, line, uid);
    push_watch(writer, protocol_txn(writer, uid));
    request(0, ReqRdShared, other, read_uid);
    push_finish(writer, writer, uid, 0, beat_hold, 0, 1'b0, what);
    push_tick(100);
  end else begin
    while (recheck_binvs.size() == 0) begin
      push_tick(1);
      if (tb_cycle - pushed > 20000)
        fail_now($sformatf("%s: no BACK_INV of %s", what, addr_str(line)));
    end
    push_tick(PushAnswerHold);
    cores[writer].hold_back_inv = 1'b0;
    cores[writer].release_held();
  end
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("%s: command status %0d", what, result[2:0]));
  wait_idle(20000);
  push_report(what);
  binv_delay = recheck_binvs.size() > 0 ? recheck_binvs[0] - pushed : 0;

  // Check the write-back, the refused read and memory
  if (step >= 0) begin
    push_classify();
    done = cores[writer].done_log[uid];
    expect_true(!done.error, $sformatf("%s: WB_DONE, since the pass precedes the CAM clear", what));
    expect_true(cores[writer].pulls == pulls + 1, $sformatf("%s: write-back pulled once", what));
    expect_true(cores[0].done_log.exists(read_uid) && cores[0].done_log[read_uid].error, $sformatf(
                "%s: RD_SHARED of %s after the close ends with ERROR", what, addr_str(other)));
  end
  begin
    line_addr_t  got_addr;
    int unsigned got_version;
    got_version = 0;
    if (memory.mem.exists(line)) void'(line_decode(memory.mem[line], got_addr, got_version));
    expect_true(got_version == written, $sformatf(
                "push: %s: memory holds version %0d of %s after the flush, core %0d wrote %0d",
                what,
                got_version,
                addr_str(
                    line
                ),
                writer,
                written
                ));
  end
  void'(cores[2].drop(other));
endtask

task automatic push_flush_sweep(int unsigned beat_hold);
  longint unsigned ready;
  longint unsigned binv_delay;
  longint unsigned unused;
  int unsigned lead;

  watchdog_limit = 400000;
  request_limit = 20000;
  push_conflicts = 0;
  recheck_conflicts = 0;
  reset_dut(16);
  wait_ready(ready);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  // Find the flush's BACK_INV of X, then sweep the write-back across it
  push_flush_round(-1, 0, 0, binv_delay);
  expect_true(binv_delay > 36, $sformatf("BACK_INV %0d cycles after the command", binv_delay));
  lead = int'(binv_delay) - 36;
  tb_info($sformatf("flush BACK_INV of the line %0d cycles after the command", binv_delay));
  for (int step = push_first_step(); step < PushSteps; step++)
    push_flush_round(step, lead, beat_hold, unused);
  push_sweep_summary($sformatf("FLUSH_DOMAIN against WRITEBACK, beats held %0d cycles", beat_hold));
endtask

task automatic test_push_flush_writeback();
  push_flush_sweep(0);
endtask

task automatic test_push_flush_writeback_held();
  push_flush_sweep(16);
endtask

// LLC MIGRATE of X's column into the other one while core 0 reads X, sent step cycles after
// the command. An LLC window moves LLC lines only, so no BACK_INV of X may follow.
task automatic push_llc_round(req_op_e op, int unsigned step);
  line_addr_t line;
  int unsigned holder;
  int unsigned requester;
  int unsigned version;
  int unsigned source;
  longint unsigned pushed;
  int uid;
  bit error;
  string what;

  holder = 1;
  requester = 0;
  source = step % 2;
  line = tb_addr(1, 0, 0, 2);
  what = $sformatf(
      "%s of %s %0d cycles after an LLC MIGRATE of column %0d",
      req_str(
          op
      ),
      addr_str(
          line
      ),
      step,
      source
  );
  push_take_line(holder, requester, 3, line, what);
  version = cores[holder].cache[line].version;
  wait_idle(2000);
  cores[holder].hold_back_inv = 1'b1;

  mig_set_budget(1, 16);
  push_watch_line(line);
  push_command(CmdMigrate, 1'b0, 1, 0, 0, source, 0, 1 - source, error);
  expect_true(!error, "LLC MIGRATE pushed");
  pushed = tb_cycle;
  push_tick(step);
  request(requester, op, line, uid);
  push_watch(requester, protocol_txn(requester, uid));
  push_finish(holder, requester, uid, 0, 0, 0, 1'b0, what);
  mig_expect_result(CmdOk, what);
  push_tick(20);
  push_report($sformatf("%s (command %0d, window shown %0d)", what, pushed, mesh.llc_closed_from));
  expect_true(recheck_binvs.size() == 0, $sformatf("%s: no BACK_INV of the line", what));
  if (recheck_grant < mesh.llc_closed_from + MigLlcHold) push_granted_in_window++;
  else push_granted_after++;

  // Expect core 1 to keep a copy after SNP_SHARED and lose it to SNP_INV
  push_expect_grant(requester, uid, op == ReqRdShared ? MesiS : MesiM, line, version, what);
  recheck_read_back(3, line, what);
  void'(cores[holder].drop(line));
  wait_idle(5000);
endtask

task automatic test_push_llc_read();
  watchdog_limit = 400000;
  push_conflicts = 0;
  recheck_conflicts = 0;
  protocol_partition(2, 0, 1);
  cores[0].store_on_unique = 1'b0;
  for (int step = push_first_step(); step < PushSteps; step++)
    push_llc_round(step % 4 < 2 ? ReqRdShared : ReqRdUnique, step);
  tb_info($sformatf(
          "LLC MIGRATE against reads: %0d rounds granted before the window's end, %0d after it, %0d conflicts",
          push_granted_in_window,
          push_granted_after,
          push_conflicts + recheck_conflicts
          ));
  if (push_granted_in_window == 0 || push_granted_after == 0)
    tb_error(
        "scenario: LLC MIGRATE against reads: the reads did not fall on both sides of the close");
endtask

task automatic run_push_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "push_filter_read_shared": test_push_filter_read_shared();
    "push_filter_read_unique": test_push_filter_read_unique();
    "push_filter_close": test_push_filter_close();
    "push_flush_writeback": test_push_flush_writeback();
    "push_flush_writeback_held": test_push_flush_writeback_held();
    "push_llc_read": test_push_llc_read();
    default: found = 1'b0;
  endcase
endtask
