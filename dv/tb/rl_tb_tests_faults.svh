// Register, line-order and all-hit rate tests

// Reserved bits of the command registers read as zero
task automatic test_reg_reserved_bits();
  longint unsigned ready;
  logic [31:0] value;
  logic [31:0] expected;
  logic [31:0] result;
  bit missed;
  bit error;

  reset_dut(16);
  wait_ready(ready);

  // Source and destination with every bit set
  reg_write(RegCmdSrc, 32'hFFFF_FFFF, error);
  expect_true(!error, "CMD_SRC write accepted");
  reg_read(RegCmdSrc, value, error);
  expected = RL_LLC_CMD_SRC_CHUNK_MASK | RL_LLC_CMD_SRC_COLUMN_MASK | RL_LLC_CMD_SRC_LCHUNK_MASK;
  tb_info($sformatf("CMD_SRC reads 0x%08h after 0xFFFFFFFF", value));
  expect_true(!error && value == expected, $sformatf(
              "CMD_SRC reads 0x%08h, expected 0x%08h", value, expected));

  reg_write(RegCmdDst, 32'hFFFF_FFFF, error);
  expect_true(!error, "CMD_DST write accepted");
  reg_read(RegCmdDst, value, error);
  expected = RL_LLC_CMD_DST_CHUNK_MASK | RL_LLC_CMD_DST_COLUMN_MASK;
  tb_info($sformatf("CMD_DST reads 0x%08h after 0xFFFFFFFF", value));
  expect_true(!error && value == expected, $sformatf(
              "CMD_DST reads 0x%08h, expected 0x%08h", value, expected));

  // FLUSH_DOMAIN of domain 1, which is not resident, with every reserved bit set
  reg_write(RegCmdCtrl, 32'hFCC0_C1F2, error);
  expect_true(!error, "CMD_CTRL write accepted");
  reg_read(RegCmdCtrl, value, error);
  expected = 32'hFCC0_C1F2 & (RL_LLC_CMD_CTRL_KIND_MASK | RL_LLC_CMD_CTRL_SF_MASK |
                              RL_LLC_CMD_CTRL_FREE_SRC_MASK | RL_LLC_CMD_CTRL_DOMAIN_MASK |
                              RL_LLC_CMD_CTRL_NEW_OWNER_MASK | RL_LLC_CMD_CTRL_GROUP_MASK);
  tb_info($sformatf("CMD_CTRL reads 0x%08h after 0xFCC0C1F2", value));
  expect_true(!error && value == expected, $sformatf(
              "CMD_CTRL reads 0x%08h, expected 0x%08h", value, expected));

  // Drain the command's result
  wait_result(result);
  tb_info($sformatf("FLUSH_DOMAIN of domain 1 finished with status %0d", result[2:0]));
endtask

// A TBL_INDEX write refused because the table refuses its read leaves TBL_DATA alone
task automatic test_reg_refused_index_data();
  longint unsigned ready;
  logic [31:0] value;
  logic [31:0] index[$];
  string what[$];
  bit error;

  if (BuildName != "small") fail_now("reg_refused_index_data names blocks of the small build");
  reset_dut(16);
  wait_ready(ready);

  // TBL_DATA holds the data of a CAM write
  table_write_ok(TblCam, 0, 0, 0, 32'h40, "CAM write of 0x40");
  reg_read(RegTblData, value, error);
  expect_true(!error && value == 32'h40, $sformatf("TBL_DATA reads 0x%0h after the CAM write",
                                                   value));

  // Indices past the build's slot and chunk counts
  index.push_back(tbl_index_value(TblCam, NumSlots, 0, 0));
  what.push_back($sformatf("CAM slot %0d", NumSlots));
  index.push_back(tbl_index_value(TblLlcMap, NumSlots, 0, 0));
  what.push_back($sformatf("LLC map slot %0d", NumSlots));
  index.push_back(tbl_index_value(TblLlcMap, 0, LlcChunks, 0));
  what.push_back($sformatf("LLC map chunk %0d", LlcChunks));
  index.push_back(tbl_index_value(TblSfMap, 0, SfChunks, 0));
  what.push_back($sformatf("filter map chunk %0d", SfChunks));
  index.push_back(tbl_index_value(TblLlcOwner, 0, LlcChunks + 1, 0));
  what.push_back($sformatf("LLC owner chunk %0d", LlcChunks + 1));

  foreach (index[number]) begin
    reg_write(RegTblIndex, index[number], error);
    expect_true(error, $sformatf("TBL_INDEX naming %s refused", what[number]));
    reg_read(RegTblData, value, error);
    tb_info($sformatf("TBL_DATA reads 0x%0h after the refused index of %s", value, what[number]));
    expect_true(!error && value == 32'h40, $sformatf(
                "TBL_DATA reads 0x%0h after the refused index of %s, expected 0x40", value,
                what[number]));
  end
endtask

// Wait until a core has sent both beats of its pulled write-back
task automatic fault_wait_pulled(int unsigned core, int unsigned pulls);
  longint unsigned start;
  start = tb_cycle;
  while (cores[core].pulls == pulls || cores[core].din_q.size() > 0) begin
    tick(1);
    if (tb_cycle - start > 5000) fail_now($sformatf("core %0d write-back never pulled", core));
  end
endtask

// A read of a line waits until the earlier write-back's WB_DONE has left the block, also when
// WB_DONE waits for a completion credit
task automatic test_wb_done_holds_line();
  core_done_t written;
  core_done_t read;
  line_addr_t addr;
  int unsigned writer;
  int unsigned reader;
  int unsigned pulls;
  int writeback_uid;
  int read_uid;
  req_op_e op;

  // Leave the block one completion credit
  mesh.out_keep[LinkCmp] = mesh.out_limit[LinkCmp] - 1;
  start_block(1);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  for (int unsigned attempt = 0; attempt < 8; attempt++) begin
    addr   = tb_addr(1, attempt % 2, (attempt * 5 + 1) % TbCfg.BlockSets, 20 + attempt);
    writer = attempt % 2;
    reader = 2 + attempt % 3;
    op     = attempt % 2 == 0 ? ReqRdShared : ReqRdUnique;
    tb_info($sformatf("attempt %0d: core %0d writes back %s, core %0d sends %s %0d cycles later",
                      attempt, writer, addr_str(addr), reader, req_str(op), attempt * 3));

    // Make the line modified in the writer
    do_request(writer, ReqRdUnique, addr, written);
    expect_true(!written.error && cores[writer].state_of(addr) == MesiM,
                "the writer holds the line modified");
    wait_idle(2000);
    expect_true(mesh.out_held[LinkCmp] == 1, $sformatf(
                "the block holds one completion credit (%0d)", mesh.out_held[LinkCmp]));

    // WB_PULL takes the last credit, so WB_DONE waits
    mesh.out_keep[LinkCmp] = mesh.out_limit[LinkCmp];
    pulls = cores[writer].pulls;
    request(writer, ReqWriteback, addr, writeback_uid);
    fault_wait_pulled(writer, pulls);
    tick(attempt * 3);
    request(reader, op, addr, read_uid);
    tick(400);
    expect_true(!cores[writer].done_log.exists(writeback_uid), "WB_DONE waits for a credit");
    expect_true(!cores[reader].done_log.exists(read_uid), $sformatf(
                "attempt %0d: %s of %s waits while WB_DONE has not been sent", attempt,
                req_str(op), addr_str(addr)));

    // Hand credits back one at a time
    mesh.out_keep[LinkCmp] = mesh.out_limit[LinkCmp] - 1;
    wait_done(writer, writeback_uid, written);
    wait_done(reader, read_uid, read);
    expect_true(!written.error && !read.error && read.with_data,
                "the write-back and the read complete");
    expect_true(read.cycle > written.cycle, $sformatf(
                "attempt %0d: data of %s to core %0d in cycle %0d, WB_DONE in cycle %0d", attempt,
                addr_str(addr), reader, read.cycle, written.cycle));
    empty_caches();
  end
  mesh.out_keep[LinkCmp] = 0;
  wait_idle(5000);
endtask

// During FLUSH_DOMAIN, a read refused with ERROR holds its line until the ERROR has left, so
// the flush's BACK_INV of that line comes after it. The order monitor checks every line.
task automatic test_flush_error_before_binv();
  line_addr_t lines[$];
  int unsigned holders;
  int unsigned readers;
  int unsigned errors;
  int unsigned waiting;
  int unsigned sent;
  int unsigned next;
  int unsigned binvs;
  longint unsigned start;
  int uid;
  logic [31:0] result;
  bit error;

  // Give the block no completion credit, so every ERROR waits on the link
  mesh.out_keep[LinkCmp] = mesh.out_limit[LinkCmp];
  start_block(1);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);
  holders = 4;
  readers = NumCores - holders > 8 ? 8 : NumCores - holders;

  // Holders read every line, which needs no completion flit
  for (int unsigned index = 0; index < 64; index++)
    lines.push_back(tb_addr(1, index / 32, index % TbCfg.BlockSets, 1 + (index / 16) % 2));
  foreach (lines[index]) request(index % holders, ReqRdShared, lines[index], uid);
  wait_idle(20000);
  tb_info($sformatf("%0d lines held by cores 0 to %0d", lines.size(), holders - 1));

  // Flush, and once its first BACK_INV is out, read the lines that it reaches last
  push_command(CmdFlushDomain, 1'b0, 1, 0, 0, 0, 0, 0, error);
  expect_true(!error, "FLUSH_DOMAIN pushed");
  start = tb_cycle;
  do begin
    tick(1);
    binvs = 0;
    foreach (cores[core]) binvs += cores[core].snoops_got[SnpBackInv];
    if (tb_cycle - start > 20000) fail_now("the flush sent no BACK_INV");
  end while (binvs == 0);
  tb_info($sformatf("first BACK_INV of the flush %0d cycles after the push", tb_cycle - start));
  sent = 0;
  next = lines.size();
  for (int unsigned cycle = 0; cycle < 3000 && next > 0; cycle++) begin
    int unsigned reader;
    reader = holders + cycle % readers;
    if (cycle % 3 == 0 && cores[reader].issue(ReqRdShared, lines[next-1]) >= 0) begin
      next--;
      sent++;
    end
    tick(1);
  end
  tick(2000);
  waiting = 0;
  foreach (cores[core]) waiting += cores[core].txns.num();
  tb_info($sformatf("%0d reads sent during the flush, %0d wait for their completion", sent,
                    waiting));

  // Release the credits and let the flush finish
  mesh.out_keep[LinkCmp] = 0;
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("FLUSH_DOMAIN status %0d", result[2:0]));
  wait_idle(20000);
  errors = 0;
  foreach (cores[core]) errors += cores[core].errors_seen;
  binvs = 0;
  foreach (cores[core]) binvs += cores[core].snoops_got[SnpBackInv];
  tb_info($sformatf("%0d reads refused, %0d BACK_INV sent", errors, binvs));
  expect_true(errors > 0, "reads of the closing domain were refused");
  expect_true(binvs > 0, "the flush back-invalidated the held lines");
