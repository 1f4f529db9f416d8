// Fill retention while the shared write buffers are full

// The write-back buffer has 16 entries, and the port shows at most 15 writes open when it is
// full, as wbb_full measures
localparam int unsigned FbWbbFull = 15;
localparam int unsigned FbSlowWrite = 2000;

bit fb_b_on;
int unsigned fb_b_sent;

// Writes of one line in the memory log from an index on
function automatic int unsigned fb_writes_of(line_addr_t addr, int unsigned from);
  int unsigned count;
  count = 0;
  for (int index = from; index < memory.write_log.size(); index++) begin
    line_addr_t got;
    int unsigned version;
    void'(line_decode(memory.write_log[index], got, version));
    if (got == addr) count++;
  end
  return count;
endfunction

function automatic int unsigned fb_reads_of(int unsigned domain, int unsigned from);
  int unsigned count;
  count = 0;
  for (int index = from; index < memory.read_log.size(); index++)
    if (is_domain_line(memory.read_log[index], domain)) count++;
  return count;
endfunction

// Domain B keeps its cores busy with RD_UNIQUE and WRITEBACK, so that its dirty victims and the
// write-backs that replace them hold the write-back buffer and the write queue. Each core reads
// only its own share of the pool, so no read is served by a snoop of another core, and a core
// that holds two modified lines writes one back before it reads again, so B's lines come back to
// the LLC dirty and every miss in B's full sets has a dirty victim. B keeps at most FbBOpen
// requests open, because its passes that wait for buffer room share the room with A's.
localparam int unsigned FbBOpen = 24;

function automatic void fb_b_traffic();
  int unsigned b_cores;
  int unsigned open;
  b_cores = NumCores - NiCoresA;
  open = 0;
  for (int unsigned core = NiCoresA; core < NumCores; core++) open += cores[core].txns.num();
  for (int unsigned core = NiCoresA; core < NumCores; core++) begin
    rl_tb_core l2;
    line_addr_t addr;
    int unsigned held;
    int unsigned share;
    if (open >= FbBOpen) break;
    l2 = cores[core];
    if (!ni_b_rng.chance(40)) continue;
    held = 0;
    foreach (l2.cache[line]) if (l2.cache[line].state == MesiM) held++;
    if ((held >= 2 || ni_b_rng.chance(50)) && ni_pick(l2, MesiM, ni_b_rng, addr)) begin
      if (l2.issue(ReqWriteback, addr) >= 0) begin
        fb_b_sent++;
        open++;
      end
    end else begin
      share = ni_pool_b.size() / b_cores;
      addr = ni_pool_b[(core - NiCoresA) + b_cores * ni_b_rng.below(share)];
      if (l2.issue(ReqRdUnique, addr) >= 0) begin
        fb_b_sent++;
        open++;
      end
    end
  end
endfunction

// Write back B's modified lines, then drop the rest
task automatic fb_b_drain();
  line_addr_t addr;
  while (!ni_b_idle()) tick(1);
  for (int unsigned core = NiCoresA; core < NumCores; core++) begin
    while (cores[core].pick_line(
        MesiI, addr
    )) begin
      if (cores[core].state_of(addr) == MesiM) begin
        while (cores[core].issue(ReqWriteback, addr) < 0) tick(1);
      end else void'(cores[core].drop(addr));
    end
  end
  while (!ni_b_idle()) tick(1);
endtask

// One request of A, recorded with its outcome and the memory reads of A's lines it caused
task automatic fb_a_request(int unsigned core, req_op_e op, line_addr_t addr, string label,
                            inout string entry);
  core_done_t done;
  int unsigned reads;
  int unsigned version;
  reads = memory.read_log.size();
  version = op == ReqWriteback ? cores[core].cache[addr].version : 0;
  do_request(core, op, addr, done);
  if (done.with_data && cores[core].cache.exists(addr)) version = cores[core].cache[addr].version;
  entry = {entry, $sformatf("; %s core %0d %s %s v%0d r%0d", label, core,
                            done.error ? "error" : "ok", mesi_str(done.state), version,
                            fb_reads_of(NiDomainA, reads))};
endtask

