// Tracker timing tests

// Steps of an invalidation, at most: request flit to first issue, issue to first snoop, one
// snoop to the next, last answer to the grant
localparam int unsigned InvIssue = 8;
localparam int unsigned InvFirstSnoop = 12;
localparam int unsigned InvSnoopGap = 2;
localparam int unsigned InvGrant = 16;

// Cycles from the PREADY of a RESERVE write to the credit of the request that it lets in
localparam int unsigned ResvEffect = 8;

// Flits of one request and the snoops of its line, with the cycle of each, sampled at the
// falling edge like every other monitor
bit lt_on;
int unsigned lt_core;
line_addr_t lt_addr;
longint unsigned lt_req_at;
longint unsigned lt_issue_at;
longint unsigned lt_grant_at;
longint unsigned lt_snoops[$];
longint unsigned lt_answers[$];
longint unsigned lt_snooped[int unsigned];
int unsigned lt_answer_delay;

task automatic lt_watch();
  while (lt_on) begin
    tick(1);
    if (req_valid_i && req_flit_i.addr == lt_addr && int'(req_flit_i.core) == lt_core)
      lt_req_at = tb_cycle;

    // The observation port shows the cycle before
    if (obs_o.issue_valid && obs_o.issue_first && int'(obs_o.issue_core) == lt_core &&
        lt_issue_at == 0 && lt_req_at != 0)
      lt_issue_at = tb_cycle - 1;
    if (snp_valid_o && snp_flit_o.addr == lt_addr) begin
      lt_snoops.push_back(tb_cycle);
      lt_snooped[int'(snp_flit_o.core)] = tb_cycle;
    end
    if (rsp_valid_i && rsp_flit_i.op != RspCompAck && lt_snooped.exists(int'(rsp_flit_i.core)))
    begin
      lt_answers.push_back(tb_cycle);
      if (int'(tb_cycle - lt_snooped[int'(rsp_flit_i.core)]) > lt_answer_delay)
        lt_answer_delay = int'(tb_cycle - lt_snooped[int'(rsp_flit_i.core)]);
    end
    if (cmp_valid_o && int'(cmp_flit_o.core) == lt_core && cmp_flit_o.op == CmpGrant &&
        lt_grant_at == 0)
      lt_grant_at = tb_cycle;
    if (dout_valid_o && int'(dout_flit_o.core) == lt_core && dout_flit_o.beat == 1'b0 &&
        lt_grant_at == 0)
      lt_grant_at = tb_cycle;
  end
endtask

// One request watched from its flit on the request link to its grant
task automatic lt_measure(int unsigned core, req_op_e op, line_addr_t addr, output core_done_t done);
  lt_core = core;
  lt_addr = addr;
  lt_req_at = 0;
  lt_issue_at = 0;
  lt_grant_at = 0;
  lt_snoops.delete();
  lt_answers.delete();
  lt_snooped.delete();
  lt_answer_delay = 0;
  lt_on = 1'b1;
  fork
    lt_watch();
  join_none
  do_request(core, op, addr, done);
  tick(2);
  lt_on = 1'b0;
  tick(2);
endtask

// Every core of the build reads the line, so that each holds it S and the filter lists them all
task automatic inv_share_all(line_addr_t addr);
  core_done_t done;
  foreach (cores[core]) begin
    do_request(core, ReqRdShared, addr, done);
    expect_true(!done.error && done.with_data, $sformatf("core %0d reads the line", core));
  end
  foreach (cores[core])
    expect_true(cores[core].state_of(addr) == MesiS, $sformatf(
                "core %0d holds the line S", core));
endtask