endtask

// Lines of the random all-hit windows: 64 a domain, each with one owner in its domain
function automatic line_addr_t fault_hit_line(int unsigned domain, int unsigned index);
  return tb_addr(domain, index / 32, index % TbCfg.BlockSets, 1 + (index / 16) % 2);
endfunction

function automatic int unsigned fault_hit_owner(int unsigned domain, int unsigned index);
  return (domain - 1) + 4 * (index % (NumCores / 4));
endfunction

// Keep a few requests queued at the mesh stop, each for a line chosen at random
function automatic void fault_hit_top_up();
  int unsigned queued;
  queued = 0;
  foreach (cores[core]) queued += cores[core].req_q.size();
  for (int unsigned tries = 0; tries < 16 && queued < 4; tries++) begin
    int unsigned domain;
    int unsigned index;
    int unsigned owner;
    line_addr_t addr;
    domain = 1 + traffic_rng.below(4);
    index  = traffic_rng.below(64);
    owner  = fault_hit_owner(domain, index);
    addr   = fault_hit_line(domain, index);
    if (cores[owner].state_of(addr) == MesiM && cores[owner].can_issue(ReqWriteback, addr)) begin
      void'(cores[owner].issue(ReqWriteback, addr));
      queued++;
    end else if (cores[owner].state_of(addr) == MesiI &&
                 cores[owner].can_issue(ReqRdUnique, addr)) begin
      void'(cores[owner].issue(ReqRdUnique, addr));
      queued++;
    end
  end