// A's trace: each step reads a line from one core, reads it again from another after the
// first dropped it, then takes it unique and writes it back, so every line that A leaves in
// the LLC is dirty and every later miss of its set has a dirty victim
task automatic fb_run_a(int unsigned steps, output string trace[$]);
  rl_tb_rng rng;
  rng = new(seed * 211 + 29);
  trace.delete();
  for (int unsigned step = 0; step < steps; step++) begin
    int unsigned first;
    int unsigned second;
    line_addr_t addr;
    string entry;

    first = rng.below(NiCoresA);
    second = (first + 1) % NiCoresA;
    addr = ni_pool_a[rng.below(ni_pool_a.size())];
    entry = $sformatf("step %0d %s", step, addr_str(addr));
    fb_a_request(first, ReqRdShared, addr, "read", entry);
    void'(cores[first].drop(addr));
    fb_a_request(second, ReqRdShared, addr, "reread", entry);
    void'(cores[second].drop(addr));
    fb_a_request(first, ReqRdUnique, addr, "unique", entry);
    fb_a_request(first, ReqWriteback, addr, "writeback", entry);
    trace.push_back(entry);
    if (step % 25 == 24)
      tb_info($sformatf("A: %0d of %0d steps done, %0d memory writes open", step + 1, steps,
                        memory.writes_open()));
  end
endtask

// A's written lines, sorted, and its memory reads in order
function automatic void fb_logs(output line_t writes[$], output line_addr_t reads[$]);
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

// Fills of A's lines that completed while every write-back buffer entry had a write open
function automatic int unsigned fb_fills_while_full();
  int unsigned count;
  count = 0;
  foreach (memory.read_done_log[index])
    if (is_domain_line(memory.read_done_log[index], NiDomainA) &&
        memory.read_done_backlog[index] >= FbWbbFull)
      count++;
  return count;
endfunction

// A's trace alone and beside B, whose dirty victims and write-backs keep the write-back buffer
// and the write queue full while memory answers writes slowly
task automatic test_noninterference_full_buffers();
  string alone[$];
  string shared[$];
  line_t writes_alone[$];
  line_t writes_shared[$];
  line_addr_t reads_alone[$];
  line_addr_t reads_shared[$];
  int unsigned steps;
  int unsigned full_fills;
  int unsigned differ;

  watchdog_limit = 3000000;
  steps = 120;

  // Give A's requests longer, because B keeps 15 writes open for 2,000 cycles each and A's
  // passes that place a line wait for buffer room beside B's
  request_limit = 30000;
  ni_pool_a.delete();
  ni_pool_b.delete();
  for (int unsigned tag = 0; tag < 4; tag++)
    for (int unsigned lchunk = 0; lchunk < 4; lchunk++)
      for (int unsigned offset = 0; offset < 2; offset++)
        ni_pool_a.push_back(tb_addr(NiDomainA, lchunk, offset, tag));
  // B's pool is four times its 64 ways, so most of its reads miss
  for (int unsigned tag = 0; tag < 16; tag++)
    for (int unsigned lchunk = 0; lchunk < 4; lchunk++)
      for (int unsigned offset = 0; offset < 4; offset++)
        ni_pool_b.push_back(tb_addr(NiDomainB, lchunk, offset, tag));

  // Run 1: A alone
  ni_start(1);
  fb_run_a(steps, alone);
  ni_drain();
  fb_logs(writes_alone, reads_alone);
  tb_info($sformatf("run 1: %0d steps of A, %0d memory reads, %0d lines written", alone.size(),
                    reads_alone.size(), writes_alone.size()));

  // Run 2: the same trace beside B, with slow write responses and ready backpressure
  ni_start(2);
  ni_b_rng = new(seed * 313 + 11);
  fb_b_sent = 0;
  memory.write_latency = FbSlowWrite;
  memory.set_backpressure(60);
  fb_b_on = 1'b1;
  fork
    begin
      while (fb_b_on) begin
        fb_b_traffic();
        tick(1);
      end
    end
    begin
      // Let B fill the write-back buffer before A starts
      while (memory.writes_open() < FbWbbFull) begin
        tick(1);
        if (fb_b_sent > 20000) fail_now("B's traffic did not fill the write-back buffer");
      end
      tb_info($sformatf("B holds %0d memory writes open, A starts", memory.writes_open()));
      fb_run_a(steps, shared);
      fb_b_on = 1'b0;
    end
  join
  fb_b_drain();
  memory.write_latency = 20;
  memory.set_backpressure(100);
  ni_drain();
  fb_logs(writes_shared, reads_shared);
  full_fills = fb_fills_while_full();
  tb_info($sformatf(
          "run 2: %0d steps of A, %0d memory reads (%0d completed with %0d writes open), %0d lines written; B sent %0d requests",
          shared.size(), reads_shared.size(), full_fills, FbWbbFull, writes_shared.size(),
          fb_b_sent));

  // Compare A's outcomes
  expect_true(full_fills >= 10, $sformatf(
              "at least 10 of A's fills completed while %0d writes were open (seen %0d)",
              FbWbbFull, full_fills));
  expect_true(alone.size() == shared.size(), $sformatf(
              "A ran %0d steps alone and %0d beside B", alone.size(), shared.size()));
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
  tb_info($sformatf("%0d of %0d steps of A differ between the runs", differ, alone.size()));
  expect_true(reads_alone == reads_shared, $sformatf(
              "A's memory reads: %0d alone, %0d beside B, same lines in the same order",
              reads_alone.size(), reads_shared.size()));
  expect_true(writes_alone == writes_shared, $sformatf(
              "A's lines written to memory: %0d alone, %0d beside B, same lines and versions",
              writes_alone.size(), writes_shared.size()));
  memory.keep_logs = 1'b0;
  report_model();