// Report one invalidation and check each step and the whole against the bounds. The answer
// delay d is the cores' own, and the test takes the longest that it saw.
function automatic void inv_check(string name, int unsigned others);
  int unsigned total;
  int unsigned spread;
  int unsigned bound;
  int unsigned widest;
  int unsigned to_issue;
  int unsigned to_snoop;
  int unsigned to_grant;

  if (lt_req_at == 0 || lt_issue_at == 0 || lt_grant_at == 0 || lt_snoops.size() == 0 ||
      lt_answers.size() == 0) begin
    tb_error($sformatf("%s: request, issue, snoops, answers or grant not seen at the ports", name));
    return;
  end
  total = int'(lt_grant_at - lt_req_at);
  to_issue = int'(lt_issue_at - lt_req_at);
  to_snoop = int'(lt_snoops[0] - lt_issue_at);
  to_grant = int'(lt_grant_at - lt_answers[$]);
  spread = int'(lt_snoops[$] - lt_snoops[0]);
  widest = 0;
  for (int index = 1; index < lt_snoops.size(); index++)
    if (int'(lt_snoops[index] - lt_snoops[index-1]) > widest)
      widest = int'(lt_snoops[index] - lt_snoops[index-1]);
  bound = InvIssue + InvFirstSnoop + InvGrant + InvSnoopGap * (others - 1) + lt_answer_delay;
  tb_info($sformatf(
          "%s: request at %0d, first issue %0d later, first snoop %0d after that, %0d snoops over %0d cycles (widest gap %0d), %0d answers at most %0d cycles after their snoops, grant %0d after the last answer",
          name, lt_req_at, to_issue, to_snoop, lt_snoops.size(), spread, widest, lt_answers.size(),
          lt_answer_delay, to_grant));
  expect_true(lt_snoops.size() == others, $sformatf(
              "%s: one SNP_INV to each of the %0d other sharers (%0d sent)", name, others,
              lt_snoops.size()));
  expect_true(lt_answers.size() == others, $sformatf(
              "%s: %0d answers for %0d snoops", name, lt_answers.size(), others));
  expect_true(to_issue <= InvIssue, $sformatf("%s: request to first issue %0d cycles, at most %0d",
                                              name, to_issue, InvIssue));
  expect_true(to_snoop <= InvFirstSnoop, $sformatf(
              "%s: issue to first snoop %0d cycles, at most %0d", name, to_snoop, InvFirstSnoop));
  expect_true(widest <= InvSnoopGap, $sformatf(
              "%s: snoops of the round at most %0d cycles apart (widest gap %0d)", name,
              InvSnoopGap, widest));
  expect_true(to_grant <= InvGrant, $sformatf("%s: last answer to grant %0d cycles, at most %0d",
                                              name, to_grant, InvGrant));
  expect_true(total <= bound, $sformatf(
              "%s: request to grant %0d cycles, bound %0d + %0d x %0d + %0d = %0d", name, total,
              InvIssue + InvFirstSnoop + InvGrant, InvSnoopGap, others - 1, lt_answer_delay, bound));
  $display("MEASURE %s_cycles %0d %0d", name, total, bound);
  $display("MEASURE %s_snoop_spread %0d %0d", name, spread, InvSnoopGap * (others - 1));
endfunction

// An UPGRADE and an RD_UNIQUE of a line that every core of the build holds S. Each must snoop
// every other core and get its grant within the invalidation bound.
task automatic test_invalidate_all_sharers();
  core_done_t done;
  line_addr_t addr;
  int unsigned others;

  start_block(1);
  foreach (cores[core]) cores[core].snoop_delay_max = 0;
  others = NumCores - 1;
  addr = tb_addr(1, 1, 5, 3);

  // UPGRADE from a listed core
  inv_share_all(addr);
  lt_measure(0, ReqUpgrade, addr, done);
  expect_true(!done.error && !done.with_data && done.state == MesiM,
              "the UPGRADE of a listed core gets a dataless grant M");
  foreach (cores[core])
    if (core != 0)
      expect_true(cores[core].state_of(addr) == MesiI, $sformatf(
                  "core %0d lost its copy to the UPGRADE", core));
  inv_check("invalidate_upgrade", others);

  // RD_UNIQUE from a core that dropped its copy silently, with the line in the LLC
  do_request(0, ReqWriteback, addr, done);
  expect_true(!done.error, "the modified line is written back");
  inv_share_all(addr);
  void'(cores[0].drop(addr));
  lt_measure(0, ReqRdUnique, addr, done);
  expect_true(!done.error && done.with_data && done.state == MesiM,
              "the RD_UNIQUE gets data with grant M");
  inv_check("invalidate_rd_unique", others);
  wait_idle(5000);
  report_hit_latency();
endtask

// Cycles of the register port and the request credits, sampled at the falling edge
bit rc_on;
logic [ApbAddrWidth-1:0] rc_addr;
longint unsigned rc_ready_at;
longint unsigned rc_credits[$];
longint unsigned rc_flits[$];
longint unsigned rc_issues[$];
int unsigned rc_issue_domain;

task automatic rc_watch();
  while (rc_on) begin
    tick(1);
    if (apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite && apb_req_i.paddr == rc_addr &&
        apb_rsp_o.pready)
      rc_ready_at = tb_cycle;
    if (req_credit_o) rc_credits.push_back(tb_cycle);
    if (req_valid_i) rc_flits.push_back(tb_cycle);
    if (obs_o.issue_valid && obs_o.issue_first && int'(obs_o.issue_domain) == rc_issue_domain)
      rc_issues.push_back(tb_cycle - 1);
  end
endtask

// Write RESERVE[domain] and record the credits and first issues that follow
task automatic rc_write(int unsigned domain, int unsigned value, int unsigned issue_domain,
                        int unsigned cycles);
  bit error;
  rc_addr = reg_reserve(domain);
  rc_ready_at = 0;
  rc_credits.delete();
  rc_flits.delete();
  rc_issues.delete();
  rc_issue_domain = issue_domain;
  rc_on = 1'b1;
  fork
    rc_watch();
  join_none
  tick(1);
  reg_write(rc_addr, value, error);
  expect_true(!error, $sformatf("RESERVE[%0d] of %0d taken", domain, value));
  tick(cycles);
  rc_on = 1'b0;
  tick(2);
endtask

// Request credits that the mesh stop holds, stable for a while
task automatic rc_expect_credits(int unsigned want, string what);
  longint unsigned start;
  start = tb_cycle;
  while (mesh.req_credits != want && tb_cycle - start < 4000) tick(1);
  tick(200);
  expect_true(mesh.req_credits == want, $sformatf("%s: the mesh stop holds %0d request credits (%0d)",
                                                  what, want, mesh.req_credits));
endtask

// Cycles of the first CompAck on the inbound completion link and of the CompAck that retires
// the last of a number of domain 1's trackers, watched while rc_on is set
longint unsigned rc_first_ack;
longint unsigned rc_last_ack;
longint unsigned rc_other_issue;

task automatic rc_ack_watch(int unsigned other_domain, int unsigned other_held);
  int unsigned acks;
  rc_first_ack = 0;
  rc_last_ack = 0;
  rc_other_issue = 0;
  acks = 0;
  while (rc_on) begin
    tick(1);
    if (rc_first_ack == 0 && rsp_valid_i && rsp_flit_i.op == RspCompAck) rc_first_ack = tb_cycle;
    if (rsp_valid_i && rsp_flit_i.op == RspCompAck) begin
      rl_tb_core responder;
      responder = cores[rsp_flit_i.core];
      if (int'(responder.domain) == other_domain) begin
        acks++;
        if (acks == other_held) rc_last_ack = tb_cycle;
      end
    end
    if (rc_other_issue == 0 && obs_o.issue_valid && obs_o.issue_first &&
        int'(obs_o.issue_domain) == other_domain)
      rc_other_issue = tb_cycle - 1;
  end
endtask

// Read misses of domain 1 from cores 2 and up, numbered on from the ones before
function automatic void rc_domain1_reads(int unsigned count, ref int unsigned sent);
  for (int unsigned number = 0; number < count; number++) begin
    if (cores[2 + sent % (NumCores - 2)].issue(
            ReqRdShared, tb_addr(1, sent % 4, (sent / 4) % 16, 40 + sent / 64)) >= 0)
      sent++;
  end
endfunction

// Cycles from a request flit of domain 1 to its credit when a tracker is free for it
task automatic rc_idle_path(ref int unsigned sent, output int unsigned path);
  rc_addr = '0;
  rc_credits.delete();
  rc_flits.delete();
  rc_on = 1'b1;
  fork
    rc_watch();
  join_none
  tick(1);
  rc_domain1_reads(1, sent);
  tick(100);
  rc_on = 1'b0;
  tick(2);
  path = rc_credits.size() == 1 && rc_flits.size() == 1 ? int'(rc_credits[0] - rc_flits[0]) : 0;
  expect_true(path > 0, $sformatf("one flit and one credit for domain 1's first read (%0d, %0d)",
                                  rc_flits.size(), rc_credits.size()));
  tb_info($sformatf("a read that finds a tracker has its credit %0d cycles after its flit", path));
endtask

// Read misses of domain 2 from core 0
function automatic void rc_domain2_reads(int unsigned count, ref int unsigned sent);
  for (int unsigned number = 0; number < count; number++) begin
    if (cores[0].issue(ReqRdShared, tb_addr(2, sent % 4, (sent / 4) % 16, 7)) >= 0) sent++;
  end
endfunction

// Domain 1 holds 32 trackers with reads that memory answers late, and domain 3's unused
// reservation of 8 keeps 8 of the 16 free trackers. A raise of RESERVE[2] from 0 to 8 is covered
// by the other 8, so it must take effect within 8 cycles. No request can wait for a covered raise,
// because domain 2 could take a tracker before it, so domain 2's read is sent after PREADY, when
// no domain takes a tracker beyond its reservation until the raise takes effect. Its credit must
// come by cycle 8, or as soon as the read's own path from flit to credit allows. Domain 1's reads
// sent with it get no tracker, neither while the raise waits nor after it. Lowering RESERVE[3] to 0 must then let domain 1's reads in within 8 cycles. A
// raise of RESERVE[2] from 8 to 13 that the 4 free trackers do not cover must wait: no domain
// takes a tracker until a tracker retires, and the first one that is then handed out goes to
// domain 2. The specification bounds the wait only by the retirement of the trackers held beyond
// the reservations (domain 1's 36), so the credit must come within 8 cycles of the CompAck of
// the last of them. The cycles from the first CompAck are reported.
localparam int unsigned RcHeld = 32;
localparam int unsigned RcWaiting = 4;
localparam int unsigned RcRaise = 8;
localparam int unsigned RcSecondRaise = 5;
localparam int unsigned RcQuiet = 400;

task automatic test_reservation_change_latency();
  longint unsigned ready;
  int unsigned sent1;
  int unsigned sent2;
  int unsigned raise_credit;
  int unsigned raise_issue;
  int unsigned lower_credit;
  int unsigned wait_credit;
  int unsigned retire_credit;
  int unsigned idle_path;
  int unsigned raise_bound;
  bit error;

  watchdog_limit = 400000;
  reset_dut(16);
  wait_ready(ready);
  setup_domain(1, 0, 0, 2, 0, std_lchunks);
  setup_domain(2, 1, 2, 2, 0, std_lchunks);
  setup_domain(3, 2, 4, 2, 0, std_lchunks);
  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'(core == 0 ? 2 : (core == 1 ? 3 : 1));
    cores[core].max_txns = 16;
  end
  reg_write(reg_reserve(3), 8, error);
  expect_true(!error, "RESERVE[3] of 8 taken");
  memory.latency = 6000;

  // Domain 1 takes 32 trackers, 16 stay free
  sent1 = 0;
  sent2 = 0;
  rc_idle_path(sent1, idle_path);
  while (sent1 < RcHeld) begin
    rc_domain1_reads(RcHeld - sent1, sent1);
    tick(1);
  end
  rc_expect_credits(SpecReqCredits, "domain 1 holds 32 trackers and nothing waits");

  // Covered raise: domain 2's read gets a tracker and domain 1's reads wait
  tb_info("raise RESERVE[2] from 0 to 8 with 8 free trackers beyond the unused reservations");
  rc_ready_at = 0;
  fork
    rc_write(2, RcRaise, 2, 200);
    begin
      while (rc_ready_at == 0) tick(1);
      rc_domain2_reads(1, sent2);
      tick(1);
      rc_domain1_reads(RcWaiting, sent1);
    end
  join
  expect_true(rc_flits.size() == 1 + RcWaiting, $sformatf("%0d request flits after the raise",
                                                          rc_flits.size()));
  raise_bound = ResvEffect;
  if (rc_flits.size() > 0 && int'(rc_flits[0] - rc_ready_at) + idle_path > raise_bound)
    raise_bound = int'(rc_flits[0] - rc_ready_at) + idle_path;
  expect_true(rc_ready_at != 0 && rc_credits.size() == 1, $sformatf(
              "one request credit after RESERVE[2] is raised, none for domain 1 (%0d)",
              rc_credits.size()));
  expect_true(rc_issues.size() == 1, $sformatf(
              "domain 2's read issued after the raise (%0d issues)", rc_issues.size()));
  raise_credit = rc_credits.size() > 0 ? int'(rc_credits[0] - rc_ready_at) : 0;
  raise_issue = rc_issues.size() > 0 ? int'(rc_issues[0] - rc_ready_at) : 0;
  tb_info($sformatf("raise: PREADY at %0d, flit %0d, credit %0d and first issue %0d cycles later, bound %0d",
                    rc_ready_at, rc_flits.size() > 0 ? rc_flits[0] - rc_ready_at : 0,
                    raise_credit, raise_issue, raise_bound));

  // Domain 2 fills its reservation while domain 1's reads still wait
  rc_domain2_reads(RcRaise - 1, sent2);
  rc_expect_credits(SpecReqCredits - RcWaiting, "domain 2 takes its 8 reserved trackers");

  // Lowering: domain 1's four waiting reads take trackers
  tb_info("lower RESERVE[3] from 8 to 0");
  rc_write(3, 0, 1, 100);
  expect_true(rc_ready_at != 0 && rc_credits.size() == RcWaiting, $sformatf(
              "%0d request credits after RESERVE[3] is lowered (%0d)", RcWaiting,
              rc_credits.size()));
  lower_credit = rc_credits.size() > 0 ? int'(rc_credits[0] - rc_ready_at) : 0;
  tb_info($sformatf("lower: PREADY at %0d, first credit %0d cycles later", rc_ready_at,
                    lower_credit));

  // Raise that the free trackers do not cover: 4 free, 5 more reserved
  tb_info("raise RESERVE[2] from 8 to 13 with 4 free trackers");
  rc_ready_at = 0;
  fork
    rc_write(2, RcRaise + RcSecondRaise, 2, 8000);
    begin
      while (rc_ready_at == 0) tick(1);
      rc_domain2_reads(RcSecondRaise, sent2);
      rc_domain1_reads(RcWaiting, sent1);
    end
    begin
      while (!rc_on) tick(1);
      rc_ack_watch(1, RcHeld + RcWaiting);
    end
  join
  wait_credit = rc_credits.size() > 0 ? int'(rc_credits[0] - rc_ready_at) : 0;
  retire_credit = rc_credits.size() > 0 && rc_first_ack != 0 && rc_credits[0] >= rc_first_ack ?
      int'(rc_credits[0] - rc_first_ack) : 0;
  tb_info($sformatf(
          "waiting raise: PREADY at %0d, first CompAck %0d and first credit %0d cycles later, %0d credits",
          rc_ready_at, rc_first_ack - rc_ready_at, wait_credit, rc_credits.size()));
  expect_true(rc_first_ack >= rc_ready_at + RcQuiet, $sformatf(
              "no tracker retires in the %0d cycles after the raise (first CompAck after %0d)",
              RcQuiet, rc_first_ack - rc_ready_at));
  expect_true(rc_credits.size() > 0 && rc_first_ack != 0 && rc_credits[0] > rc_first_ack,
              "no request gets a tracker before a tracker retires while the raise waits");
  expect_true(rc_issues.size() > 0 && (rc_other_issue == 0 || rc_issues[0] < rc_other_issue),
              $sformatf("domain 2's read issues first after the raise (domain 2 at %0d, domain 1 at %0d)",
                        rc_issues.size() > 0 ? rc_issues[0] : 0, rc_other_issue));
  expect_true(rc_last_ack != 0 && rc_credits.size() > 0 && rc_credits[0] <= rc_last_ack + ResvEffect,
              $sformatf("the waiting raise takes effect within %0d cycles of the last retire of domain 1's %0d trackers (%0d cycles from the first CompAck)",
                        ResvEffect, RcHeld + RcWaiting, retire_credit));
  expect_true(rc_credits.size() == RcSecondRaise + RcWaiting, $sformatf(
              "every waiting read gets a tracker once the trackers retire (%0d credits)",
              rc_credits.size()));

  $display("MEASURE reservation_raise_to_credit %0d %0d", raise_credit, raise_bound);
  $display("MEASURE reservation_raise_to_issue %0d -", raise_issue);
  $display("MEASURE reservation_lower_to_credit %0d %0d", lower_credit, ResvEffect);
  $display("MEASURE reservation_waiting_raise_first_ack_to_credit %0d -", retire_credit);
  expect_true(raise_credit > 0 && raise_credit <= raise_bound, $sformatf(
              "the raise takes effect %0d cycles after PREADY, within %0d", raise_credit,
              raise_bound));
  expect_true(lower_credit > 0 && lower_credit <= ResvEffect, $sformatf(
              "the lowering takes effect %0d cycles after PREADY, within %0d", lower_credit,
              ResvEffect));

  memory.latency = 80;
  wait_idle(20000);
  report_model();
endtask

// Domain 3 keeps its reservation while the pool is exhausted and other reservations change.
// Domain 1 holds trackers with read misses that memory answers late, domain 2 takes and
// frees trackers quickly with read hits, and domain 3 sends RD_UNIQUE and WRITEBACK with fewer
// requests open than its reservation.
localparam int unsigned RhVictim = 3;
localparam int unsigned RhReserve = 8;
localparam int unsigned RhVictimOpen = 3;
localparam int unsigned RhQueueAhead = 15;

// Idle latencies of domain 3 that the bounds take: request flit to WB_PULL, and to first issue
localparam int unsigned RhIdleWriteback = 8;
localparam int unsigned RhIdleRead = 5;

// Requests that each domain keeps open: domains 1 and 2 ask for every tracker that domain 3's
// reservation leaves them, and leave the request queue room for domain 3's requests
int unsigned rh_open_limit[int unsigned] = '{1: 40, 2: 8, 3: 2 * RhVictimOpen};

bit rh_on;
bit rh_measure;
bit rh_burst;
bit rh_churn_paused;
rl_tb_rng rh_rng;
int unsigned rh_reserve[int unsigned];
int unsigned rh_fresh;
longint unsigned rh_arrival[int unsigned];
longint unsigned rh_granted[line_addr_t];
int unsigned rh_wb_max;
int unsigned rh_wb_waits[int unsigned];
int unsigned rh_rd_max;
int unsigned rh_wb_count;
int unsigned rh_rd_count;
int unsigned rh_wb_bound;
int unsigned rh_rd_bound;
longint unsigned rh_holder_wait;
int unsigned rh_holder_count;
int unsigned rh_over;

function automatic int unsigned rh_role(int unsigned core);
  if (core < 2) return RhVictim;
  if (core < 2 + (NumCores - 2) / 3) return 2;
  return 1;
endfunction

function automatic line_addr_t rh_own_line(int unsigned core, int unsigned index);
  return tb_addr(rh_role(core), (core * 4 + index) % 4, (core * 4 + index) / 4 % 16,
                 1 + (core * 4 + index) / 64);
endfunction

// Waits of domain 3 from its request flit to its WB_PULL or its first issue, and of domain 1
// from its flit to its first issue
task automatic rh_watch();
  while (rh_on) begin
    int unsigned key;
    tick(1);
    if (req_valid_i) begin
      key = int'(req_flit_i.core) * 256 + int'(req_flit_i.txn);
      rh_arrival[key] = tb_cycle;
    end
    if (cmp_valid_o && cmp_flit_o.op == CmpWbPull && rh_role(int'(cmp_flit_o.core)) == RhVictim)
    begin
      int unsigned wait_cycles;
      key = int'(cmp_flit_o.core) * 256 + int'(cmp_flit_o.txn);
      if (rh_arrival.exists(key) && rh_measure) begin
        wait_cycles = int'(tb_cycle - rh_arrival[key]);
        rh_wb_count++;
        rh_wb_waits[wait_cycles] = rh_wb_waits.exists(wait_cycles) ? rh_wb_waits[wait_cycles] + 1 : 1;
        if (wait_cycles > rh_wb_max) rh_wb_max = wait_cycles;
        if (rh_wb_bound != 0 && wait_cycles > rh_wb_bound) begin
          rh_over++;
          tb_error($sformatf(
                   "core %0d txn %0d: WRITEBACK of domain %0d pulled %0d cycles after its request, bound %0d (RESERVE 1 %0d, 2 %0d, 4 %0d)",
                   cmp_flit_o.core, cmp_flit_o.txn, RhVictim, wait_cycles, rh_wb_bound,
                   rh_reserve[1], rh_reserve[2], rh_reserve[4]));
        end
      end
    end
    if (obs_o.issue_valid && obs_o.issue_first) begin
      int unsigned wait_cycles;
      key = int'(obs_o.issue_core) * 256 + int'(obs_o.issue_txn);
      if (rh_arrival.exists(key) && rh_measure) begin
        wait_cycles = int'(tb_cycle - 1 - rh_arrival[key]);
        if (int'(obs_o.issue_domain) == RhVictim && obs_o.issue_req != ReqWriteback) begin
          rh_rd_count++;
          if (wait_cycles > rh_rd_max) rh_rd_max = wait_cycles;
          if (rh_rd_bound != 0 && wait_cycles > rh_rd_bound) begin
            rh_over++;
            tb_error($sformatf(
                     "core %0d txn %0d: read of domain %0d issued %0d cycles after its request, bound %0d",
                     obs_o.issue_core, obs_o.issue_txn, RhVictim, wait_cycles, rh_rd_bound));
          end
        end
        if (int'(obs_o.issue_domain) == 1) begin
          rh_holder_wait += wait_cycles;
          rh_holder_count++;
        end
      end
      rh_arrival.delete(key);
    end
  end
endtask

// Domain 3 writes back a line granted long enough ago that its CompAck has left, or reads one of
// its own lines unique
function automatic void rh_victim_step(int unsigned core);
  rl_tb_core l2;
  l2 = cores[core];
  for (int unsigned index = 0; index < 4; index++) begin
    line_addr_t addr;
    addr = rh_own_line(core, index);
    if (l2.state_of(addr) == MesiM && !l2.line_busy.exists(addr) && !l2.ack_pending.exists(addr) &&
        rh_granted.exists(addr) && tb_cycle - rh_granted[addr] > 64) begin
      void'(l2.issue(ReqWriteback, addr));
      return;
    end
  end
  for (int unsigned index = 0; index < 4; index++) begin
    line_addr_t addr;
    addr = rh_own_line(core, (index + rh_rng.below(4)) % 4);
    if (l2.can_issue(ReqRdUnique, addr)) begin
      void'(l2.issue(ReqRdUnique, addr));
      return;
    end
  end
endfunction

function automatic void rh_traffic_step();
  int unsigned open[int unsigned];
  open[1] = 0;
  open[2] = 0;
  open[RhVictim] = 0;
  foreach (cores[core]) open[rh_role(core)] += cores[core].txns.num();
  foreach (cores[core]) begin
    rl_tb_core l2;
    line_addr_t addr;
    l2 = cores[core];

    // Note the grants of domain 3's lines
    if (rh_role(core) == RhVictim) begin
      for (int unsigned index = 0; index < 4; index++) begin
        addr = rh_own_line(core, index);
        if (l2.state_of(addr) == MesiM && !rh_granted.exists(addr)) rh_granted[addr] = tb_cycle;
        if (l2.state_of(addr) != MesiM) rh_granted.delete(addr);
      end
    end
    if (!rh_on) continue;
    if (open[rh_role(core)] >= rh_open_limit[rh_role(core)] * (rh_burst ? 2 : 1)) continue;
    case (rh_role(core))
      RhVictim: if (rh_rng.chance(30)) rh_victim_step(core);
      2: begin
        if (l2.pick_line(MesiE, addr)) void'(l2.drop(addr));
        if (l2.pick_line(MesiS, addr)) void'(l2.drop(addr));
        if (rh_burst) begin
          addr = tb_addr(2, rh_fresh % 4, (rh_fresh / 4) % 16, 100 + rh_fresh / 64);
          if (l2.issue(ReqRdShared, addr) >= 0) rh_fresh++;
        end else if (!rh_churn_paused && rh_rng.chance(60)) begin
          addr = rh_own_line(core, rh_rng.below(4));
          if (l2.can_issue(ReqRdShared, addr)) void'(l2.issue(ReqRdShared, addr));
        end
      end
      default: begin
        if (l2.pick_line(MesiE, addr)) void'(l2.drop(addr));
        if (l2.pick_line(MesiS, addr)) void'(l2.drop(addr));
        addr = tb_addr(1, rh_fresh % 4, (rh_fresh / 4) % 16, 100 + rh_fresh / 64);
        if (l2.issue(ReqRdShared, addr) >= 0) rh_fresh++;
      end
    endcase
  end
endfunction

task automatic rh_run_traffic();
  while (rh_on) begin
    rh_traffic_step();
    tick(1);
  end
endtask

// Write reservations back to back, each accepted because the writes keep the sum at or below
// the tracker count
task automatic rh_reserve_writes(int unsigned domains[$], int unsigned values[$]);
  logic [ApbAddrWidth-1:0] addrs[$];
  logic [31:0] datas[$];
  bit error;
  foreach (domains[index]) begin
    addrs.push_back(reg_reserve(domains[index]));
    datas.push_back(values[index]);
  end
  reg_write_burst(addrs, datas, error);
  expect_true(!error, $sformatf("RESERVE writes %p of %p accepted", values, domains));
  foreach (domains[index]) rh_reserve[domains[index]] = values[index];
endtask

function automatic int unsigned rh_spare();
  return TbCfg.NumTrackers - rh_reserve[1] - rh_reserve[2] - rh_reserve[RhVictim] - rh_reserve[4];
endfunction

// One change of the other domains' reservations. Every write that raises one comes after the
// writes that lower others, and the sum never passes the tracker count.
task automatic rh_change();
  int unsigned domains[$];
  int unsigned values[$];
  int unsigned first;
  case (rh_rng.below(3))
    0: begin
      // The T1 sequence of the design review. Domain 2 is raised to every spare tracker and
      // then sends a burst of read misses, and while it takes trackers it is lowered twice and
      // the trackers that it gave up go to domain 1.
      int unsigned high;
      int unsigned low;
      first = rh_reserve[1];
      high = rh_reserve[2] + rh_spare();
      low = high < 2 ? high : 2;
      rh_reserve_writes('{2}, '{high});
      rh_churn_paused = 1'b1;
      tick(300);
      rh_burst = 1'b1;
      tick(4);
      domains = '{2, 2, 1};
      values = '{(high + low) / 2, low, first + high - low};
      rh_reserve_writes(domains, values);
      tick(20 + rh_rng.below(200));
      rh_burst = 1'b0;
      rh_churn_paused = 1'b0;
      rh_reserve_writes('{1}, '{first});
    end
    1: begin
      // Move part of one domain's reservation to another
      int unsigned from;
      int unsigned to;
      int unsigned amount;
      int unsigned others[$];
      others = '{1, 2, 4};
      from = others[rh_rng.below(3)];
      to = others[rh_rng.below(3)];
      if (from == to) to = from == 4 ? 1 : 4;
      amount = rh_reserve[from] == 0 ? 0 : 1 + rh_rng.below(rh_reserve[from]);
      domains = '{from, to};
      values = '{rh_reserve[from] - amount, rh_reserve[to] + amount};
      rh_reserve_writes(domains, values);
    end
    default: begin
      // An idle domain takes every spare tracker and gives them back
      first = rh_reserve[4];
      domains = '{4};
      values = '{first + rh_spare()};
      rh_reserve_writes(domains, values);
      tick(20 + rh_rng.below(200));
      values = '{first};
      rh_reserve_writes(domains, values);
    end
  endcase
endtask

task automatic test_reservation_hold();
  longint unsigned ready;
  core_done_t done;
  int unsigned wb_idle;
  int unsigned rd_idle;
  int unsigned rounds;
  real holder_mean;
  bit error;

  watchdog_limit = 400000;
  reset_dut(16);
  wait_ready(ready);
  setup_domain(1, 0, 0, 2, 0, std_lchunks);
  setup_domain(2, 1, 2, 2, 0, std_lchunks);
  setup_domain(RhVictim, 2, 4, 2, 0, std_lchunks);
  rh_rng = new(seed * 61 + 13);
  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'(rh_role(core));
    cores[core].keep_log = 1'b0;
    cores[core].max_txns = rh_role(core) == 1 ? 16 : (rh_role(core) == RhVictim ? 1 : 8);
  end

  // Place the own lines of domains 2 and 3 in the LLC
  foreach (cores[core]) begin
    if (rh_role(core) == 1) continue;
    cores[core].keep_log = 1'b1;
    for (int unsigned index = 0; index < 4; index++) begin
      do_request(core, ReqRdShared, rh_own_line(core, index), done);
      void'(cores[core].drop(rh_own_line(core, index)));
    end
  end

  // Domain 3 alone, one request at a time: the idle waits
  rh_wb_max = 0;
  rh_rd_max = 0;
  rh_wb_count = 0;
  rh_rd_count = 0;
  rh_wb_bound = 0;
  rh_rd_bound = 0;
  rh_over = 0;
  rh_on = 1'b1;
  rh_measure = 1'b1;
  fork
    rh_watch();
  join_none
  for (int unsigned round = 0; round < 8; round++) begin
    for (int unsigned index = 0; index < 4; index++) begin
      do_request(0, ReqRdUnique, rh_own_line(0, index), done);
      tick(80);
      do_request(0, ReqWriteback, rh_own_line(0, index), done);
    end
  end
  wb_idle = rh_wb_max;
  rd_idle = rh_rd_max;
  expect_true(rh_wb_count == 32 && rh_rd_count == 32, $sformatf(
              "idle waits measured for %0d write-backs and %0d reads", rh_wb_count, rh_rd_count));
  rh_wb_bound = RhIdleWriteback + RhQueueAhead + (2 * RhVictimOpen - 1);
  rh_rd_bound = RhIdleRead + RhQueueAhead + booking_issue_term();
  tb_info($sformatf("domain %0d alone: WB_PULL %0d and first issue %0d cycles after the request; bounds %0d and %0d",
                    RhVictim, wb_idle, rd_idle, rh_wb_bound, rh_rd_bound));
  $display("MEASURE reserved_idle_writeback_wait %0d %0d", wb_idle, RhIdleWriteback);
  $display("MEASURE reserved_idle_read_issue_wait %0d %0d", rd_idle, RhIdleRead);

  // A slower idle path fails here rather than widening the bounds
  expect_true(wb_idle <= RhIdleWriteback, $sformatf(
              "domain %0d alone: WB_PULL %0d cycles after the request, at most %0d allowed",
              RhVictim, wb_idle, RhIdleWriteback));
  expect_true(rd_idle <= RhIdleRead, $sformatf(
              "domain %0d alone: first issue %0d cycles after the request, at most %0d allowed",
              RhVictim, rd_idle, RhIdleRead));
  foreach (cores[core]) begin
    cores[core].keep_log = 1'b0;
    if (rh_role(core) == RhVictim) cores[core].max_txns = RhVictimOpen;
  end

  // Reservations of the three domains, and the pool kept full
  rh_reserve[1] = 0;
  rh_reserve[2] = 0;
  rh_reserve[RhVictim] = 0;
  rh_reserve[4] = 0;
  rh_reserve_writes('{RhVictim, 1, 2}, '{RhReserve, 8, 2});
  memory.latency = 600;
  rh_wb_max = 0;
  rh_rd_max = 0;
  rh_wb_count = 0;
  rh_rd_count = 0;
  rh_wb_waits.delete();
  rh_holder_wait = 0;
  rh_holder_count = 0;
  fork
    rh_run_traffic();
  join_none
  tick(3000);

  // Lower and raise the other domains' reservations
  rounds = 0;
  while (rounds < 40) begin
    rh_change();
    tick(100 + rh_rng.below(300));
    rounds++;
  end
  rh_on = 1'b0;
  rh_measure = 1'b0;

  // Give domains 1 and 2 their first reservations back, so that their requests drain
  rh_reserve_writes('{4, 1, 2}, '{0, 0, 0});
  rh_reserve_writes('{1, 2}, '{8, 2});
  memory.latency = 80;
  wait_idle(40000);
  foreach (cores[core]) cores[core].keep_log = 1'b1;

  holder_mean = rh_holder_count == 0 ? 0.0 : real'(rh_holder_wait) / real'(rh_holder_count);
  tb_info($sformatf(
          "%0d reservation changes; domain %0d: %0d write-backs (longest wait %0d, bound %0d), %0d reads (longest %0d, bound %0d); domain 1 waited %0.1f cycles for its first issue on average over %0d reads",
          rounds, RhVictim, rh_wb_count, rh_wb_max, rh_wb_bound, rh_rd_count, rh_rd_max, rh_rd_bound,
          holder_mean, rh_holder_count));
  tb_info($sformatf("domain %0d write-backs by wait in cycles: %p", RhVictim, rh_wb_waits));
  $display("MEASURE reserved_writeback_wait_max %0d %0d", rh_wb_max, rh_wb_bound);
  $display("MEASURE reserved_read_issue_wait_max %0d %0d", rh_rd_max, rh_rd_bound);
  expect_true(rh_wb_count > 200 && rh_rd_count > 200, $sformatf(
              "domain %0d sent %0d write-backs and %0d reads beside the others", RhVictim,
              rh_wb_count, rh_rd_count));
  expect_true(holder_mean > 100.0, $sformatf(
              "the pool was exhausted: domain 1 waited %0.1f cycles on average for a tracker",
              holder_mean));
  expect_true(rh_over == 0, $sformatf("%0d requests of domain %0d waited past the bound", rh_over,
                                      RhVictim));
  report_hit_latency();
  report_model();
endtask

task automatic run_tracker_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "invalidate_all_sharers": test_invalidate_all_sharers();
    "reservation_change_latency": test_reservation_change_latency();
    "reservation_hold": test_reservation_hold();
    default: found = 1'b0;
  endcase
endtask