endfunction

// Start four domains for the random all-hit windows, with prompt credits and answers
task automatic fault_hit_start();
  watchdog_limit = 400000;
  mesh.out_limit[LinkDout] = SpecMaxOutCredits;
  mesh.din_credit_delay = 0;
  mesh.in_credit_delay = 0;
  memory.latency = 20;
  foreach (cores[core]) cores[core].snoop_delay_max = 0;
  partition_chunks = 2;
  start_block(4);
  traffic_domains = 4;
  foreach (cores[core]) cores[core].keep_log = 1'b0;
endtask

// Read, modify and write back every line, so that all are in the LLC
task automatic fault_hit_place();
  int uid;
  for (int unsigned domain = 1; domain <= 4; domain++)
  for (int unsigned index = 0; index < 64; index++)
  request(fault_hit_owner(domain, index), ReqRdUnique, fault_hit_line(domain, index), uid);
  wait_idle(50000);
  empty_caches();
  tb_info("256 lines placed in the LLC");
endtask

// Report each window's lookups and expect 3,500 in every one
task automatic fault_hit_judge(string name, int unsigned counts[4]);
  int unsigned below;
  below = 0;
  foreach (counts[window]) begin
    $display("MEASURE %s_window%0d_lookups %0d 3500", name, window, counts[window]);
    if (counts[window] < 3500) below++;
  end
  expect_true(below == 0, $sformatf(
              "%0d of 4 windows below 3500 lookups (%0d, %0d, %0d, %0d)", below, counts[0],
              counts[1], counts[2], counts[3]));
  empty_caches();
  report_hit_latency();
endtask

// All-hit traffic on randomly chosen lines reaches 7 lookups in 8 cycles in every window
task automatic test_all_hit_random_windows();
  int unsigned counts[4];
  int unsigned reads;

  fault_hit_start();
  fault_hit_place();

  // Warm up with the queue kept full
  reads = memory.reads;
  for (int unsigned cycle = 0; cycle < 2000; cycle++) begin
    fault_hit_top_up();
    tick(1);
  end

  // Count first lookups on the observation port in four windows
  foreach (counts[window]) begin
    counts[window] = 0;
    for (int unsigned cycle = 0; cycle < 4000; cycle++) begin
      fault_hit_top_up();
      tick(1);
      if (obs_o.issue_valid && obs_o.issue_first) counts[window]++;
    end
    tb_info($sformatf("window %0d: %0d lookups in 4000 cycles", window, counts[window]));
  end
  expect_true(memory.reads == reads, $sformatf("no memory read after the warm-up (%0d)",
                                               memory.reads - reads));
  wait_idle(20000);
  fault_hit_judge("all_hit_random", counts);
endtask

// Read mixes of the full-queue tests
typedef enum {
  FullReadsUnique,
  FullReadsHalfShared
} full_mix_e;

// Requests that the full-queue top-up sent, and the silent stores of the shared mix
typedef struct {
  int unsigned unique_reads;
  int unsigned shared_reads;
  int unsigned writebacks;
  int unsigned silent_stores;
  int unsigned silent_writebacks;
} full_sent_t;