endtask

// Four dirty lines of A in one physical set, every way of B dirty, and then B's misses evicting
// dirty lines while memory holds the write responses back
task automatic fb_fill_buffers(int unsigned write_latency, output line_addr_t dirty[$]);
  core_done_t done;
  ni_start(1);
  dirty.delete();

  // Four dirty lines of A in one physical set
  for (int unsigned tag = 0; tag < 4; tag++) begin
    dirty.push_back(tb_addr(NiDomainA, tag % 2 * 2, 0, tag / 2));
    do_request(0, ReqRdUnique, dirty[$], done);
    do_request(0, ReqWriteback, dirty[$], done);
  end

  // Every way of B dirty
  for (int unsigned lchunk = 0; lchunk < 2; lchunk++)
    for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++)
      for (int unsigned tag = 0; tag < 8; tag++) begin
        line_addr_t addr;
        addr = tb_addr(NiDomainB, lchunk, offset, tag);
        do_request(NiCoresA, ReqRdUnique, addr, done);
        do_request(NiCoresA, ReqWriteback, addr, done);
      end
  wait_idle(20000);
  tb_info("A's set holds 4 dirty lines and every way of B is dirty");

  // B's misses evict dirty lines while memory holds the write responses back
  memory.write_latency = write_latency;
  for (int unsigned lchunk = 0; lchunk < 2; lchunk++)
    for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++) begin
      int unsigned core;
      int uid;
      core = NiCoresA + (offset % (NumCores - NiCoresA));
      request(core, ReqRdShared, tb_addr(NiDomainB, lchunk, offset, 9), uid);
    end
  for (int unsigned cycles = 0; memory.writes_open() < FbWbbFull; cycles++) begin
    tick(1);
    if (cycles > 2000)
      fail_now($sformatf("B's writes did not fill the write-back buffer (%0d open, %0d written)",
                         memory.writes_open(), memory.writes));
  end
  tb_info($sformatf("%0d memory writes open, the write-back buffer is full", memory.writes_open()));
endtask

