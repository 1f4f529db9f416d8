// Same-set passes through the tag pipeline

localparam int unsigned SsOffset = 5;

// Passes that enter the pipeline in consecutive cycles and look up one physical LLC set,
// counted by the kinds of the pair, by pairs of two domains and by pairs of two logical chunks.
// The observation port shows the requester of every pass of a core request, and the line of
// each request is taken from its flit on the request link.
bit ss_on;
line_addr_t ss_line[int unsigned];
int unsigned ss_pairs[string][string];
int unsigned ss_same_domain;
int unsigned ss_cross_domain;
int unsigned ss_cross_chunk;

function automatic string ss_kind(pipe_kind_e kind);
  case (kind)
    PopRead: return "read";
    PopUpgrade: return "upgrade";
    PopWriteback: return "writeback";
    PopFill: return "fill";
    PopSnoopData: return "snoop_data";
    PopSfUpdate: return "filter_update";
    default: return "other";
  endcase
endfunction

function automatic void ss_clear();
  ss_pairs.delete();
  ss_same_domain = 0;
  ss_cross_domain = 0;
  ss_cross_chunk = 0;
endfunction

function automatic int unsigned ss_count(string first, string second);
  if (!ss_pairs.exists(first) || !ss_pairs[first].exists(second)) return 0;
  return ss_pairs[first][second];
endfunction

// Pairs of two kinds in either order
function automatic int unsigned ss_either(string first, string second);
  if (first == second) return ss_count(first, second);
  return ss_count(first, second) + ss_count(second, first);
endfunction

// Pairs with one kind on either side
function automatic int unsigned ss_with(string kind);
  int unsigned total;
  total = 0;
  foreach (ss_pairs[first]) begin
    foreach (ss_pairs[first][second]) begin
      if (first == kind || second == kind) total += ss_pairs[first][second];
    end
  end
  return total;
endfunction

task automatic ss_watch();
  bit previous;
  int unsigned previous_set;
  int unsigned previous_domain;
  int unsigned previous_chunk;
  string previous_kind;
  previous = 1'b0;
  while (ss_on) begin
    int unsigned key;
    int unsigned set;
    int unsigned domain;
    bit known;
    tick(1);
    if (req_valid_i) ss_line[int'(req_flit_i.core) * 256 + int'(req_flit_i.txn)] = req_flit_i.addr;
    known = 1'b0;
    if (obs_o.issue_valid) begin
      key = int'(obs_o.issue_core) * 256 + int'(obs_o.issue_txn);
      domain = int'(obs_o.issue_domain);
      if (ss_line.exists(key) && ss_kind(obs_o.issue_kind) != "other")
        known = model.llc_set_of(domain, ss_line[key], set);
    end
    if (known && previous && previous_set == set) begin
      string kind;
      kind = ss_kind(obs_o.issue_kind);
      ss_pairs[previous_kind][kind] = ss_count(previous_kind, kind) + 1;
      if (previous_domain == domain) ss_same_domain++;
      else ss_cross_domain++;
      if (previous_domain == domain && previous_chunk != model.llc_lchunk(ss_line[key]))
        ss_cross_chunk++;
    end
    previous = known;
    if (known) begin
      previous_set = set;
      previous_domain = domain;
      previous_chunk = model.llc_lchunk(ss_line[key]);
      previous_kind = ss_kind(obs_o.issue_kind);
    end
  end
endtask

task automatic ss_start_watch();
  ss_clear();
  ss_on = 1'b1;
  fork
    ss_watch();
  join_none
endtask

function automatic void ss_report(string label);
  string kinds;
  kinds = "";
  foreach (ss_pairs[first])
    foreach (ss_pairs[first][second])
      kinds = {kinds, $sformatf(" %s-%s %0d", first, second, ss_pairs[first][second])};
  tb_info($sformatf("%s: %0d same-set pairs of one domain, %0d of two domains, %0d of two logical chunks; by kind:%s",
                    label, ss_same_domain, ss_cross_domain, ss_cross_chunk, kinds));
endfunction

// Random requests of every core on a pool, until the cores have sent a number of them
task automatic ss_traffic(int unsigned percent, int unsigned requests);
  traffic_mix = MixRandom;
  traffic_percent = percent;
  traffic_issued = 0;
  traffic_limit = requests;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(50);
  traffic_on = 1'b0;
  wait_idle(20000);
