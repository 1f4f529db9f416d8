// Issue hold tests

function automatic bit hold_is_pass(obs_t obs);
  return obs.issue_valid && obs.issue_kind != PopNone;
endfunction

// Passes of one domain in adjacent cycles, counted over the whole test
bit hold_watch_on;
int unsigned hold_adjacent;
int unsigned hold_watched;

task automatic hold_watch();
  bit previous;
  int unsigned previous_domain;
  previous = 1'b0;
  previous_domain = 0;
  while (hold_watch_on) begin
    tick(1);
    if (!rst_ni) begin
      previous = 1'b0;
      continue;
    end
    if (hold_is_pass(obs_o)) begin
      hold_watched++;
      if (previous && previous_domain == int'(obs_o.issue_domain)) begin
        if (hold_adjacent < 5)
          tb_info($sformatf("domain %0d issued passes in two adjacent cycles (core %0d txn %0d)",
                            obs_o.issue_domain, obs_o.issue_core, obs_o.issue_txn));
        hold_adjacent++;
      end
      previous_domain = int'(obs_o.issue_domain);
    end
    previous = hold_is_pass(obs_o);
  end
endtask

task automatic hold_watch_start();
  hold_adjacent = 0;
  hold_watched = 0;
  hold_watch_on = 1'b1;
  fork
    hold_watch();
  join_none
endtask

task automatic hold_watch_check();
  hold_watch_on = 1'b0;
  tick(2);
  $display("MEASURE same_domain_adjacent_passes %0d 0", hold_adjacent);
  expect_true(hold_watched > 0, "passes seen on the observation port");
  expect_true(hold_adjacent == 0, $sformatf(
              "%0d of %0d passes issued in the cycle after a pass of their own domain",
              hold_adjacent, hold_watched));
endtask

// One domain alone: the all-hit mix of all_hit_mix from every core, on 32 lines in 32 sets

localparam int unsigned HoldFrames = 500;

task automatic test_hold_single_domain();
  int unsigned passes;
  int unsigned read_passes;
  int unsigned writeback_passes;
  int unsigned adjacent;
  int unsigned floor_passes;
  int unsigned ceiling_passes;
  int unsigned hits;
  bit previous;
  real rate;

  watchdog_limit = 300000;
  start_block(1);
  hold_watch_start();
  traffic_domains = 1;
  all_hit_lines = 32 / NumCores;
  foreach (cores[core]) cores[core].keep_log = 1'b0;

  // Place every line: each read once and written back
  traffic_mix = MixAllHit;
  traffic_percent = 100;
  traffic_issued = 0;
  traffic_limit = NumCores * all_hit_lines * 2;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(10);
  traffic_on = 1'b0;
  wait_idle(20000);
  tb_info($sformatf("%0d lines of domain 1 placed in the LLC", NumCores * all_hit_lines));

  // Count whole frames in steady state. A pass waits in every cycle, so the hold leaves the
  // domain exactly slots 0, 2, 4 and 6 of each frame.
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  tick(1000);
  mesh.clear_measure();
  hits = mesh.hits;
  passes = 0;
  read_passes = 0;
  writeback_passes = 0;
  adjacent = 0;
  previous = hold_is_pass(obs_o);
  repeat (8 * HoldFrames) begin
    tick(1);
    if (hold_is_pass(obs_o)) begin
      passes++;
      if (obs_o.issue_req == ReqWriteback) writeback_passes++;
      else read_passes++;
      if (previous) adjacent++;
    end
    previous = hold_is_pass(obs_o);
  end
  traffic_on = 1'b0;
  hits = mesh.hits - hits;
  wait_idle(20000);

  rate = real'(passes) / real'(8 * HoldFrames);
  ceiling_passes = 4 * HoldFrames;
  floor_passes = 4 * HoldFrames;
  tb_info($sformatf("%0d passes in %0d cycles: %0d of reads, %0d of write-backs, %0d read hits",
                    passes, 8 * HoldFrames, read_passes, writeback_passes, hits));
  $display("MEASURE single_domain_lookups_per_cycle %0.3f 0.5", rate);
  $display("MEASURE single_domain_read_passes_per_cycle %0.3f -",
           real'(read_passes) / real'(8 * HoldFrames));
  $display("MEASURE single_domain_writeback_passes_per_cycle %0.3f -",
           real'(writeback_passes) / real'(8 * HoldFrames));
  expect_true(passes <= ceiling_passes, $sformatf(
              "%0d passes of one domain in %0d frames, at most %0d", passes, HoldFrames,
              ceiling_passes));
  expect_true(passes >= floor_passes, $sformatf(
              "%0d passes of one domain in %0d frames, at least %0d", passes, HoldFrames,
              floor_passes));
  expect_true(adjacent == 0, $sformatf("%0d passes in the cycle after another pass", adjacent));
  expect_true(read_passes > 0 && writeback_passes > 0 &&
              read_passes <= 2 * writeback_passes && writeback_passes <= 2 * read_passes,
              $sformatf("reads and write-backs in about equal shares (%0d and %0d)", read_passes,
                        writeback_passes));
  expect_true(hits >= HoldFrames, $sformatf("%0d read hits in the window", hits));
  expect_true(mesh.reads_disturbed == 0 || mesh.misses_done == 0, "no miss in the all-hit mix");
  hold_watch_check();
  report_hit_latency();
endtask

// Two runs of domains A and B. A's lines share the chunk offset in one run and differ in it in
// the other, and B's traffic is the same in both, so B must see the same block at its ports.

localparam int unsigned HoldDomainA = 1;
localparam int unsigned HoldDomainB = 2;
localparam int unsigned HoldCoresA = 4;
localparam int unsigned HoldOffset = 5;
localparam int unsigned HoldSteps = 1440;
localparam int unsigned HoldStepGap = 4;
localparam int unsigned HoldTrafficCycles = HoldSteps * HoldStepGap + 200;
localparam int unsigned HoldRecordCycles = HoldTrafficCycles + 1500;
localparam int unsigned HoldStartCycles = 3000;

rl_tb_rng hold_b_rng;

// A's line n (0 to 7). Unfolded, A has column 0 of chunks 0 and 1 and its logical chunks
// alternate between them; folded, A has columns 0 and 1 of chunk 0 and logical chunks 0 and 1
// both map there.
function automatic line_addr_t hold_line_a(bit folded, bit same, int unsigned n);
  int unsigned offset;
  offset = same ? HoldOffset : (HoldOffset + n) % TbCfg.BlockSets;
  if (folded) return tb_addr(HoldDomainA, n % 2, offset, 1 + n / 2);
  return tb_addr(HoldDomainA, n % 4, offset, 1 + n / 4);
endfunction

// B's line k: the first ones in the physical sets of A's same-offset lines, as many as B's
// ways there hold, the rest at other offsets
function automatic line_addr_t hold_line_b(bit folded, int unsigned k);
  int unsigned shared;
  int unsigned rest;
  shared = folded ? 16 : 24;
  if (k < shared) return tb_addr(HoldDomainB, k % 4, HoldOffset, 1 + k / 4);
  rest = k - shared;
  return tb_addr(HoldDomainB, rest % 4, HoldOffset + 1 + (rest / 4) % 10, 1 + rest / 40);
endfunction

function automatic bit hold_is_a(int unsigned core);
  return core < HoldCoresA;
endfunction

task automatic hold_give(tbl_sel_e sel, int unsigned chunk, int unsigned column,
                         int unsigned domain);
  table_write_ok(sel, 0, chunk, column, owner_value(1'b0, domain), "owner");
endtask

// Fresh block, memory and partitions, the same in every run
task automatic hold_partition(bit folded, output longint unsigned ready_at);
  longint unsigned ready;

  reset_dut(16);
  memory.mem.delete();
  memory.read_log.delete();
  memory.write_log.delete();
  memory.read_done_log.delete();
  memory.read_done_backlog.delete();
  model.latest.delete();
  model.mem_version.delete();
  model.lost.delete();
  wait_ready(ready);
  ready_at = tb_cycle;

  for (int unsigned chunk = 0; chunk < 2; chunk++) begin
    for (int unsigned column = 0; column < NumColumns; column++) begin
      int unsigned domain;
      if (folded) domain = (chunk == 0 && column < 2) ? HoldDomainA : HoldDomainB;
      else domain = column == 0 ? HoldDomainA : HoldDomainB;
      hold_give(TblLlcOwner, chunk, column, domain);
      hold_give(TblSfOwner, chunk, column, domain);
    end
  end
  for (int unsigned lchunk = 0; lchunk < 4; lchunk++) begin
    int unsigned chunk;
    chunk = folded ? 0 : lchunk % 2;
    if (!folded || lchunk < 2) begin
      table_write_ok(TblLlcMap, 0, lchunk, 0, map_value(chunk, 0, 1'b1, HoldDomainA), "A map");
      table_write_ok(TblSfMap, 0, lchunk, 0, map_value(chunk, 0, 1'b1, HoldDomainA), "A map");
    end
    table_write_ok(TblLlcMap, 1, lchunk, 0, map_value(lchunk % 2, 0, 1'b1, HoldDomainB), "B map");
    table_write_ok(TblSfMap, 1, lchunk, 0, map_value(lchunk % 2, 0, 1'b1, HoldDomainB), "B map");
  end
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, HoldDomainA), "A CAM");
  table_write_ok(TblCam, 1, 0, 0, cam_value(1'b1, HoldDomainB), "B CAM");
  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'(hold_is_a(core) ? HoldDomainA : HoldDomainB);
    cores[core].keep_log = 1'b0;
  end
endtask

// Each core reads its two lines once and writes them back, so every later access hits
task automatic hold_place_lines(bit folded, bit same);
  line_addr_t addr;
  foreach (cores[core]) begin
    for (int unsigned index = 0; index < 2; index++) begin
      if (hold_is_a(core)) addr = hold_line_a(folded, same, 2 * core + index);
      else addr = hold_line_b(folded, 2 * (core - HoldCoresA) + index);
      if (cores[core].issue(ReqRdUnique, addr) < 0)
        fail_now($sformatf("core %0d could not read %s", core, addr_str(addr)));
    end
  end
  wait_idle(20000);
  foreach (cores[core]) begin
    while (cores[core].pick_line(MesiM, addr)) void'(cores[core].issue(ReqWriteback, addr));
  end
  wait_idle(20000);
endtask

// A's fixed sequence: core step % 4 every HoldStepGap cycles, taking its two lines unique in
// turn and writing them back in turn. A step waits while its core cannot send it yet.
task automatic hold_run_a(bit folded, bit same, longint unsigned start, output int unsigned sent,
                          output int unsigned late);
  sent = 0;
  late = 0;
  for (int unsigned step = 0; step < HoldSteps; step++) begin
    int unsigned core;
    int unsigned round;
    line_addr_t addr;
    req_op_e op;
    core  = step % HoldCoresA;
    round = step / HoldCoresA;
    op    = round % 4 < 2 ? ReqRdUnique : ReqWriteback;
    addr  = hold_line_a(folded, same, 2 * core + round % 2);
    while (tb_cycle < start + step * HoldStepGap) tick(1);
    while (!cores[core].can_issue(op, addr) && tb_cycle < start + HoldTrafficCycles) tick(1);
    if (tb_cycle >= start + HoldTrafficCycles) break;
    if (tb_cycle > start + step * HoldStepGap) late++;
    void'(cores[core].issue(op, addr));
    sent++;
  end
endtask

// B's cores read their own lines, store and write them back, at 70 % of cycles each
task automatic hold_run_b(bit folded, longint unsigned start, output int unsigned sent);
  sent = 0;
  while (tb_cycle < start + HoldTrafficCycles) begin
    for (int unsigned core = HoldCoresA; core < NumCores; core++) begin
      rl_tb_core  l2;
      line_addr_t addr;
      l2 = cores[core];
      if (!hold_b_rng.chance(70)) continue;
      if (l2.pick_line(MesiE, addr)) void'(l2.store(addr));
      if (l2.pick_line(MesiM, addr)) begin
        if (l2.issue(ReqWriteback, addr) >= 0) sent++;
        continue;
      end
      for (int unsigned index = 0; index < 2; index++) begin
        addr = hold_line_b(folded, 2 * (core - HoldCoresA) + index);
        if (l2.can_issue(ReqRdUnique, addr)) begin
          void'(l2.issue(hold_b_rng.chance(50) ? ReqRdShared : ReqRdUnique, addr));
          sent++;
          break;
        end
      end
    end
    tick(1);
  end
endtask

// Record what each domain sees at the ports, by cycle from the start. B's record holds its
// lines and data. A's record leaves out the addresses and the data, which differ by design.
task automatic hold_record(longint unsigned start, output string a_log[$], output string b_log[$],
                           output int unsigned b_after_a, output int unsigned b_after_a_set,
                           output int unsigned a_pairs, output int unsigned a_pairs_offset,
                           output int unsigned a_memory_reads);
  line_addr_t lines[int unsigned];
  bit previous_a;
  line_addr_t previous_line;
  int unsigned previous_set;
  bit previous_known;
  a_log.delete();
  b_log.delete();
  b_after_a = 0;
  b_after_a_set = 0;
  a_pairs = 0;
  a_pairs_offset = 0;
  a_memory_reads = 0;
  previous_a = 1'b0;
  previous_known = 1'b0;
  previous_line = '0;
  previous_set = 0;
  while (tb_cycle < start + HoldRecordCycles) begin
    longint unsigned at;
    tick(1);
    at = tb_cycle - start;
    if (req_valid_i) begin
      lines[int'(req_flit_i.core) * 256 + int'(req_flit_i.txn)] = req_flit_i.addr;
      if (hold_is_a(req_flit_i.core))
        a_log.push_back($sformatf("%0d request %s core %0d txn %0d", at, req_str(req_flit_i.op),
                                  req_flit_i.core, req_flit_i.txn));
      else
        b_log.push_back($sformatf("%0d request %s %s core %0d txn %0d", at,
                                  req_str(req_flit_i.op), addr_str(req_flit_i.addr),
                                  req_flit_i.core, req_flit_i.txn));
    end
    if (hold_is_pass(obs_o)) begin
      int unsigned key;
      int unsigned set;
      bit known;
      string pass;
      key = int'(obs_o.issue_core) * 256 + int'(obs_o.issue_txn);
      known = lines.exists(key) &&
          model.llc_set_of(int'(obs_o.issue_domain), lines[key], set);
      pass = $sformatf("%0d pass %0d %s core %0d txn %0d first %0d", at, obs_o.issue_kind,
                       req_str(obs_o.issue_req), obs_o.issue_core, obs_o.issue_txn,
                       obs_o.issue_first);
      if (obs_o.issue_domain == HoldDomainA) begin
        a_log.push_back(pass);
        if (known && previous_known) begin
          a_pairs++;
          if (lines[key][OffsetBits-1:0] == previous_line[OffsetBits-1:0]) a_pairs_offset++;
        end
        previous_known = known;
        if (known) previous_line = lines[key];
      end else begin
        b_log.push_back(pass);
        if (previous_a) begin
          b_after_a++;
          if (known && previous_set == set) b_after_a_set++;
        end
      end
      previous_a = obs_o.issue_domain == HoldDomainA;
      if (previous_a && known) previous_set = set;
      else if (previous_a) previous_set = '1;
    end else begin
      previous_a = 1'b0;
    end
    if (cmp_valid_o) begin
      string flit;
      flit = $sformatf("%0d completion %0d core %0d txn %0d home %0d state %0d", at,
                       cmp_flit_o.op, cmp_flit_o.core, cmp_flit_o.txn, cmp_flit_o.home_id,
                       cmp_flit_o.state);
      if (hold_is_a(cmp_flit_o.core)) a_log.push_back(flit);
      else b_log.push_back(flit);
    end
    if (dout_valid_o) begin
      if (hold_is_a(dout_flit_o.core))
        a_log.push_back($sformatf("%0d data beat %0d core %0d txn %0d home %0d state %0d", at,
                                  dout_flit_o.beat, dout_flit_o.core, dout_flit_o.txn,
                                  dout_flit_o.home_id, dout_flit_o.state));
      else
        b_log.push_back($sformatf("%0d data beat %0d core %0d txn %0d home %0d state %0d poison %0d %h",
                                  at, dout_flit_o.beat, dout_flit_o.core, dout_flit_o.txn,
                                  dout_flit_o.home_id, dout_flit_o.state, dout_flit_o.poison,
                                  dout_flit_o.data));
    end
    if (snp_valid_o) begin
      if (hold_is_a(snp_flit_o.core))
        a_log.push_back($sformatf("%0d snoop %0d core %0d", at, snp_flit_o.op, snp_flit_o.core));
      else
        b_log.push_back($sformatf("%0d snoop %0d %s core %0d home %0d", at, snp_flit_o.op,
                                  addr_str(snp_flit_o.addr), snp_flit_o.core,
                                  snp_flit_o.home_id));
    end
    if (din_valid_i && !hold_is_a(din_flit_i.core))
      b_log.push_back($sformatf("%0d data in beat %0d core %0d home %0d", at, din_flit_i.beat,
                                din_flit_i.core, din_flit_i.home_id));
    if (axi_req_o.ar_valid && axi_rsp_i.ar_ready) begin
      line_addr_t addr;
      addr = axi_req_o.ar.addr[PaWidth-1:LineOffsetWidth];
      if (is_domain_line(addr, HoldDomainA)) a_memory_reads++;
      else b_log.push_back($sformatf("%0d memory read %s", at, addr_str(addr)));
    end
    if (axi_req_o.aw_valid && axi_rsp_i.aw_ready) begin
      line_addr_t addr;
      addr = axi_req_o.aw.addr[PaWidth-1:LineOffsetWidth];
      if (!is_domain_line(addr, HoldDomainA))
        b_log.push_back($sformatf("%0d memory write %s", at, addr_str(addr)));
      else a_log.push_back($sformatf("%0d memory write", at));
    end
  end
endtask

// One run: partitions, lines placed, then A's sequence beside B's traffic from a fixed cycle
// after the sweep, with every generator seeded alike
task automatic hold_run(bit folded, bit same, output string a_log[$], output string b_log[$]);
  longint unsigned ready_at;
  longint unsigned start;
  int unsigned a_sent;
  int unsigned a_late;
  int unsigned b_sent;
  int unsigned b_after_a;
  int unsigned b_after_a_set;
  int unsigned a_pairs;
  int unsigned a_pairs_offset;
  int unsigned a_memory_reads;
  string label;
  string name;

  // Name the run with string variables, so that both simulators print the same words
  if (folded) begin
    label = "one folded chunk";
    name  = "folded";
  end else begin
    label = "two chunks";
    name  = "unfolded";
  end
  if (same) begin
    label = {label, ", one offset"};
    name  = {name, "_same"};
  end else begin
    label = {label, ", different offsets"};
    name  = {name, "_other"};
  end
  hold_partition(folded, ready_at);
  hold_place_lines(folded, same);
  start = ready_at + HoldStartCycles;
  if (tb_cycle >= start)
    fail_now($sformatf("%s: lines placed only %0d cycles after the sweep", label,
                       tb_cycle - ready_at));
  while (tb_cycle < start - 1) tick(1);

  foreach (cores[core]) begin
    cores[core].rng = new(seed * 7919 + core + 500);
    cores[core].next_txn = 0;
  end
  mesh.rng = new(seed * 31 + 5);
  mesh.rr_req = 0;
  mesh.rr_rsp = 0;
  mesh.rr_din = 0;
  memory.rng = new(seed * 131 + 17);
  hold_b_rng = new(seed * 313 + 23);
  tick(1);

  fork
    hold_run_a(folded, same, start, a_sent, a_late);
    hold_run_b(folded, start, b_sent);
    hold_record(start, a_log, b_log, b_after_a, b_after_a_set, a_pairs, a_pairs_offset,
                a_memory_reads);
  join
  wait_idle(20000);

  tb_info($sformatf("%s: A sent %0d steps (%0d late), B sent %0d requests", label, a_sent,
                    a_late, b_sent));
  tb_info($sformatf("%s: %0d of A's %0d pairs of consecutive passes share the chunk offset",
                    label, a_pairs_offset, a_pairs));
  tb_info($sformatf("%s: %0d passes of B right after a pass of A, %0d of them in A's set",
                    label, b_after_a, b_after_a_set));
  $display("MEASURE address_independent_b_after_a_%s %0d 100", name, b_after_a);
  if (same) $display("MEASURE address_independent_b_after_a_same_set_%s %0d 50", name, b_after_a_set);
  expect_true(a_sent >= HoldSteps / 2, $sformatf("%s: A sent %0d of its %0d steps", label,
                                                 a_sent, HoldSteps));
  expect_true(a_memory_reads == 0, $sformatf("%s: A's accesses all hit (%0d memory reads)",
                                             label, a_memory_reads));
  expect_true(b_after_a >= 100, $sformatf("%s: %0d passes of B right after a pass of A", label,
                                          b_after_a));
  if (same)
    expect_true(b_after_a_set >= 50, $sformatf(
                "%s: %0d passes of B right after a pass of A in the same set", label,
                b_after_a_set));
  else
    expect_true(a_pairs_offset * 10 <= a_pairs, $sformatf(
                "%s: %0d of A's %0d consecutive passes share the chunk offset", label,
                a_pairs_offset, a_pairs));
endtask

function automatic void hold_compare(string label, string what, string first[$],
                                     string second[$]);
  int unsigned differ;
  differ = 0;
  foreach (first[index]) begin
    if (index >= second.size()) break;
    if (first[index] != second[index]) begin
      if (differ == 0)
        tb_error($sformatf("%s: %s differ at event %0d: \"%s\" against \"%s\"", label, what,
                           index, first[index], second[index]));
      differ++;
    end
  end
  tb_info($sformatf("%s: %s hold %0d and %0d events, %0d differ", label, what, first.size(),
                    second.size(), differ));
  expect_true(first.size() == second.size(), $sformatf(
              "%s: %s hold %0d and %0d events", label, what, first.size(), second.size()));
  expect_true(differ == 0, $sformatf("%s: %0d events of %s differ", label, differ, what));
endfunction

task automatic test_hold_address_independent();
  string a_same[$];
  string b_same[$];
  string a_other[$];
  string b_other[$];

  watchdog_limit = 400000;
  hold_watch_start();
  for (int unsigned folded = 0; folded < 2; folded++) begin
    string label;
    string name;
    if (folded) begin
      label = "one folded chunk";
      name  = "folded";
    end else begin
      label = "two chunks";
      name  = "unfolded";
    end
    hold_run(folded, 1'b1, a_same, b_same);
    hold_run(folded, 1'b0, a_other, b_other);
    $display("MEASURE address_independent_b_events_%s %0d -", name, b_same.size());
    hold_compare(label, "B's ports", b_same, b_other);
    hold_compare(label, "A's timing", a_same, a_other);
  end
  hold_watch_check();
  report_hit_latency();
endtask

// Trackers of one domain beside other domains' traffic, and a flush of that domain

localparam int unsigned TurnDomain = 1;
localparam int unsigned TurnTrackers = 3;
localparam int unsigned TurnLines = 8;
localparam int unsigned TurnPause = 12;
localparam int unsigned TurnCycles = 9000;
localparam int unsigned TurnOthersOpen = 44;

// Idle delays that the ready cycle of a first pass takes: request credit to first pass, and
// second pulled beat to the write-back pass
localparam int unsigned TurnCreditToPass = 2;
localparam int unsigned TurnPullToPass = 4;

typedef struct {
  int unsigned     core;
  int unsigned     txn;
  int unsigned     domain;
  req_op_e         op;
  longint unsigned arrival;
  longint unsigned taken;
  int              home;
  longint unsigned pulled;
  int unsigned     passes;
} turn_req_t;

typedef struct {
  longint unsigned cycle;
  int              req;
  pipe_kind_e      kind;
  bit              first;
} turn_pass_t;

turn_req_t turn_reqs[$];
turn_pass_t turn_passes[$];
longint unsigned turn_credits[$];
int unsigned turn_open[int unsigned];
int unsigned turn_pull[int unsigned];
int unsigned turn_unknown;
bit turn_on;

// Reads and upgrades book data-out cycles with their first pass
function automatic bit turn_books(pipe_kind_e kind);
  return kind inside {PopRead, PopUpgrade};
endfunction

function automatic bit turn_is_d(int unsigned core);
  return core % 4 == 0;
endfunction

function automatic int unsigned turn_d_cores();
  return (NumCores + 3) / 4;
endfunction

// The domain's line n (0 to 7), all at one chunk offset, and the core that owns it
function automatic line_addr_t turn_line(int unsigned n);
  return tb_addr(TurnDomain, n % 4, HoldOffset, 1 + n / 4);
endfunction

function automatic int unsigned turn_owner(int unsigned n);
  return 4 * (n % turn_d_cores());
endfunction

function automatic void turn_home(int unsigned core, int unsigned txn, home_id_t home,
                                  bit pull);
  int unsigned key;
  key = core * 256 + txn;
  if (!turn_open.exists(key)) return;
  if (turn_reqs[turn_open[key]].home < 0) turn_reqs[turn_open[key]].home = int'(home);
  if (pull) turn_pull[int'(home)] = turn_open[key];
endfunction

// Note every request, pass, tracker number and pulled beat at the ports
task automatic turn_record();
  while (turn_on) begin
    tick(1);
    if (req_valid_i) begin
      turn_open[int'(req_flit_i.core) * 256 + int'(req_flit_i.txn)] = turn_reqs.size();
      turn_reqs.push_back('{core: req_flit_i.core, txn: req_flit_i.txn,
                            domain: req_flit_i.domain, op: req_flit_i.op, arrival: tb_cycle,
                            taken: 0, home: -1, pulled: 0, passes: 0});
    end
    if (req_credit_o) turn_credits.push_back(tb_cycle);
    if (hold_is_pass(obs_o)) begin
      int unsigned key;
      key = int'(obs_o.issue_core) * 256 + int'(obs_o.issue_txn);
      if (obs_o.issue_kind == PopBinvData) begin
        turn_passes.push_back('{cycle: tb_cycle, req: -1, kind: obs_o.issue_kind,
                                first: obs_o.issue_first});
      end else if (turn_open.exists(key)) begin
        turn_passes.push_back('{cycle: tb_cycle, req: turn_open[key], kind: obs_o.issue_kind,
                                first: obs_o.issue_first &&
                                turn_reqs[turn_open[key]].passes == 0});
        turn_reqs[turn_open[key]].passes++;
      end else begin
        turn_unknown++;
      end
    end
    if (cmp_valid_o)
      turn_home(cmp_flit_o.core, cmp_flit_o.txn, cmp_flit_o.home_id, cmp_flit_o.op == CmpWbPull);
    if (dout_valid_o) turn_home(dout_flit_o.core, dout_flit_o.txn, dout_flit_o.home_id, 1'b0);
    if (din_valid_i && din_flit_i.beat == 1'b1 && turn_pull.exists(int'(din_flit_i.home_id))) begin
      int unsigned index;
      index = turn_pull[int'(din_flit_i.home_id)];
      if (turn_reqs[index].pulled == 0) turn_reqs[index].pulled = tb_cycle;
      turn_pull.delete(int'(din_flit_i.home_id));
    end
  end
endtask

// Every request is eligible for a tracker when it arrives, so the queue hands them out in
// arrival order and returns their credits in that order. Pair each request with its credit and
// give the cycles that it waited beyond the least wait.
function automatic void turn_pair_credits(int unsigned least, output int unsigned most,
                                          output int unsigned unpaired);
  most = 0;
  unpaired = 0;
  foreach (turn_reqs[index]) begin
    if (index >= turn_credits.size() || turn_credits[index] < turn_reqs[index].arrival + least) begin
      unpaired++;
      continue;
    end
    turn_reqs[index].taken = turn_credits[index];
    if (turn_credits[index] - turn_reqs[index].arrival - least > most)
      most = turn_credits[index] - turn_reqs[index].arrival - least;
  end
endfunction

// The domain works on at most TurnTrackers lines at a time: it takes a line, writes it back and
// only then starts another, so its cores never hold more lines than a filter set has ways.
// Each request follows the previous one of its line by TurnPause cycles, so that the previous
// tracker has retired and the new request takes a tracker at once.
bit turn_d_on;

task automatic turn_run_d();
  longint unsigned ready_at[TurnLines];
  bit in_use[TurnLines];
  bit busy[TurnLines];
  int unsigned next;
  foreach (ready_at[n]) begin
    ready_at[n] = 0;
    in_use[n] = 1'b0;
    busy[n] = 1'b0;
  end
  next = 0;
  while (turn_d_on) begin
    int unsigned open;
    open = 0;
    for (int unsigned n = 0; n < TurnLines; n++) begin
      rl_tb_core l2;
      line_addr_t addr;
      l2 = cores[turn_owner(n)];
      addr = turn_line(n);
      if (busy[n] && !l2.line_busy.exists(addr)) begin
        busy[n] = 1'b0;
        ready_at[n] = tb_cycle + TurnPause;
      end

      // Write back a line that its read left in the core, and free a line once it is gone
      if (in_use[n] && !busy[n] && tb_cycle >= ready_at[n]) begin
        if (l2.state_of(addr) == MesiE) void'(l2.store(addr));
        if (l2.state_of(addr) == MesiM) begin
          if (l2.issue(ReqWriteback, addr) >= 0) busy[n] = 1'b1;
        end else if (l2.state_of(addr) == MesiI) begin
          in_use[n] = 1'b0;
        end
      end
      if (in_use[n]) open++;
    end

    // Start another line
    for (int unsigned step = 0; step < TurnLines && open < TurnTrackers; step++) begin
      int unsigned n;
      n = (next + step) % TurnLines;
      if (in_use[n] || tb_cycle < ready_at[n]) continue;
      if (cores[turn_owner(n)].issue(n % 2 == 0 ? ReqRdUnique : ReqRdShared, turn_line(n)) < 0)
        continue;
      in_use[n] = 1'b1;
      busy[n] = 1'b1;
      open++;
      next = n + 1;
    end
    tick(1);
  end
endtask

// Cycles from a request on the link to its first pass, and from the second pulled beat of a
// write-back to its pass, on the idle block: the least of several tries at different phases
task automatic turn_calibrate(output int unsigned to_first, output int unsigned to_writeback,
                            output int unsigned to_credit);
  to_first = '1;
  to_writeback = '1;
  to_credit = '1;
  for (int unsigned tries = 0; tries < 8; tries++) begin
    core_done_t done;
    int unsigned index;
    int unsigned first;
    tick(tries + 1);
    first = turn_passes.size();
    do_request(0, ReqRdUnique, turn_line(0), done);
    expect_true(!done.error && done.state == MesiM, "calibration read granted M");
    tick(TurnPause);
    do_request(0, ReqWriteback, turn_line(0), done);
    tick(TurnPause);
    foreach (turn_reqs[index])
      if (index < turn_credits.size() && turn_credits[index] - turn_reqs[index].arrival < to_credit)
        to_credit = turn_credits[index] - turn_reqs[index].arrival;
    for (int unsigned pass = first; pass < turn_passes.size(); pass++) begin
      turn_req_t request;
      if (turn_passes[pass].req < 0 || !turn_passes[pass].first) continue;
      request = turn_reqs[turn_passes[pass].req];
      if (request.op == ReqWriteback && request.pulled != 0) begin
        if (turn_passes[pass].cycle - request.pulled < to_writeback)
          to_writeback = turn_passes[pass].cycle - request.pulled;
      end else if (request.op != ReqWriteback) begin
        if (turn_passes[pass].cycle - request.arrival < to_first)
          to_first = turn_passes[pass].cycle - request.arrival;
      end
    end
  end
  tb_info($sformatf(
          "idle block: credit %0d cycles after the request, first pass after %0d, write-back pass %0d cycles after its second beat",
          to_credit, to_first, to_writeback));
  expect_true(to_first < 100 && to_writeback < 100 && to_credit < 100,
              "calibration credits and passes seen");
endtask

task automatic test_hold_turn_kept();
  logic [31:0] result;
  logic [31:0] value;
  bit error;
  longint unsigned start;
  int unsigned flush_cycles;
  int unsigned bound;
  int unsigned to_first;
  int unsigned to_writeback;
  int unsigned to_credit;
  int unsigned queue_wait;
  int unsigned unpaired;
  int unsigned checked;
  int unsigned over;
  int unsigned worst;
  longint unsigned worst_wait;
  longint unsigned worst_booking_wait;
  int unsigned held;
  longint unsigned held_worst_wait;
  int unsigned skipped;

  watchdog_limit = 400000;
  start_block(4);
  hold_watch_start();
  reg_write(reg_reserve(TurnDomain), TurnTrackers, error);
  expect_true(!error, "reservation of the domain written");
  traffic_domains = 4;
  all_hit_lines = NumCores > 8 ? 4 : 12;
  foreach (cores[core]) begin
    if (turn_is_d(core)) traffic_skip[core] = 1'b1;
    else cores[core].keep_log = 1'b0;
  end

  // Place the lines of every domain
  for (int unsigned n = 0; n < TurnLines; n++) begin
    core_done_t done;
    do_request(turn_owner(n), ReqRdUnique, turn_line(n), done);
    do_request(turn_owner(n), ReqWriteback, turn_line(n), done);
  end
  traffic_mix = MixAllHit;
  traffic_percent = 100;
  traffic_issued = 0;
  traffic_limit = (NumCores - turn_d_cores()) * all_hit_lines * 2;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(10);
  traffic_on = 1'b0;
  wait_idle(20000);

  turn_reqs.delete();
  turn_passes.delete();
  turn_open.delete();
  turn_pull.delete();
  turn_credits.delete();
  turn_unknown = 0;
  turn_on = 1'b1;
  fork
    turn_record();
  join_none
  turn_calibrate(to_first, to_writeback, to_credit);
  $display("MEASURE turn_kept_idle_credit_to_pass %0d %0d", int'(to_first) - int'(to_credit),
           TurnCreditToPass);
  $display("MEASURE turn_kept_idle_pull_to_pass %0d %0d", to_writeback, TurnPullToPass);

  // A slower idle path fails here rather than moving the ready cycles later
  expect_true(int'(to_first) - int'(to_credit) <= int'(TurnCreditToPass), $sformatf(
              "idle block: first pass %0d cycles after the request credit, at most %0d allowed",
              int'(to_first) - int'(to_credit), TurnCreditToPass));
  expect_true(to_writeback <= TurnPullToPass, $sformatf(
              "idle block: write-back pass %0d cycles after its second beat, at most %0d allowed",
              to_writeback, TurnPullToPass));

  // The other domains keep 44 requests open, so that with the domain's 3 a tracker is always
  // free for the oldest request and the queue never holds one back
  begin
    int unsigned others;
    others = 0;
    foreach (cores[core]) begin
      if (turn_is_d(core)) continue;
      cores[core].max_txns = TurnOthersOpen / (NumCores - turn_d_cores()) +
          (others < TurnOthersOpen % (NumCores - turn_d_cores()) ? 1 : 0);
      others++;
    end
  end
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  turn_d_on = 1'b1;
  fork
    turn_run_d();
  join_none
  tick(TurnCycles);

  push_command(CmdFlushDomain, 1'b0, TurnDomain, 0, 0, 0, 0, 0, error);
  expect_true(!error, "FLUSH_DOMAIN pushed");
  start = tb_cycle;
  wait_result(result);
  flush_cycles = tb_cycle - start;
  expect_true(result[2:0] == CmdOk, $sformatf("FLUSH_DOMAIN status %0d", result[2:0]));
  bound = flush_bound(2, 2, turn_d_cores(), TurnLines);
  $display("MEASURE turn_kept_flush_cycles %0d %0d", flush_cycles, bound);
  expect_true(flush_cycles <= bound, $sformatf(
              "flush took %0d cycles beside the traffic, bound %0d", flush_cycles, bound));
  tick(200);
  traffic_on = 1'b0;
  turn_d_on = 1'b0;
  foreach (cores[core]) cores[core].max_txns = 8;
  wait_idle(20000);
  turn_on = 1'b0;
  tick(2);
  turn_pair_credits(to_credit, queue_wait, unpaired);
  tb_info($sformatf("%0d requests and %0d request credits, a request waited at most %0d cycles for its tracker",
                    turn_reqs.size(), turn_credits.size(), queue_wait));
  expect_true(turn_credits.size() == turn_reqs.size() && unpaired == 0, $sformatf(
              "each of the %0d requests paired with a later credit (%0d credits, %0d unpaired)",
              turn_reqs.size(), turn_credits.size(), unpaired));

  // Each first pass of the domain, from the cycle in which it could first issue
  checked = 0;
  over = 0;
  worst = 0;
  worst_wait = 0;
  worst_booking_wait = 0;
  held = 0;
  held_worst_wait = 0;
  skipped = 0;
  foreach (turn_passes[index]) begin
    turn_pass_t pass;
    turn_req_t request;
    longint unsigned ready;
    longint unsigned waited;
    int unsigned others;
    bit was_held;
    pass = turn_passes[index];
    if (pass.req < 0) continue;
    request = turn_reqs[pass.req];
    if (request.domain != TurnDomain || !pass.first) continue;
    if (request.op == ReqWriteback && request.pulled == 0) begin
      skipped++;
      continue;
    end
    if (request.op != ReqWriteback && request.taken == 0) begin
      skipped++;
      continue;
    end
    ready = request.op == ReqWriteback ? request.pulled + TurnPullToPass
          : request.taken + TurnCreditToPass;
    checked++;
    if (pass.cycle <= ready) continue;
    waited = pass.cycle - ready;
    if (turn_books(pass.kind) && waited > worst_booking_wait) worst_booking_wait = waited;
    if (!turn_books(pass.kind) && waited > worst_wait) worst_wait = waited;

    // Count every other tracker's pass in the wait. The ports show neither room nor the
    // credits that the block holds, so every slot counts, which is stricter than the bound.
    others = 0;
    was_held = 1'b0;
    for (int earlier = index - 1; earlier >= 0; earlier--) begin
      int home;
      if (turn_passes[earlier].cycle < ready) break;
      if (turn_passes[earlier].req < 0) continue;
      if (turn_reqs[turn_passes[earlier].req].domain == TurnDomain &&
          turn_passes[earlier].cycle + 1 < pass.cycle)
        was_held = 1'b1;
      home = turn_reqs[turn_passes[earlier].req].home;
      if (home < 0 || home == request.home) continue;
      others++;
    end
    if (others > worst) worst = others;
    if (was_held) begin
      held++;
      if (waited > held_worst_wait) held_worst_wait = waited;
    end
    if (others > issue_grant_bound()) begin
      if (over < 5)
        tb_info($sformatf(
                "core %0d txn %0d %s (tracker %0d) issued %0d cycles after it could, behind %0d grants of other trackers",
                request.core, request.txn, req_str(request.op), request.home, waited, others));
      over++;
    end
  end
  tb_info($sformatf("%0d first passes of the domain checked, %0d without a seen pull or credit, %0d passes not matched to a request",
                    checked, skipped, turn_unknown));
  tb_info($sformatf("%0d passes of the domain waited through the cycle after a pass of their domain, the longest for %0d cycles",
                    held, held_worst_wait));
  $display("MEASURE turn_kept_most_other_grants %0d %0d", worst, issue_grant_bound());
  $display("MEASURE turn_kept_longest_wait %0d %0d", worst_wait, room_issue_term());
  $display("MEASURE turn_kept_longest_booking_wait %0d %0d", worst_booking_wait,
           booking_issue_term());
  $display("MEASURE turn_kept_held_passes %0d 20", held);
  $display("MEASURE turn_kept_held_longest_wait %0d %0d", held_worst_wait,
           room_issue_term() > booking_issue_term() ? room_issue_term() : booking_issue_term());
  expect_true(checked >= 200, $sformatf("%0d first passes of the domain checked", checked));
  expect_true(over == 0, $sformatf(
              "%0d passes of the domain waited behind more than %0d grants of other trackers",
              over, issue_grant_bound()));
  expect_true(worst_wait <= room_issue_term(), $sformatf(
              "longest wait of a write-back pass of the domain %0d cycles", worst_wait));
  expect_true(worst_booking_wait <= booking_issue_term(), $sformatf(
              "longest wait of a booking pass of the domain %0d cycles", worst_booking_wait));
  expect_true(held >= 20, $sformatf(
              "%0d passes of the domain waited through the cycle after a pass of their domain",
              held));

  // The domain has no slot or blocks left, and its lines read back once it is resident again
  table_read(TblCam, 0, 0, 0, value);
  expect_true(!value[6], $sformatf("CAM entry of domain 1 cleared (0x%0h)", value));
  table_read(TblLlcOwner, 0, 0, 0, value);
  expect_true(value[6], $sformatf("LLC block of domain 1 freed (0x%0h)", value));
  setup_domain(1, 0, 0, 2, 0, std_lchunks);
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  empty_caches();
  final_check(4);
  wait_idle(5000);
  hold_watch_check();
  report_hit_latency();
endtask

task automatic run_hold_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "hold_single_domain": test_hold_single_domain();
    "hold_address_independent": test_hold_address_independent();
    "hold_turn_kept": test_hold_turn_kept();
    default: found = 1'b0;
  endcase
endtask