// A read miss of A whose victim is dirty while B's writes hold every write-back buffer entry.
// The data must reach the requester at once, the line must stay in the LLC once the buffer
// has room, and the victim must reach memory exactly once.
task automatic test_fill_retry_full_buffers();
  line_addr_t dirty[$];
  line_addr_t target;
  line_addr_t victim;
  core_done_t done;
  int unsigned writes_from;
  int unsigned reads_from;
  int unsigned victims;
  int unsigned hits;
  int unsigned open_at_fill;
  longint unsigned latency;
  bit found;

  watchdog_limit = 400000;
  fb_fill_buffers(3000, dirty);
  target = tb_addr(NiDomainA, 0, 0, 7);

  // A's miss in the full set
  writes_from = memory.write_log.size();
  reads_from = memory.read_log.size();
  do_request(1, ReqRdShared, target, done);
  latency = done.cycle - done.start;
  open_at_fill = 0;
  foreach (memory.read_done_log[index])
    if (memory.read_done_log[index] == target) open_at_fill = memory.read_done_backlog[index];
  tb_info($sformatf("A's miss done after %0d cycles, with %0d writes open at its fill", latency,
                    open_at_fill));
  expect_true(!done.error && done.with_data, "A's miss completes with data");
  expect_true(open_at_fill >= FbWbbFull, $sformatf(
              "the fill arrived while %0d writes were open (seen %0d)", FbWbbFull, open_at_fill));
  expect_true(latency < memory.latency + 300, $sformatf(
              "the data reaches the requester without waiting for the buffer (%0d cycles)", latency));
  expect_true(fb_reads_of(NiDomainA, reads_from) == 1, "A's miss reads memory once");

  // Room frees once memory answers the writes
  wait_idle(40000);
  memory.write_latency = 20;
  tick(1000);
  wait_idle(20000);
  victims = 0;
  found = 1'b0;
  foreach (dirty[index]) begin
    int unsigned count;
    count = fb_writes_of(dirty[index], writes_from);
    victims += count;
    if (count > 0) begin
      victim = dirty[index];
      found  = 1'b1;
    end
  end
  tb_info($sformatf("%0d of A's dirty lines written to memory after the fill", victims));
  expect_true(victims == 1, $sformatf(
              "exactly one dirty victim of A written to memory, exactly once (seen %0d writes)",
              victims));
  if (found) begin
    line_addr_t got;
    int unsigned version;
    foreach (memory.write_log[index]) begin
      if (index < writes_from) continue;
      void'(line_decode(memory.write_log[index], got, version));
      if (got == victim)
        expect_true(version == model.latest_of(victim), $sformatf(
                    "victim %s written with version %0d, latest %0d", addr_str(victim), version,
                    model.latest_of(victim)));
    end
  end

  // The filled line is in the LLC. The second reader snoops the first, which keeps S, so the
  // third finds a shared entry and must be a plain hit at the fixed latency.
  reads_from = memory.read_log.size();
  do_request(2, ReqRdShared, target, done);
  expect_true(!done.error && done.with_data, "second read of the filled line completes");
  expect_true(fb_reads_of(NiDomainA, reads_from) == 0, "the filled line was kept in the LLC");
  hits = mesh.hits;
  do_request(3, ReqRdShared, target, done);
  expect_true(done.state == MesiS && fb_reads_of(NiDomainA, reads_from) == 0,
              "third read of the filled line granted S from the LLC");
  expect_true(mesh.hits == hits + 1, "the third read is a plain hit at the fixed latency");
  for (int unsigned core = 1; core <= 3; core++) void'(cores[core].drop(target));

  // The three lines that stayed hit, and the victim comes back from memory with its data
  if (!found) begin
    tb_info("no victim known, so the read-back of A's dirty lines is skipped");
  end else begin
    reads_from = memory.read_log.size();
    foreach (dirty[index]) begin
      if (dirty[index] == victim) continue;
      do_request(0, ReqRdShared, dirty[index], done);
      void'(cores[0].drop(dirty[index]));
    end
    expect_true(fb_reads_of(NiDomainA, reads_from) == 0, $sformatf(
                "the dirty lines that were not evicted hit (%0d memory reads)",
                fb_reads_of(NiDomainA, reads_from)));
    do_request(0, ReqRdShared, victim, done);
    expect_true(fb_reads_of(NiDomainA, reads_from) == 1, "the victim is read from memory");
  end
  wait_idle(20000);
  report_model();
endtask

// A second read of the line queued behind the fill while the buffer is full. It waits for the
// fill's tracker and must then hit the kept line without a second memory read.
task automatic test_fill_retry_queued_read();
  line_addr_t dirty[$];
  line_addr_t target;
  core_done_t first;
  core_done_t second;
  int first_uid;
  int second_uid;
  int unsigned reads_from;
  int unsigned writes_from;
  int unsigned victims;

  watchdog_limit = 400000;
  fb_fill_buffers(1500, dirty);
  target = tb_addr(NiDomainA, 2, 0, 6);
  reads_from = memory.read_log.size();
  writes_from = memory.write_log.size();

  // Both reads leave in the same cycle, the first core ahead on the request link
  request(1, ReqRdShared, target, first_uid);
  request(2, ReqRdShared, target, second_uid);
  wait_done(1, first_uid, first);
  tb_info($sformatf("first read served after %0d cycles", first.cycle - first.start));
  expect_true(!first.error && first.with_data, "first read served with data");
  expect_true(first.cycle - first.start < memory.latency + 300, $sformatf(
              "first read served without waiting for the buffer (%0d cycles)",
              first.cycle - first.start));
  while (!cores[2].done_log.exists(second_uid)) begin
    tick(1);
    if (tb_cycle - first.cycle > 20000) fail_now("second read not served within 20000 cycles");
  end
  second = cores[2].done_log[second_uid];
  tb_info($sformatf("second read served %0d cycles after the first", second.cycle - first.cycle));
  expect_true(!second.error && second.state == MesiS, "second read granted S");
  expect_true(fb_reads_of(NiDomainA, reads_from) == 1, $sformatf(
              "the queued read hits the kept fill (%0d memory reads of A)",
              fb_reads_of(NiDomainA, reads_from)));

  // Exactly one dirty victim reaches memory once the writes are answered
  wait_idle(40000);
  memory.write_latency = 20;
  tick(1000);
  wait_idle(20000);
  victims = 0;
  foreach (dirty[index]) victims += fb_writes_of(dirty[index], writes_from);
  expect_true(victims == 1, $sformatf("one dirty victim of A written to memory (seen %0d)",
                                      victims));
  report_model();