// Keep a request waiting at the mesh stop for each request credit it holds and one more, each
// for a random line of a random core
function automatic void fault_full_top_up(full_mix_e mix, ref full_sent_t sent);
  int unsigned queued;
  int unsigned per_domain;
  queued = 0;
  foreach (cores[core]) queued += cores[core].req_q.size();
  per_domain = NumCores / 4;
  for (int unsigned tries = 0; tries < 256 && queued < mesh.req_credits + 1; tries++) begin
    int unsigned core;
    int unsigned index;
    line_addr_t addr;
    bit stored;
    core  = traffic_rng.below(NumCores);
    index = core / 4 + per_domain * traffic_rng.below(64 / per_domain);
    addr  = fault_hit_line(core % 4 + 1, index);

    // Store to an E line without a message, so that it goes back as a WRITEBACK like an M line
    stored = 1'b0;
    if (mix == FullReadsHalfShared && cores[core].state_of(addr) == MesiE) begin
      stored = cores[core].store(addr);
      if (stored) sent.silent_stores++;
    end

    if (cores[core].state_of(addr) == MesiM && cores[core].can_issue(ReqWriteback, addr)) begin
      void'(cores[core].issue(ReqWriteback, addr));
      sent.writebacks++;
      if (stored) sent.silent_writebacks++;
      queued++;
    end else if (cores[core].holds(addr) == MesiI && cores[core].can_issue(ReqRdUnique, addr)) begin
      // Draw the read's kind only in the shared mix, so that the RD_UNIQUE mix keeps its sequence
      if (mix == FullReadsHalfShared && traffic_rng.chance(50)) begin
        void'(cores[core].issue(ReqRdShared, addr));
        sent.shared_reads++;
      end else begin
        void'(cores[core].issue(ReqRdUnique, addr));
        sent.unique_reads++;
      end
      queued++;
    end
  end
endfunction