endtask

// Give domain 1 two LLC and filter columns of chunk 0 in slot 0, with the listed logical chunks
// mapped there
task automatic ss_two_columns(int unsigned lchunks[$]);
  longint unsigned ready;
  reset_dut(16);
  wait_ready(ready);
  for (int unsigned column = 0; column < 2; column++) begin
    table_write_ok(TblLlcOwner, 0, 0, column, owner_value(1'b0, 1), "LLC owner");
    table_write_ok(TblSfOwner, 0, 0, column, owner_value(1'b0, 1), "filter owner");
  end
  foreach (lchunks[index]) begin
    table_write_ok(TblLlcMap, 0, lchunks[index], 0, map_value(0, 0, 1'b1, 1), "LLC map");
    table_write_ok(TblSfMap, 0, lchunks[index], 0, map_value(0, 0, 1'b1, 1), "filter map");
  end
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);
endtask

// Each core takes its own lines of the pool unique and writes them back, so that the misses
// fill over dirty victims while other cores' write-backs of the set go through the pipeline
bit ss_own_on;
int unsigned ss_own_sent;

task automatic ss_own_traffic(int unsigned requests);
  ss_own_sent = 0;
  while (ss_own_sent < requests) begin
    foreach (cores[core]) begin
      rl_tb_core l2;
      line_addr_t addr;
      int unsigned shares;
      l2 = cores[core];
      if (!traffic_rng.chance(60)) continue;
      if (l2.pick_line(MesiM, addr)) begin
        if (l2.issue(ReqWriteback, addr) >= 0) ss_own_sent++;
        continue;
      end
      shares = (traffic_pool[0].size() + NumCores - 1 - core) / NumCores;
      if (shares == 0) continue;
      addr = traffic_pool[0][core + NumCores * traffic_rng.below(shares)];
      if (l2.issue(ReqRdUnique, addr) >= 0) ss_own_sent++;
    end
    tick(1);
  end
  wait_idle(20000);
endtask

// Passes of one domain back to back to one physical set: read hits among write-backs, misses
// with their fills and dirty victims, and shared reads and upgrades that write the filter and
// the LLC in one set
task automatic test_same_set_back_to_back();
  int unsigned hits;
  int unsigned reads;

  watchdog_limit = 600000;
  ss_two_columns('{0});
  foreach (cores[core]) cores[core].keep_log = 1'b0;
  traffic_domains = 1;
  ss_start_watch();

  // Eight lines in eight ways: hits and write-backs
  traffic_pool[0].delete();
  for (int unsigned tag = 0; tag < 8; tag++) traffic_pool[0].push_back(tb_addr(1, 0, SsOffset, tag));
  ss_traffic(60, 1500);
  ss_report("eight lines");
  hits = mesh.hits;

  // Twelve lines in eight ways: misses, fills over dirty victims, and write-backs that place
  for (int unsigned tag = 8; tag < 12; tag++) traffic_pool[0].push_back(tb_addr(1, 0, SsOffset, tag));
  reads = memory.reads;
  ss_traffic(60, 1500);
  ss_report("twelve lines");

  // Sixteen lines, each core on its own: fills over dirty victims among write-backs
  for (int unsigned tag = 12; tag < 16; tag++) traffic_pool[0].push_back(tb_addr(1, 0, SsOffset, tag));
  ss_own_traffic(1500);
  ss_on = 1'b0;
  tick(2);
  ss_report("sixteen lines, own lines of each core");
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  final_check(1);
  wait_idle(5000);

  $display("MEASURE same_set_read_writeback_pairs %0d 20", ss_either("read", "writeback"));
  $display("MEASURE same_set_fill_writeback_pairs %0d 20", ss_either("fill", "writeback"));
  $display("MEASURE same_set_snoop_data_pairs %0d 5", ss_with("snoop_data"));
  $display("MEASURE same_set_upgrade_pairs %0d 5", ss_with("upgrade"));
  expect_true(hits >= 100, $sformatf("%0d read hits at the fixed latency among eight lines", hits));
  expect_true(memory.reads - reads >= 50, $sformatf("%0d memory reads among twelve lines",
                                                    memory.reads - reads));
  expect_true(ss_either("read", "writeback") >= 20, $sformatf(
              "%0d read and write-back passes back to back in one set",
              ss_either("read", "writeback")));
  expect_true(ss_with("fill") >= 20, $sformatf("%0d fill passes next to another pass of the set",
                                               ss_with("fill")));
  expect_true(ss_either("fill", "writeback") >= 20, $sformatf(
              "%0d fill and write-back passes back to back in one set",
              ss_either("fill", "writeback")));
  expect_true(ss_with("snoop_data") >= 5, $sformatf(
              "%0d snoop-data passes next to another pass of the set", ss_with("snoop_data")));
  expect_true(ss_with("upgrade") >= 5, $sformatf(
              "%0d upgrade passes next to another pass of the set", ss_with("upgrade")));
  report_hit_latency();
  report_model();
endtask

// Two logical chunks of domain 1 folded onto physical chunk 0, read and written alternately at
// the same chunk offset with the same tags, so that only the logical chunk in the stored tag
// tells their lines apart
task automatic test_same_set_folded_chunks();
  core_done_t done;
  line_addr_t first;
  line_addr_t second;
  int unsigned hits;
  int unsigned reads;
  int uids[2];

  watchdog_limit = 600000;
  ss_two_columns('{0, 1});
  ss_start_watch();

  // The second chunk's line misses although the first chunk's line of the same tag is held
  first = tb_addr(1, 0, SsOffset, 3);
  second = tb_addr(1, 1, SsOffset, 3);
  reads = memory.reads;
  do_request(0, ReqRdShared, first, done);
  void'(cores[0].drop(first));
  do_request(1, ReqRdShared, second, done);
  void'(cores[1].drop(second));
  expect_true(memory.reads == reads + 2, $sformatf(
              "each logical chunk's line is read from memory once (%0d reads)", memory.reads - reads));

  // Both hit when each core reads its own line again, the two requests back to back
  hits = mesh.hits;
  reads = memory.reads;
  for (int unsigned round = 0; round < 8; round++) begin
    int unsigned lead;
    lead = round % 2;
    request(lead, ReqRdShared, lead == 0 ? first : second, uids[0]);
    request(1 - lead, ReqRdShared, lead == 0 ? second : first, uids[1]);
    wait_done(lead, uids[0], done);
    void'(cores[lead].drop(done.addr));
    wait_done(1 - lead, uids[1], done);
    void'(cores[1 - lead].drop(done.addr));
  end
  expect_true(mesh.hits == hits + 16 && memory.reads == reads, $sformatf(
              "16 reads of the two lines hit (%0d hits, %0d memory reads)", mesh.hits - hits,
              memory.reads - reads));

  // Even cores work on the first logical chunk and odd cores on the second, six tags each
  foreach (cores[core]) cores[core].keep_log = 1'b0;
  traffic_domains = 2;
  for (int unsigned lchunk = 0; lchunk < 2; lchunk++) begin
    traffic_pool[lchunk].delete();
    for (int unsigned tag = 0; tag < 6; tag++)
      traffic_pool[lchunk].push_back(tb_addr(1, lchunk, SsOffset, tag));
  end
  ss_traffic(60, 3000);
  ss_on = 1'b0;
  tick(2);
  ss_report("folded chunks");
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  final_check(1);
  wait_idle(5000);

  $display("MEASURE same_set_two_chunk_pairs %0d 100", ss_cross_chunk);
  expect_true(ss_cross_chunk >= 100, $sformatf(
              "%0d passes of the two logical chunks back to back in one set", ss_cross_chunk));
  expect_true(mesh.hits >= hits + 100, $sformatf("%0d read hits at the fixed latency",
                                                 mesh.hits - hits));
  report_hit_latency();
  report_model();
endtask

// Domain B's requests on its own lines of A's set, from its cores, at a high rate
bit ss_b_on;

function automatic void ss_b_traffic();
  foreach (cores[core]) begin
    rl_tb_core l2;
    line_addr_t addr;
    int unsigned pick;
    if (core < NiCoresA || !ni_b_rng.chance(70)) continue;
    l2 = cores[core];
    pick = ni_b_rng.below(100);
    if (pick < 50) begin
      addr = ni_pool_b[ni_b_rng.below(ni_pool_b.size())];
      if (l2.issue(ni_b_rng.chance(50) ? ReqRdShared : ReqRdUnique, addr) >= 0) ni_b_sent++;
    end else if (pick < 60) begin
      if (ni_pick(l2, MesiS, ni_b_rng, addr) && l2.issue(ReqUpgrade, addr) >= 0) ni_b_sent++;
    end else if (pick < 85) begin
      if (ni_pick(l2, MesiM, ni_b_rng, addr) && l2.issue(ReqWriteback, addr) >= 0) ni_b_sent++;
    end else if (ni_pick(l2, MesiS, ni_b_rng, addr) || ni_pick(l2, MesiE, ni_b_rng, addr)) begin
      void'(l2.drop(addr));
    end
  end
endfunction

// A's lines, and the writes of them, in the memory logs
function automatic void ss_logs(output line_t writes[$], output line_addr_t reads[$]);
  writes.delete();
  reads.delete();
  foreach (memory.write_log[index]) begin
    line_addr_t addr;
    int unsigned version;
    void'(line_decode(memory.write_log[index], addr, version));
    if (is_domain_line(addr, NiDomainA)) writes.push_back(memory.write_log[index]);
  end
  writes.sort();
  foreach (memory.read_log[index])
    if (is_domain_line(memory.read_log[index], NiDomainA)) reads.push_back(memory.read_log[index]);
endfunction

// Domains A and B share physical chunk 0 in different columns, and both work on lines of one
// set of it. A's fixed trace runs alone and then while B's passes to the set go through the
// pipeline between A's, and A's outcomes must be the same.
task automatic test_same_set_two_domains();
  string alone[$];
  string shared[$];
  line_t writes_alone[$];
  line_t writes_shared[$];
  line_addr_t reads_alone[$];
  line_addr_t reads_shared[$];
  int unsigned steps;
  int unsigned hits;
  int unsigned differ;

  watchdog_limit = 1000000;
  steps = 300;

  // Both pools lie in physical set SsOffset of chunk 0, where A has 4 ways and B 8
  ni_pool_a.delete();
  ni_pool_b.delete();
  for (int unsigned tag = 0; tag < 4; tag++) begin
    ni_pool_a.push_back(tb_addr(NiDomainA, 0, SsOffset, tag));
    ni_pool_a.push_back(tb_addr(NiDomainA, 2, SsOffset, tag));
  end
  for (int unsigned tag = 0; tag < 6; tag++) begin
    ni_pool_b.push_back(tb_addr(NiDomainB, 0, SsOffset, tag));
    ni_pool_b.push_back(tb_addr(NiDomainB, 2, SsOffset, tag));
  end

  // Run 1: A alone
  ni_start(1);
  hits = mesh.hits;
  ss_start_watch();
  ni_run_a(steps, alone);
  ni_drain();
  ss_on = 1'b0;
  tick(2);
  ss_logs(writes_alone, reads_alone);
  tb_info($sformatf("run 1: %0d requests of A, %0d memory reads, %0d lines written", alone.size(),
                    reads_alone.size(), writes_alone.size()));

  // Run 2: A beside B
  ni_start(2);
  ni_b_rng = new(seed * 313 + 19);
  ni_b_sent = 0;
  ss_start_watch();
  ss_b_on = 1'b1;
  fork
    begin
      ni_run_a(steps, shared);
      ss_b_on = 1'b0;
    end
    begin
      while (ss_b_on) begin
        ss_b_traffic();
        tick(1);
      end
    end
  join
  ni_drain();
  ss_on = 1'b0;
  tick(2);
  ss_logs(writes_shared, reads_shared);
  ss_report("A beside B");
  tb_info($sformatf("run 2: %0d requests of A, %0d memory reads, %0d lines written; B sent %0d requests",
                    shared.size(), reads_shared.size(), writes_shared.size(), ni_b_sent));

  $display("MEASURE same_set_two_domain_pairs %0d 100", ss_cross_domain);
  expect_true(ss_cross_domain >= 100, $sformatf(
              "%0d passes of A and B back to back in the shared set", ss_cross_domain));
  expect_true(mesh.hits >= hits + 100, $sformatf("%0d read hits at the fixed latency",
                                                 mesh.hits - hits));
  expect_true(alone.size() == shared.size(), $sformatf(
              "A sent %0d requests alone and %0d beside B", alone.size(), shared.size()));
  differ = 0;
  foreach (alone[index]) begin
    if (index >= shared.size()) break;
    if (alone[index] != shared[index]) begin
      if (differ == 0)
        tb_error($sformatf("A's trace differs: alone \"%s\", beside B \"%s\"", alone[index],
                           shared[index]));
      differ++;
    end
  end
  tb_info($sformatf("%0d of %0d requests of A differ between the runs", differ, alone.size()));
  expect_true(reads_alone == reads_shared, $sformatf(
              "A's memory reads: %0d alone, %0d beside B, same lines in the same order",
              reads_alone.size(), reads_shared.size()));
  expect_true(writes_alone == writes_shared, $sformatf(
              "A's lines written to memory: %0d alone, %0d beside B, same lines and versions",
              writes_alone.size(), writes_shared.size()));
  memory.keep_logs = 1'b0;
  report_hit_latency();
  report_model();
endtask

// Reads of domain 1 in another block of its own during its LLC window: each that no snoop or
// memory read touched must return its first beat at the fixed latency, and no pass may be
// turned back
bit ow_on;
longint unsigned ow_issue[int unsigned];
int unsigned ow_issues[int unsigned];
int unsigned ow_window_passes;
int unsigned ow_hits;
int unsigned ow_hit_min;
int unsigned ow_hit_max;
int unsigned ow_reissued;

task automatic ow_watch();
  while (ow_on) begin
    int unsigned key;
    int unsigned latency;
    line_addr_t addr;
    tick(1);
    if (obs_o.issue_valid && obs_o.llc_blocks_closed && obs_o.issue_domain == 1 &&
        ss_kind(obs_o.issue_kind) != "other")
      ow_window_passes++;
    if (obs_o.issue_valid && obs_o.issue_first && obs_o.issue_domain == 1) begin
      key = int'(obs_o.issue_core) * 256 + int'(obs_o.issue_txn);
      ow_issues[key] = ow_issues.exists(key) ? ow_issues[key] + 1 : 1;
      if (ow_issues[key] > 1) begin
        ow_reissued++;
        tb_error($sformatf("core %0d txn %0d: a pass in the open block was issued again",
                           obs_o.issue_core, obs_o.issue_txn));
      end
      if (obs_o.issue_req != ReqWriteback && obs_o.llc_blocks_closed) ow_issue[key] = tb_cycle - 1;
    end
    if (cmp_valid_o && cmp_flit_o.op != CmpWbPull)
      ow_issues.delete(int'(cmp_flit_o.core) * 256 + int'(cmp_flit_o.txn));
    if (!dout_valid_o || dout_flit_o.beat != 1'b0) continue;
    key = int'(dout_flit_o.core) * 256 + int'(dout_flit_o.txn);
    ow_issues.delete(key);
    if (!ow_issue.exists(key)) continue;
    addr = ss_line[key];
    if (!(model.last_snoop.exists(addr) && model.last_snoop[addr] >= ow_issue[key]) &&
        !(model.last_mem_read.exists(addr) && model.last_mem_read[addr] >= ow_issue[key])) begin
      latency = int'(tb_cycle - ow_issue[key]);
      if (ow_hits == 0 || latency < ow_hit_min) ow_hit_min = latency;
      if (latency > ow_hit_max) ow_hit_max = latency;
      ow_hits++;
      if (latency != SpecHitLatency)
        tb_error($sformatf("core %0d txn %0d %s: read hit during the window after %0d cycles",
                           dout_flit_o.core, dout_flit_o.txn, addr_str(addr), latency));
    end
    ow_issue.delete(key);
  end
endtask

// Domain 1 migrates logical chunk 0 inside chunk 0 while its cores work on logical chunk 1 in
// chunk 1, at every offset and so at the offsets that the window is moving
task automatic test_same_set_own_window();
  longint unsigned ready;
  core_done_t done;
  line_addr_t moved[$];
  int unsigned hits;
  int unsigned reads;
  bit error;

  watchdog_limit = 600000;
  reset_dut(16);
  wait_ready(ready);
  for (int unsigned column = 0; column < 2; column++) begin
    table_write_ok(TblLlcOwner, 0, 0, column, owner_value(1'b0, 1), "LLC owner");
    table_write_ok(TblSfOwner, 0, 0, column, owner_value(1'b0, 1), "filter owner");
  end
  table_write_ok(TblLlcOwner, 0, 1, 0, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblSfOwner, 0, 1, 0, owner_value(1'b0, 1), "filter owner");
  for (int unsigned lchunk = 0; lchunk < 2; lchunk++) begin
    table_write_ok(TblLlcMap, 0, lchunk, 0, map_value(lchunk, 0, 1'b1, 1), "LLC map");
    table_write_ok(TblSfMap, 0, lchunk, 0, map_value(lchunk, 0, 1'b1, 1), "filter map");
  end
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
  reg_write(RegBudgetBase + 4, 32'd4, error);
  expect_true(!error, "budget written");
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  // Lines of logical chunk 0 for the window to move, half of them dirty
  for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++) begin
    for (int unsigned tag = 0; tag < 2; tag++) begin
      moved.push_back(tb_addr(1, 0, offset, tag));
      if (tag == 0) begin
        do_request(0, ReqRdUnique, moved[$], done);
        do_request(0, ReqWriteback, moved[$], done);
      end else begin
        do_request(0, ReqRdShared, moved[$], done);
        void'(cores[0].drop(moved[$]));
      end
    end
  end

  // Logical chunk 1: three tags at every offset, in four ways
  traffic_domains = 1;
  traffic_pool[0].delete();
  for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++)
    for (int unsigned tag = 0; tag < 3; tag++) traffic_pool[0].push_back(tb_addr(1, 1, offset, tag));
  foreach (cores[core]) cores[core].keep_log = 1'b0;
  ss_start_watch();
  ow_window_passes = 0;
  ow_hits = 0;
  ow_reissued = 0;
  ow_issue.delete();
  ow_issues.delete();
  ow_on = 1'b1;
  fork
    ow_watch();
  join_none
  traffic_mix = MixRandom;
  traffic_percent = 60;
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  tick(500);
  migrate_and_measure(1'b0, 0, 0, 1, "own_window");
  tick(200);
  traffic_on = 1'b0;
  wait_idle(20000);
  ow_on = 1'b0;
  ss_on = 1'b0;
  tick(2);
  ss_report("logical chunk 1 around the window");
  tb_info($sformatf("%0d passes of domain 1 during the window, %0d read hits at %0d to %0d cycles",
                    ow_window_passes, ow_hits, ow_hit_min, ow_hit_max));
  foreach (cores[core]) cores[core].keep_log = 1'b1;

  // The moved lines hit in their new column. Core 0 read them before, so the filter lists no
  // other core and no read snoops.
  hits = mesh.hits;
  reads = memory.reads;
  foreach (moved[index]) begin
    do_request(0, ReqRdShared, moved[index], done);
    void'(cores[0].drop(moved[index]));
  end
  expect_true(memory.reads == reads && mesh.hits == hits + moved.size(), $sformatf(
              "the %0d moved lines hit after the window (%0d hits, %0d memory reads)",
              moved.size(), mesh.hits - hits, memory.reads - reads));
  final_check(1);
  wait_idle(5000);

  expect_true(ow_window_passes >= 200, $sformatf("%0d passes of domain 1 during its window",
                                                 ow_window_passes));
  expect_true(ow_hits >= 50, $sformatf("%0d read hits of domain 1 during its window", ow_hits));
  expect_true(ss_same_domain >= 20, $sformatf("%0d same-set pairs in logical chunk 1",
                                              ss_same_domain));
  $display("MEASURE own_window_passes %0d 200", ow_window_passes);
  $display("MEASURE own_window_hits %0d 50", ow_hits);
  $display("MEASURE own_window_hit_latency_min %0d %0d", ow_hit_min, SpecHitLatency);
  $display("MEASURE own_window_hit_latency_max %0d %0d", ow_hit_max, SpecHitLatency);
  report_hit_latency();
  report_model();
endtask

task automatic run_same_set_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "same_set_back_to_back": test_same_set_back_to_back();
    "same_set_folded_chunks": test_same_set_folded_chunks();
    "same_set_two_domains": test_same_set_two_domains();
    "same_set_own_window": test_same_set_own_window();
    default: found = 1'b0;
  endcase
endtask