endtask

// A MIGRATE of A's block pushed once A's fill with a dirty victim has reached the requester,
// while the buffer is still full. The window must hold for its constant, and every line of A
// must read back with its latest data, whether the fill was placed before the close or dropped
// by it.
task automatic test_fill_retry_window();
  line_addr_t dirty[$];
  line_addr_t target;
  core_done_t done;
  logic [31:0] result;
  int uid;
  int unsigned windows;
  bit error;

  watchdog_limit = 400000;
  fb_fill_buffers(3000, dirty);
  reg_write(RegBudgetBase + 16'(4 * NiDomainA), 32'd4, error);
  expect_true(!error, "A budget written");
  target = tb_addr(NiDomainA, 0, 0, 5);

  // The miss is served while the buffer is still full, and a MIGRATE of logical chunk 0 from
  // chunk 0 to chunk 1 follows at once
  windows = mesh.llc_windows.size();
  request(1, ReqRdShared, target, uid);
  wait_done(1, uid, done);
  expect_true(!done.error && done.with_data, "A's miss served with data");
  expect_true(memory.writes_open() >= FbWbbFull, $sformatf(
              "the buffer is still full when the MIGRATE is pushed (%0d writes open)",
              memory.writes_open()));
  push_migrate(1'b0, 1'b0, NiDomainA, 0, 0, 0, 1, 0, error);
  expect_true(!error, "A's MIGRATE pushed");
  wait_result(result);
  tb_info($sformatf("MIGRATE result 0x%0h", result));
  expect_true(result[2:0] == CmdOk, $sformatf("A's MIGRATE status %0d", result[2:0]));

  // The result can be read a few cycles before the window ends on the observation port
  for (int unsigned cycles = 0; cycles < 100 && mesh.llc_windows.size() == windows; cycles++)
    tick(1);
  expect_true(mesh.llc_windows.size() == windows + 1, "one LLC window");
  if (mesh.llc_windows.size() == windows + 1)
    expect_true(mesh.llc_windows[windows] == SpecLlcWindow, $sformatf(
                "window held %0d cycles, constant %0d", mesh.llc_windows[windows],
                SpecLlcWindow));

  // Every line of A reads back with its latest data
  wait_idle(40000);
  memory.write_latency = 20;
  tick(1000);
  wait_idle(20000);
  void'(cores[1].drop(target));
  dirty.push_back(target);
  foreach (dirty[index]) begin
    do_request(2, ReqRdShared, dirty[index], done);
    expect_true(!done.error && done.with_data, $sformatf("%s read back after the window",
                                                         addr_str(dirty[index])));
    void'(cores[2].drop(dirty[index]));
  end
  report_model();
endtask

localparam int unsigned FbPushDelay = 70;

// A memory read of the line is open
function automatic bit fb_read_open(line_addr_t addr);
  foreach (memory.rd_jobs[index]) if (memory.rd_jobs[index].addr == addr) return 1'b1;
  return 1'b0;
endfunction

// Wait until the block has written what the last completion left behind
task automatic fb_settle();
  wait_idle(5000);
  tick(200);
  wait_idle(5000);
endtask

