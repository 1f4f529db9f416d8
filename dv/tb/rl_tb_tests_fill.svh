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
// write-backs that replace them hold the write-back buffer and the write queue
function automatic void fb_b_traffic();
  for (int unsigned core = NiCoresA; core < NumCores; core++) begin
    rl_tb_core l2;
    line_addr_t addr;
    l2 = cores[core];
    if (!ni_b_rng.chance(40)) continue;
    if (ni_b_rng.chance(50) && ni_pick(l2, MesiM, ni_b_rng, addr)) begin
      if (l2.issue(ReqWriteback, addr) >= 0) fb_b_sent++;
    end else begin
      addr = ni_pool_b[ni_b_rng.below(ni_pool_b.size())];
      if (l2.issue(ReqRdUnique, addr) >= 0) fb_b_sent++;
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
  ni_pool_a.delete();
  ni_pool_b.delete();
  for (int unsigned tag = 0; tag < 4; tag++)
    for (int unsigned lchunk = 0; lchunk < 4; lchunk++)
      for (int unsigned offset = 0; offset < 2; offset++)
        ni_pool_a.push_back(tb_addr(NiDomainA, lchunk, offset, tag));
  for (int unsigned tag = 0; tag < 8; tag++)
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

task automatic run_fill_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "noninterference_full_buffers": test_noninterference_full_buffers();
    "fill_retry_full_buffers": test_fill_retry_full_buffers();
    "fill_retry_queued_read": test_fill_retry_queued_read();
    "fill_retry_window": test_fill_retry_window();
    default: found = 1'b0;
  endcase
endtask