// Count the RD_SHARED grants on the data-out link at their first beat, and those granted E
function automatic void fault_full_count_shared(ref int unsigned grants,
                                               ref int unsigned exclusive);
  int unsigned core;
  int unsigned txn;
  if (!dout_valid_o || dout_flit_o.beat != 1'b0) return;
  core = int'(dout_flit_o.core);
  txn  = int'(dout_flit_o.txn);
  if (core >= cores.size() || !cores[core].txns.exists(txn)) return;
  if (cores[core].txns[txn].op != ReqRdShared) return;
  grants++;
  if (dout_flit_o.state == MesiE) exclusive++;
endfunction

// All-hit traffic with every request credit in use, with the reads of the given mix
task automatic fault_full_queue(full_mix_e mix, string name);
  int unsigned counts[4];
  int unsigned sent_reads[4];
  int unsigned sent_shared[4];
  int unsigned sent_writebacks[4];
  int unsigned first_reads[4];
  int unsigned first_writebacks[4];
  int unsigned stretch;
  full_sent_t queued;
  int unsigned window_stores;
  int unsigned window_store_writebacks;
  int unsigned shared_grants;
  int unsigned shared_exclusive;
  int unsigned reads_sent;
  int unsigned shared_sent;
  int unsigned unused_credit_cycles;
  int unsigned fewest_in_use;
  longint unsigned in_use_sum;
  int unsigned pulls;
  int unsigned pulls_seen;
  int unsigned prompt_beats;
  int unsigned idle_link_pulls;
  longint unsigned din_starved;
  int unsigned warm_reads;
  int unsigned reads;

  fault_hit_start();

  // Lift the testbench's own per-core limits, so that only the block's credits hold requests
  foreach (cores[core]) begin
    cores[core].max_txns = 64;
    cores[core].wb_capacity = 64;
  end
  fault_hit_place();

  // Warm up with every request credit in use
  reads  = memory.reads;
  queued = '{default: 0};
  mesh.clear_din_loop();
  for (int unsigned cycle = 0; cycle < 2000; cycle++) begin
    fault_full_top_up(mix, queued);
    tick(1);
  end
  warm_reads = memory.reads - reads;

  // Count first lookups, requests sent and request credits in use in four windows
  unused_credit_cycles = 0;
  fewest_in_use = SpecReqCredits;
  in_use_sum = 0;
  pulls_seen = 0;
  prompt_beats = 0;
  idle_link_pulls = 0;
  shared_grants = 0;
  shared_exclusive = 0;
  window_stores = queued.silent_stores;
  window_store_writebacks = queued.silent_writebacks;
  din_starved = mesh.din_starved;
  pulls = 0;
  foreach (cores[core]) pulls += cores[core].pulls;
  foreach (counts[window]) begin
    counts[window] = 0;
    sent_reads[window] = 0;
    sent_shared[window] = 0;
    sent_writebacks[window] = 0;
    first_reads[window] = 0;
    first_writebacks[window] = 0;
    stretch = 0;
    for (int unsigned cycle = 0; cycle < 4000; cycle++) begin
      int unsigned pulls_now;
      fault_full_top_up(mix, queued);
      tick(1);
      if (obs_o.issue_valid && obs_o.issue_first) begin
        counts[window]++;
        stretch++;
        if (obs_o.issue_req == ReqWriteback) first_writebacks[window]++;
        else first_reads[window]++;
      end
      if (mesh.req_valid) begin
        if (mesh.req_flit.op == ReqWriteback) sent_writebacks[window]++;
        else sent_reads[window]++;
        if (mesh.req_flit.op == ReqRdShared) sent_shared[window]++;
      end
      if (mesh.req_credits > 0) unused_credit_cycles++;
      if (SpecReqCredits - mesh.req_credits < fewest_in_use)
        fewest_in_use = SpecReqCredits - mesh.req_credits;
      in_use_sum += SpecReqCredits - mesh.req_credits;
      if (mix == FullReadsHalfShared) fault_full_count_shared(shared_grants, shared_exclusive);

      // Count the WB_PULLs whose beat 0 went out in the same step, and those that waited while
      // the data-in link was free
      pulls_now = 0;
      foreach (cores[core]) pulls_now += cores[core].pulls;
      if (pulls_now > pulls) begin
        pulls_seen += pulls_now - pulls;
        if (mesh.din_valid && mesh.din_flit.beat == 1'b0) prompt_beats++;
        if (!mesh.din_valid) idle_link_pulls++;
      end
      pulls = pulls_now;

      // Print each 1000 cycles of the window
      if (cycle % 1000 == 999) begin
        tb_info($sformatf("window %0d, cycles %0d to %0d: %0d lookups", window, cycle - 999,
                          cycle, stretch));
        stretch = 0;
      end
    end
    if (mix == FullReadsHalfShared)
      tb_info($sformatf(
              "window %0d: %0d lookups in 4000 cycles (%0d reads, %0d write-backs), %0d RD_UNIQUE, %0d RD_SHARED and %0d WRITEBACK sent",
              window, counts[window], first_reads[window], first_writebacks[window],
              sent_reads[window] - sent_shared[window], sent_shared[window],
              sent_writebacks[window]));
    else
      tb_info($sformatf(
              "window %0d: %0d lookups in 4000 cycles (%0d reads, %0d write-backs), %0d RD_UNIQUE and %0d WRITEBACK sent",
              window, counts[window], first_reads[window], first_writebacks[window],
              sent_reads[window], sent_writebacks[window]));
  end
  window_stores = queued.silent_stores - window_stores;
  window_store_writebacks = queued.silent_writebacks - window_store_writebacks;

  // Report the stimulus as it ran
  tb_info($sformatf(
          "request credits in use: at least %0d of %0d, %0d.%02d on average, %0d of 16000 cycles with a credit held by the mesh stop",
          fewest_in_use, SpecReqCredits, in_use_sum / 16000, (in_use_sum % 16000) * 100 / 16000,
          unused_credit_cycles));
  if (mix == FullReadsHalfShared)
    tb_info($sformatf(
            "requests queued after the placement: %0d RD_UNIQUE, %0d RD_SHARED, %0d WRITEBACK",
            queued.unique_reads, queued.shared_reads, queued.writebacks));
  else
    tb_info($sformatf("requests queued after the placement: %0d RD_UNIQUE, %0d WRITEBACK",
                      queued.unique_reads, queued.writebacks));
  tb_info($sformatf(
          "%0d of %0d WB_PULLs had beat 0 on the link in the next cycle, %0d waited with the link free",
          prompt_beats, pulls_seen, idle_link_pulls));
  tb_info($sformatf(
          "data-in credits returned %0d to %0d cycles after their beats, shortest loop %0d cycles, %0d cycles with a beat waiting for a credit",
          mesh.din_return_min, mesh.din_return_max, mesh.din_loop_min,
          mesh.din_starved - din_starved));
  expect_true(unused_credit_cycles == 0, $sformatf(
              "stimulus: the mesh stop held a request credit in %0d cycles", unused_credit_cycles));
  expect_true(idle_link_pulls == 0, $sformatf(
              "stimulus: %0d WB_PULLs waited with the data-in link free", idle_link_pulls));
  expect_true(mesh.din_returns > 0 && mesh.din_return_min == 2 && mesh.din_return_max == 2,
              $sformatf("data-in credits returned %0d to %0d cycles after their beats, expected 2",
                        mesh.din_return_min, mesh.din_return_max));

  // Check that the shared mix sent what it should, and that no other core held its lines
  if (mix == FullReadsHalfShared) begin
    reads_sent  = 0;
    shared_sent = 0;
    foreach (counts[window]) begin
      reads_sent  += sent_reads[window];
      shared_sent += sent_shared[window];
    end
    tb_info($sformatf(
            "windows: %0d of %0d reads sent were RD_SHARED, %0d RD_SHARED granted, %0d of them E",
            shared_sent, reads_sent, shared_grants, shared_exclusive));
    tb_info($sformatf(
            "windows: %0d E lines stored without a message, %0d of them written back at once",
            window_stores, window_store_writebacks));
    expect_true(reads_sent > 0 && shared_sent * 100 >= reads_sent * 45 &&
                shared_sent * 100 <= reads_sent * 55, $sformatf(
                "stimulus: %0d of %0d reads sent in the windows were RD_SHARED, expected 45%% to 55%%",
                shared_sent, reads_sent));
    expect_true(shared_grants > 0 && shared_exclusive == shared_grants, $sformatf(
                "%0d of %0d RD_SHARED grants in the windows were E, expected every one",
                shared_exclusive, shared_grants));
    expect_true(window_stores > 0 && window_store_writebacks > 0, $sformatf(
                "stimulus: %0d silent stores to E lines in the windows, %0d written back at once",
                window_stores, window_store_writebacks));
  end

  expect_true(memory.reads == reads, $sformatf(
              "no memory read after the placement (%0d in the warm-up, %0d in the windows)",
              warm_reads, memory.reads - reads - warm_reads));
  wait_idle(20000);
  fault_hit_judge(name, counts);
endtask

// All-hit traffic with every request credit in use reaches 7 lookups in 8 cycles in every window
task automatic test_all_hit_random_full_queue();
  fault_full_queue(FullReadsUnique, "all_hit_random_full_queue");
endtask

// The same with half the reads RD_SHARED, each granted E, stored to and written back
task automatic test_all_hit_random_shared();
  fault_full_queue(FullReadsHalfShared, "all_hit_random_shared");
endtask

// Wait until some cores hold a number of snoops back
task automatic fault_wait_held(int unsigned holders[$], int unsigned count, string what);
  longint unsigned start;
  int unsigned held;
  start = tb_cycle;
  forever begin
    held = 0;
    foreach (holders[index]) held += cores[holders[index]].held_q.size();
    if (held >= count) break;
    if (tb_cycle - start > 5000)
      fail_now($sformatf("scenario: %s, %0d of %0d snoops held", what, held, count));
    tick(1);
  end
  tb_info($sformatf("%s, %0d snoops held", what, held));
endtask

// A filter MIGRATE with release displaces the entry of a line whose RD_UNIQUE or UPGRADE has
// made its first pass. After the commit the request needs a filter way in a full set whose
// every line has an active tracker (entry_busy clear), or a victim while every shared
// back-invalidation entry is held (entry_busy set), so it is turned back and sleeps. With
// llc_miss set the line is first pushed out of the LLC by lines of logical chunk 1, which
// shares the LLC chunk but not the filter chunk. The line's BACK_INV round must wait until the
// request has finished. With second_entry set, reads of new lines in the line's filter set push
// the request's new entry out while that round is held, and the second entry of the line must
// send nothing until the first has its answers.
task automatic fault_started_request(bit entry_busy, bit llc_miss, req_op_e op, bit second_entry);
  longint unsigned ready;
  longint unsigned commit;
  longint unsigned released;
  longint unsigned last;
  line_addr_t lines[$];
  line_addr_t line;
  int unsigned sharers[$];
  int unsigned blockers[$];
  int unsigned extra_cores[$];
  int extra_uids[$];
  int unsigned requester;
  int unsigned fillers;
  int unsigned holder;
  int unsigned txn;
  int unsigned early_snoops;
  int unsigned turned_back;
  int unsigned first_round;
  longint unsigned held_until;
  int uid;
  int other;
  core_done_t done;
  string passes;
  string binvs;
  string sleep;
  bit missed;
  bit error;

  reset_dut(16);
  wait_ready(ready);
  mig_binv_seen.delete();
  mig_give(1'b0, 0, 0, 1);
  mig_give(1'b1, 0, 0, 1);
  mig_give(1'b1, 0, 1, 1);
  mig_map(0, 0, 0, 0, 1);
  if (llc_miss) begin
    mig_give(1'b1, 1, 0, 1);
    mig_map(0, 1, 0, 1, 1);
  end
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM of domain 1");
  mig_set_budget(1, 4);
  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'(1);
    cores[core].capacity = 256;
    cores[core].snoop_delay_max = 0;
    cores[core].hold_back_inv = 1'b0;
    cores[core].hold_snoops = 1'b0;
  end
  sleep = {entry_busy ? "entry sleep" : "way sleep", llc_miss ? ", LLC miss" : ""};

  // Cores: fillers, three sharers of the line and the requester
  requester = NumCores - 1;
  sharers = '{NumCores - 4, NumCores - 3, NumCores - 2};
  fillers = NumCores - 4;
  line = tb_addr(1, 0, 5, TbCfg.ColumnWays + 2);

  // Fill column 0 with modified lines, the offset of the line from filler 0 only
  mig_lines(1, 0, 1, TbCfg.ColumnWays, lines);
  foreach (lines[index]) begin
    holder = lines[index][OffsetBits-1:0] == 5 ? 0 : 1 + index % (fillers - 1);
    request(holder, ReqRdUnique, lines[index], uid);
  end
  wait_idle(20000);

  // Fill column 1 with clean lines, and share the line among three cores
  lines.delete();
  mig_lines(1, 0, 1 + TbCfg.ColumnWays, TbCfg.ColumnWays, lines);
  foreach (lines[index]) begin
    if (lines[index] == line) begin
      foreach (sharers[number]) begin
        request(sharers[number], ReqRdShared, line, uid);
        wait_idle(2000);
      end
    end else request(1 + index % (fillers - 1), ReqRdShared, lines[index], uid);
  end
  wait_idle(20000);
  if (op == ReqUpgrade) begin
    request(requester, ReqRdShared, line, uid);
    wait_idle(2000);
  end

  // Place four lines of logical chunk 1 in the line's LLC set, one at a time
  if (llc_miss) begin
    for (int unsigned tag = 60; tag < 60 + TbCfg.ColumnWays; tag++) begin
      request(1, ReqRdShared, tb_addr(1, 1, 5, tag), other);
      wait_idle(2000);
    end
  end
  tb_info($sformatf("%s, %s: filter columns 0 and 1 full, %s shared by cores %0d to %0d",
                    req_str(op), sleep, addr_str(line), sharers[0],
                    op == ReqUpgrade ? requester : sharers[2]));

  // Hold every BACK_INV, the fillers' until the release and the others' 1,500 cycles longer
  for (int unsigned core = 0; core < NumCores; core++) cores[core].hold_back_inv = 1'b1;

  if (entry_busy) begin
    // Take every shared back-invalidation entry with the victims of reads at other offsets
    for (int unsigned index = 0; index < TbCfg.BinvShared; index++) begin
      int unsigned offset;
      offset = index % (TbCfg.BlockSets - 1);
      if (offset >= 5) offset++;
      request(sharers[index%3], ReqRdShared, tb_addr(1, 0, offset, 40 + index), other);
      extra_uids.push_back(other);
      extra_cores.push_back(sharers[index%3]);
    end
    mig_wait_all(extra_cores, extra_uids, 5000);
    for (int unsigned core = 0; core < NumCores; core++) blockers.push_back(core);
    fault_wait_held(blockers, TbCfg.BinvShared, "every shared back-invalidation entry taken");
  end else begin
    // Give the column 0 lines of the line's offset active trackers: reads that wait for core 0
    cores[0].hold_snoops = 1'b1;
    for (int unsigned tag = 1; tag <= TbCfg.ColumnWays; tag++)
      request(1 + (tag - 1) % (fillers - 1), ReqRdShared, tb_addr(1, 0, 5, tag), other);
    blockers.push_back(0);
    fault_wait_held(blockers, TbCfg.ColumnWays, "column 0 of the line's set held by reads");
  end

  // Start the request with its snoops held, then gather column 1 into column 0
  foreach (sharers[number]) cores[sharers[number]].hold_snoops = 1'b1;
  mig_issue_watch = 1'b1;
  request(requester, op, line, uid);
  txn = protocol_txn(requester, uid);
  order_watch_start(requester, txn, line);
  mig_push(CmdMigrateRelease, 1'b1, 1'b1, 1, 0, 0, 0, 0, 1, 0, 0, error);
  expect_true(!error, "filter MIGRATE with release pushed");
  mig_wait_window(1'b1, "filter window");
  commit = mig_commit_slot(1'b1);
  foreach (sharers[number]) begin
    cores[sharers[number]].hold_snoops = 1'b0;
    cores[sharers[number]].release_snoops();
  end
  tb_info($sformatf("%s of %s first issued in cycle %0d, filter window closed from cycle %0d",
                    req_str(op), addr_str(line),
                    mig_first_issue.exists(requester * 256 + txn) ?
                        mig_first_issue[requester * 256 + txn] : 0, mesh.sf_closed_from));

  // Free the ways or entries well after the commit, while the line's round is still held
  while (mesh.sf_closed_prev) tick(1);
  tick(1500);
  released = tb_cycle;
  for (int unsigned core = 0; core < fillers; core++) begin
    cores[core].hold_back_inv = 1'b0;
    cores[core].hold_snoops = 1'b0;
    cores[core].release_held();
  end
  tb_info($sformatf("%s released, %s %s", entry_busy ? "entries" : "ways", req_str(op),
                    cores[requester].done_log.exists(uid) ? "done" : "still open"));
  tick(1500);
  tb_info($sformatf("%s %s while the round is held", req_str(op),
                    cores[requester].done_log.exists(uid) ? "done" : "still open"));
  if (second_entry) fault_second_entry(requester, uid, line, sharers.size(), fillers, first_round);
  held_until = tb_cycle;
  foreach (cores[core]) begin
    cores[core].hold_back_inv = 1'b0;
    cores[core].release_held();
  end
  tick(1000);
  foreach (cores[core])
    if (!cores[core].idle())
      tb_info($sformatf("core %0d: %0d open, %0d held and %0d waiting snoops, %0d data lines",
                        core, cores[core].txns.num(), cores[core].held_q.size(),
                        cores[core].snoop_q.size(), cores[core].din_q.size()));
  wait_done(requester, uid, done);
  expect_true(!done.error && done.state == MesiM, $sformatf(
              "%s of %s granted M (%s)", req_str(op), addr_str(line), mesi_str(done.state)));
  mig_expect_result(CmdOk, "filter MIGRATE with release");
  mig_issue_watch = 1'b0;
  wait_idle(20000);

  // Passes of the request as the observation port showed them
  passes = "";
  foreach (order_watch_passes[index]) begin
    passes = {passes, $sformatf(" %0d (%s", order_watch_passes[index],
                                order_watch_kinds[index].name())};
    if (order_watch_firsts[index]) passes = {passes, ", first"};
    passes = {passes, ")"};
  end
  binvs = "";
  foreach (order_watch_binvs[index])
    binvs = {binvs, $sformatf(" %0d (core %0d)", order_watch_binvs[index],
                              order_watch_binv_cores[index])};
  tb_info($sformatf("passes of core %0d txn %0d in cycles%s", requester, txn, passes));
  tb_info($sformatf("commit slot %0d, release %0d, grant %0d, COMP_ACK %0d", commit, released,
                    order_watch_grant, order_watch_ack));
  tb_info($sformatf("BACK_INV of %s in cycles%s", addr_str(line), binvs));

  // Fail unless the request snooped before the close, and after the commit was turned back
  // until the release. A pass that the request issues again with the same kind was turned back.
  turned_back = 0;
  last = order_watch_passes.size() > 0 ? order_watch_passes[$] : 0;
  foreach (order_watch_passes[index]) begin
    bit again;
    again = 1'b0;
    for (int later = index + 1; later < order_watch_passes.size(); later++)
      if (order_watch_kinds[later] == order_watch_kinds[index]) again = 1'b1;
    if (order_watch_passes[index] > commit + 1 && again) turned_back++;
  end
  early_snoops = 0;
  foreach (order_watch_snoops[index])
    if (order_watch_snoops[index] < mesh.sf_closed_from) early_snoops++;
  missed = model.last_mem_read.exists(line) && order_watch_passes.size() > 0 &&
      model.last_mem_read[line] > order_watch_passes[0];
  if (order_watch_passes.size() == 0 || !order_watch_firsts[0] ||
      order_watch_passes[0] >= mesh.sf_closed_from)
    tb_error($sformatf("scenario: %s, %s: no first pass before the close", req_str(op), sleep));
  if (early_snoops == 0)
    tb_error($sformatf("scenario: %s, %s: no snoop of the line before the close", req_str(op),
                       sleep));
  if (order_watch_grant == 0 || order_watch_ack == 0)
    tb_error($sformatf("scenario: %s, %s: no grant or COMP_ACK", req_str(op), sleep));
  if (turned_back == 0)
    tb_error($sformatf("scenario: %s, %s: no pass after the commit was turned back", req_str(op),
                       sleep));
  if (missed != llc_miss)
    tb_error($sformatf("scenario: %s, %s: the line was %s memory after the first pass",
                       req_str(op), sleep, missed ? "read from" : "not read from"));
  if (last <= released)
    tb_error($sformatf("scenario: %s, %s: last pass in cycle %0d, before the release in cycle %0d",
                       req_str(op), sleep, last, released));
  tb_info($sformatf("%s, %s: %0d passes turned back after the commit, last pass %0d cycles after the release",
                    req_str(op), sleep, turned_back, last - released));

  // The second entry's BACK_INV goes to the requester, and only once the first round is answered
  if (second_entry) begin
    bit later;
    later = 1'b0;
    for (int unsigned index = first_round; index < order_watch_binvs.size(); index++) begin
      if (order_watch_binv_open[index] != 0)
        tb_error($sformatf(
                 "second entry: BACK_INV of %s to core %0d in cycle %0d while %0d BACK_INV of the line are unanswered (first round held until cycle %0d)",
                 addr_str(line), order_watch_binv_cores[index], order_watch_binvs[index],
                 order_watch_binv_open[index], held_until));
      else if (order_watch_binv_cores[index] == requester && order_watch_binvs[index] > held_until)
        later = 1'b1;
    end
    if (!later)
      tb_error($sformatf("scenario: second entry: no BACK_INV of %s to core %0d after the release",
                         addr_str(line), requester));
    order_watch = 1'b0;
    recheck_read_back(1, line, "second entry");
  end
  order_watch = 1'b0;
endtask

// Wait for the request and its line's BACK_INV round, then read enough new lines of the line's
// filter set to push the request's own entry out while the round is held
task automatic fault_second_entry(int unsigned requester, int uid, line_addr_t line,
                                  int unsigned listed, int unsigned fillers,
                                  output int unsigned first_round);
  core_done_t done;
  longint unsigned start;
  wait_done(requester, uid, done);
  start = tb_cycle;
  while (order_watch_binvs.size() < listed) begin
    tick(1);
    if (tb_cycle - start > 5000)
      fail_now($sformatf("scenario: second entry: %0d of %0d BACK_INV of %s sent",
                         order_watch_binvs.size(), listed, addr_str(line)));
  end
  first_round = order_watch_binvs.size();
  tb_info($sformatf("second entry: first round of %s sent to %0d cores by cycle %0d",
                    addr_str(line), first_round, order_watch_binvs[first_round - 1]));

  // Read twice as many new lines of the set as a column has ways
  for (int unsigned tag = 100; tag < 100 + 2 * TbCfg.ColumnWays; tag++) begin
    do_request(1 + tag % (fillers - 1), ReqRdShared, tb_addr(1, 0, 5, tag), done);
    expect_true(!done.error, $sformatf("second entry: read of tag %0d", tag));
  end
  tick(200);
  tb_info($sformatf("second entry: %0d BACK_INV of %s after the reads, first round still held",
                    order_watch_binvs.size() - first_round, addr_str(line)));
endtask

task automatic test_binv_after_started_request();
  watchdog_limit = 1000000;
  request_limit = 20000;
  fault_started_request(1'b0, 1'b0, ReqRdUnique, 1'b0);
  fault_started_request(1'b0, 1'b0, ReqUpgrade, 1'b0);
  fault_started_request(1'b0, 1'b1, ReqRdUnique, 1'b0);
  fault_started_request(1'b1, 1'b0, ReqRdUnique, 1'b0);
  fault_started_request(1'b1, 1'b0, ReqUpgrade, 1'b0);
  fault_started_request(1'b1, 1'b1, ReqRdUnique, 1'b0);
endtask

task automatic test_binv_second_entry();
  watchdog_limit = 400000;
  request_limit = 20000;
  fault_started_request(1'b0, 1'b0, ReqRdUnique, 1'b1);
endtask

task automatic run_fault_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reg_reserved_bits": test_reg_reserved_bits();
    "reg_refused_index_data": test_reg_refused_index_data();
    "wb_done_holds_line": test_wb_done_holds_line();
    "flush_error_before_binv": test_flush_error_before_binv();
    "binv_after_started_request": test_binv_after_started_request();
    "binv_second_entry": test_binv_second_entry();
    "all_hit_random_windows": test_all_hit_random_windows();
    "all_hit_random_full_queue": test_all_hit_random_full_queue();
    "all_hit_random_shared": test_all_hit_random_shared();
    default: found = 1'b0;
  endcase
endtask