// RD_SHARED whose snoop returns dirty data finds every owned way of the set uncorrectable at
// its snoop-data pass. The tags are broken while the snoop is held at the mesh stop, so the
// first pass saw them intact.
task automatic test_ecc_snoop_data_marked();
  core_done_t done;
  line_addr_t target;
  line_addr_t filler;
  line_addr_t fillers[$];
  logic [31:0] info;
  logic [31:0] result;
  int unsigned set;
  int unsigned reads;
  int unsigned writes_from;
  int unsigned count;
  int unsigned tag;
  int uid;
  int way;
  bit seen;
  bit error;

  watchdog_limit = 300000;
  mig_ecc_partition();
  memory.keep_logs = 1'b1;
  target = tb_addr(1, 0, 5, 1);
  set = bd_llc_set(0, target);

  // Give core 1 the line in M
  do_request(1, ReqRdUnique, target, done);
  expect_true(!done.error && done.state == MesiM, $sformatf(
              "core 1 holds the line in %s, expected M", mesi_str(done.state)));
  fb_settle();

  // Push it out of the LLC with write-backs of other lines of the set
  tag = 100;
  bd_find_llc_way(set, target, way);
  while (way >= 0 && tag < 164) begin
    filler = tb_addr(1, 0, 5, tag);
    do_request(3, ReqRdUnique, filler, done);
    do_request(3, ReqWriteback, filler, done);
    fillers.push_back(filler);
    tag++;
    fb_settle();
    bd_find_llc_way(set, target, way);
  end
  tb_info($sformatf("line left the LLC after %0d other lines of set %0d", fillers.size(), set));
  expect_true(way < 0, "the line misses in the LLC while core 1 holds it");
  expect_true(cores[1].state_of(target) == MesiM, "core 1 still holds the line in M");

  // Hold snoops at the mesh stop and send core 2's read
  reads = memory.reads;
  writes_from = memory.write_log.size();
  mesh.out_take_percent[LinkSnp] = 0;
  request(2, ReqRdShared, target, uid);
  seen = 1'b0;
  for (int unsigned cycles = 0; cycles < 5000 && !seen; cycles++) begin
    tick(1);
    foreach (mesh.snp_buf[index]) if (mesh.snp_buf[index].addr == target) seen = 1'b1;
  end
  expect_true(seen, "snoop of the line sent after the first pass");

  // Break every way that the domain owns in the set, then let core 1 answer. The model takes
  // snoop data for a dirty LLC line, so its victim count is switched off with the errors.
  model.check_victims = 1'b0;
  foreach (fillers[index]) model.mark_lost(fillers[index]);
  for (int unsigned column_way = 0; column_way < 2 * TbCfg.ColumnWays; column_way++)
    bd_flip_llc_tag(set, column_way, 128'(3) << BdLlcEntryBits);
  mesh.out_take_percent[LinkSnp] = 100;
  wait_done(2, uid, done);
  tb_info($sformatf("core 2 served %0d cycles after its request", done.cycle - done.start));
  expect_true(!done.error && done.with_data, "core 2 gets the snooped data");
  expect_true(cores[2].cache[target].version == model.latest_of(target), $sformatf(
              "core 2 read version %0d, latest %0d", cores[2].cache[target].version,
              model.latest_of(target)));
  expect_true(memory.reads == reads, "no memory read for a line that core 1 supplied");

  // Check the memory write of the dirty data
  fb_settle();
  count = fb_writes_of(target, writes_from);
  tb_info($sformatf("%0d memory writes of the line after the snoop", count));
  expect_true(count == 1, $sformatf("the snooped dirty data written to memory once (seen %0d)",
                                    count));
  expect_true(model.mem_version_of(target) == model.latest_of(target), $sformatf(
              "memory holds version %0d, latest %0d", model.mem_version_of(target),
              model.latest_of(target)));

  // Check the log and the interrupt
  mig_err_count(ErrTagUncorrected, count);
  tb_info($sformatf("%0d uncorrectable tag events logged", count));
  expect_true(count > 0, "uncorrectable tags counted");
  mig_check_log(ErrTagUncorrected, count, 1, set, 0, '0, 1'b1, 1'b0);
  reg_read(reg_err(ErrTagUncorrected, 1), info, error);
  expect_true(info[10:0] == set && info[19:16] < 2 * TbCfg.ColumnWays, $sformatf(
              "logged set %0d way %0d, expected set %0d and an owned way", info[10:0],
              info[19:16], set));
  mig_check_irq(1'b1, "uncorrectable tags at the snoop-data pass");

  // Read the line at the marked offset, which also shows the tracker retired
  reads = memory.reads;
  do_request(3, ReqRdShared, target, done);
  expect_true(done.error, "a later miss of the line at the marked offset answered with ERROR");
  expect_true(memory.reads == reads, "no memory read for the ERROR completion");

  // Flush the domain and read the new data from memory
  mig_push(CmdFlushDomain, 1'b0, 1'b0, 1, 0, 0, 0, 0, 0, 0, 0, error);
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("FLUSH_DOMAIN status %0d", result[2:0]));
  wait_idle(5000);
  mig_ecc_restore();
  void'(cores[1].drop(target));
  void'(cores[2].drop(target));
  do_request(5, ReqRdShared, target, done);
  expect_true(!done.error && done.with_data, "after the flush the line is served");
  expect_true(cores[5].cache[target].version == model.latest_of(target), $sformatf(
              "after the flush core 5 read version %0d, latest %0d",
              cores[5].cache[target].version, model.latest_of(target)));
  wait_idle(5000);
endtask

// One run of A's MIGRATE of logical chunk 0 from column 0 of chunk 0 into column 0 of chunk 1,
// whose ways at the offset hold four clean lines of logical chunk 1, while A's fill of a line of
// chunk 0 at that offset is in flight. Returns 1 if the fill was placed after the commit.
task automatic fb_own_fill_run(int unsigned run, bit loaded, output bit placed_after);
  core_done_t done;
  line_addr_t target;
  line_addr_t dirty;
  line_addr_t resident[$];
  line_addr_t missing[$];
  line_addr_t others[$];
  int unsigned set;
  int unsigned reads;
  int unsigned kept;
  longint unsigned pushed;
  int uid;
  int way;
  bit error;

  ni_start(run);
  mig_set_budget(NiDomainA, 4);
  target = tb_addr(NiDomainA, 0, 6, 1);
  dirty = tb_addr(NiDomainA, 0, 7, 2);
  set = bd_llc_set(1, target);

  // Fill the destination ways with clean lines of logical chunk 1
  for (int unsigned tag = 0; tag < TbCfg.ColumnWays; tag++) begin
    others.push_back(tb_addr(NiDomainA, 1, 6, 20 + tag));
    do_request(0, ReqRdShared, others[tag], done);
    expect_true(!done.error && done.with_data, $sformatf("%s read", addr_str(others[tag])));
    void'(cores[0].drop(others[tag]));
  end
  fb_settle();
  foreach (others[index]) begin
    bd_find_llc_way(set, others[index], way);
    expect_true(way >= 0, $sformatf("%s placed in the destination set", addr_str(others[index])));
  end

  // Leave a dirty line at the next offset for the window to move
  do_request(1, ReqRdUnique, dirty, done);
  do_request(1, ReqWriteback, dirty, done);
  wait_idle(5000);

  // Start B's read stream
  if (loaded) begin
    ni_b_rng = new(seed * 313 + 17);
    memory.latency = 600;
    memory.set_backpressure(40);
    fb_b_on = 1'b1;
    fork
      while (fb_b_on) begin
        for (int unsigned core = NiCoresA; core < NumCores; core++)
          if (ni_b_rng.chance(50))
            void'(cores[core].issue(ReqRdShared, ni_pool_b[ni_b_rng.below(ni_pool_b.size())]));
        for (int unsigned core = NiCoresA; core < NumCores; core++) begin
          line_addr_t addr;
          if (ni_pick(cores[core], MesiS, ni_b_rng, addr) ||
              ni_pick(cores[core], MesiE, ni_b_rng, addr))
            void'(cores[core].drop(addr));
        end
        tick(1);
      end
    join_none
    tick(2000);
    tb_info($sformatf("run %0d: B holds %0d memory reads open", run, memory.rd_jobs.size()));
  end

  // Send A's miss and push the MIGRATE while its memory read is open. The push comes late
  // enough that an unloaded memory answers before the close, which follows it by about 40 cycles.
  request(2, ReqRdShared, target, uid);
  protocol_wait_sent(2);
  for (int unsigned cycles = 0; cycles < 20000 && !fb_read_open(target); cycles++) tick(1);
  expect_true(fb_read_open(target), $sformatf("run %0d: A's memory read issued", run));
  tick(FbPushDelay);
  pushed = tb_cycle;
  push_migrate(1'b0, 1'b0, NiDomainA, 0, 0, 0, 1, 0, error);
  expect_true(!error, $sformatf("run %0d: MIGRATE pushed", run));
  wait_done(2, uid, done);
  expect_true(!done.error && done.with_data, $sformatf("run %0d: A's miss served", run));
  expect_true(done.cycle > pushed, $sformatf(
              "run %0d: the fill was in flight when the MIGRATE was pushed", run));
  expect_true(cores[2].cache[target].version == model.latest_of(target), $sformatf(
              "run %0d: A read version %0d, latest %0d", run, cores[2].cache[target].version,
              model.latest_of(target)));
  tb_info($sformatf("run %0d: MIGRATE pushed at cycle %0d, grant at cycle %0d, %s the close", run,
                    pushed, done.cycle, mesh.llc_closed_prev && done.cycle >= mesh.llc_closed_from ?
                    "after" : "before"));
  protocol_migrate_done(1'b0, $sformatf("window_own_fill_run%0d", run));

  // Stop B and drain memory
  fb_b_on = 1'b0;
  tick(1);
  while (!ni_b_idle()) tick(1);
  memory.latency = 80;
  memory.set_backpressure(100);
  wait_idle(40000);
  void'(cores[2].drop(target));

  // Classify the outcome from the destination set
  bd_find_llc_way(set, target, way);
  placed_after = way >= 0;
  if (placed_after) resident.push_back(target);
  else missing.push_back(target);
  kept = 0;
  foreach (others[index]) begin
    bd_find_llc_way(set, others[index], way);
    if (way >= 0) begin
      resident.push_back(others[index]);
      kept++;
    end else missing.push_back(others[index]);
  end
  tb_info($sformatf("run %0d: fill %s, %0d of %0d lines of logical chunk 1 kept", run,
                    placed_after ? "placed after the commit" : "placed before the close and displaced",
                    kept, others.size()));
  $display("MEASURE window_own_fill_run%0d_placed_after_commit %0d -", run, placed_after);
  $display("MEASURE window_own_fill_run%0d_chunk1_lines_kept %0d -", run, kept);
  if (placed_after)
    expect_true(kept == others.size() - 1, $sformatf(
                "run %0d: the fill placed after the commit took one of A's lines (%0d kept)",
                run, kept));
  else
    expect_true(kept == others.size(), $sformatf(
                "run %0d: a displaced fill leaves every line of chunk 1 (%0d kept)", run, kept));

  // Read every line back, the resident ones first so that no miss evicts them
  resident.push_back(dirty);
  foreach (resident[index]) begin
    reads = memory.reads;
    do_request(3, ReqRdShared, resident[index], done);
    expect_true(!done.error && done.with_data &&
                cores[3].cache[resident[index]].version == model.latest_of(resident[index]),
                $sformatf("run %0d: %s reads its latest version", run, addr_str(resident[index])));
    expect_true(memory.reads == reads, $sformatf("run %0d: %s hits", run,
                                                 addr_str(resident[index])));
    void'(cores[3].drop(resident[index]));
  end
  foreach (missing[index]) begin
    reads = memory.reads;
    do_request(3, ReqRdShared, missing[index], done);
    expect_true(!done.error && done.with_data &&
                cores[3].cache[missing[index]].version == model.latest_of(missing[index]),
                $sformatf("run %0d: %s reads its latest version", run, addr_str(missing[index])));
    expect_true(memory.reads == reads + 1, $sformatf("run %0d: %s read from memory", run,
                                                     addr_str(missing[index])));
    void'(cores[3].drop(missing[index]));
  end
  wait_idle(5000);
  report_model();
endtask

// A's own window against its own fill, alone and with B loading memory. Both outcomes follow
// A's rules, so the runs are reported and each is checked, but they are not compared.
task automatic test_window_own_fill_timing();
  bit alone;
  bit loaded;

  watchdog_limit = 600000;
  ni_pool_a.delete();
  ni_pool_b.delete();
  for (int unsigned tag = 0; tag < 8; tag++)
    for (int unsigned lchunk = 0; lchunk < 4; lchunk++)
      for (int unsigned offset = 0; offset < 4; offset++)
        ni_pool_b.push_back(tb_addr(NiDomainB, lchunk, offset, tag));

  tb_info("run 1: A alone");
  fb_own_fill_run(1, 1'b0, alone);
  tb_info("run 2: B's reads load memory");
  fb_own_fill_run(2, 1'b1, loaded);
  tb_info($sformatf("fill placed after the commit: alone %0d, loaded %0d (%s)", alone, loaded,
                    alone == loaded ? "same outcome" : "outcomes differ"));
  $display("MEASURE window_own_fill_outcomes_differ %0d -", alone != loaded);
endtask

task automatic run_fill_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "noninterference_full_buffers": test_noninterference_full_buffers();
    "fill_retry_full_buffers": test_fill_retry_full_buffers();
    "fill_retry_queued_read": test_fill_retry_queued_read();
    "fill_retry_window": test_fill_retry_window();
    "ecc_snoop_data_marked": test_ecc_snoop_data_marked();
    "window_own_fill_timing": test_window_own_fill_timing();
    default: found = 1'b0;
  endcase
endtask
