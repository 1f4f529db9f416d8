// Tests, selected at run time by +TEST

// Interval count that the profile tests and the reset test last read
logic [15:0] profile_intervals;

int unsigned std_lchunks[$] = '{0, 1, 2, 3};

// Reset, wait for the sweep and set up static partitions for some domains
task automatic start_block(int unsigned domains);
  longint unsigned ready;
  reset_dut(16);
  wait_ready(ready);
  setup_partitions(domains);
endtask

task automatic setup_partitions(int unsigned domains);
  for (int unsigned index = 0; index < domains; index++) begin
    setup_domain(index + 1, index, partition_chunks * index, partition_chunks,
                 index % NumColumns, std_lchunks);
  end
  foreach (cores[core]) cores[core].domain = domain_id_t'((core % domains) + 1);
  tb_info("partitions set up");
endtask

task automatic request(int unsigned core, req_op_e op, line_addr_t addr, output int uid);
  longint unsigned start;
  start = tb_cycle;
  uid   = cores[core].issue(op, addr);
  while (uid < 0) begin
    tick(1);
    if (tb_cycle - start > 5000)
      fail_now($sformatf("core %0d could not send %s %s", core, req_str(op), addr_str(addr)));
    uid = cores[core].issue(op, addr);
  end
endtask

task automatic wait_done(int unsigned core, int uid, output core_done_t done);
  longint unsigned start;
  start = tb_cycle;
  while (!cores[core].done_log.exists(
      uid
  )) begin
    tick(1);
    if (tb_cycle - start > request_limit) begin
      tb_info($sformatf(
              "credits held: request %0d, completion-in %0d, data-in %0d; core %0d queues: %0d requests, %0d responses, %0d data lines",
              mesh.req_credits,
              mesh.rsp_credits,
              mesh.din_credits,
              core,
              cores[core].req_q.size(),
              cores[core].rsp_q.size(),
              cores[core].din_q.size()
              ));
      fail_now($sformatf("core %0d request %0d not completed within %0d cycles", core, uid,
                         request_limit));
    end
  end
  done = cores[core].done_log[uid];
  tb_info($sformatf(
          "core %0d %s %s done: %s%s after %0d cycles",
          core,
          req_str(
              done.op
          ),
          addr_str(
              done.addr
          ),
          done.error ? "error" : "granted ",
          done.error ? "" : mesi_str(
              done.state
          ),
          done.cycle - done.start
          ));
endtask

task automatic do_request(int unsigned core, req_op_e op, line_addr_t addr,
                          output core_done_t done);
  int uid;
  request(core, op, addr, uid);
  wait_done(core, uid, done);
endtask

function automatic void report_hit_latency();
  if (mesh.hits > 0) begin
    $display("MEASURE read_hit_latency_min %0d %0d", mesh.hit_latency_min, SpecHitLatency);
    $display("MEASURE read_hit_latency_max %0d %0d", mesh.hit_latency_max, SpecHitLatency);
  end
endfunction

// Initialization sweep, then one read miss
task automatic test_smoke_read_miss();
  core_done_t  done;
  line_addr_t  addr;
  int unsigned reads;

  addr = tb_addr(1, 0, 3, 5);
  start_block(1);
  reads = memory.reads;
  do_request(0, ReqRdShared, addr, done);
  expect_true(!done.error && done.with_data, "read miss completes with data");
  expect_true(done.state == MesiE, "RD_SHARED with no other holder is granted E");
  expect_true(memory.reads == reads + 1, "the miss reads memory once");
  expect_true(mesh.hits == 0, "a miss is not counted as a hit");
  wait_idle(2000);
endtask

// A read of a line held shared in the LLC is a plain hit at the fixed latency
task automatic test_smoke_read_hit();
  core_done_t  done;
  line_addr_t  addr;
  int unsigned reads;
  int unsigned hits;

  addr = tb_addr(1, 1, 7, 9);
  start_block(1);
  do_request(0, ReqRdShared, addr, done);
  expect_true(done.state == MesiE, "first reader is granted E");
  do_request(1, ReqRdShared, addr, done);
  expect_true(done.state == MesiS, "a reader while another core holds E is granted S");
  expect_true(cores[0].state_of(addr) == MesiS, "the E holder was snooped to S");

  reads = memory.reads;
  hits  = mesh.hits;
  do_request(2, ReqRdShared, addr, done);
  expect_true(done.state == MesiS, "a reader of a shared line is granted S");
  expect_true(mesh.hits == hits + 1, "the third read is a plain hit");
  expect_true(memory.reads == reads, "a hit reads no memory");
  wait_idle(2000);
  report_hit_latency();
endtask

// A modified line written back and read by another core
task automatic test_smoke_writeback();
  core_done_t  done;
  line_addr_t  addr;
  int unsigned reads;
  int unsigned hits;

  addr = tb_addr(1, 2, 1, 3);
  start_block(1);
  do_request(0, ReqRdUnique, addr, done);
  expect_true(done.state == MesiM, "RD_UNIQUE is granted M");
  expect_true(model.latest_of(addr) == 1, "the core wrote the line");

  do_request(0, ReqWriteback, addr, done);
  expect_true(!done.error, "the write-back completes");

  reads = memory.reads;
  hits  = mesh.hits;
  do_request(1, ReqRdShared, addr, done);
  expect_true(done.state == MesiE, "after the owner's write-back a reader is granted E");
  expect_true(mesh.hits == hits + 1, "the written-back line is a plain hit");
  expect_true(memory.reads == reads, "the hit reads no memory");
  wait_idle(2000);
  report_hit_latency();
endtask

// A read miss, a hit, a write-back and one LLC window, short enough for the netlist
task automatic test_smoke_mix();
  core_done_t done;
  line_addr_t clean;
  line_addr_t dirty;
  longint unsigned ready;
  int unsigned lchunks[$];
  int unsigned reads;
  int unsigned hits;
  bit error;

  // Give domain 1 column 0 of chunk 0 for logical chunk 0 and column 1 as the destination
  clean   = tb_addr(1, 0, 3, 5);
  dirty   = tb_addr(1, 0, 6, 2);
  lchunks = '{0};
  reset_dut(16);
  wait_ready(ready);
  setup_domain(1, 0, 0, 1, 0, lchunks);
  table_write_ok(TblLlcOwner, 0, 0, 1, owner_value(1'b0, 1), "LLC destination owner");
  reg_write(RegBudgetBase + 4, 32'd1, error);
  expect_true(!error, "budget written");
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  // Read miss
  reads = memory.reads;
  do_request(0, ReqRdShared, clean, done);
  expect_true(!done.error && done.state == MesiE, "the read miss is granted E");
  expect_true(memory.reads == reads + 1, "the miss reads memory once");

  // Share the line, then hit it
  do_request(1, ReqRdShared, clean, done);
  expect_true(done.state == MesiS, "a second reader is granted S");
  hits  = mesh.hits;
  reads = memory.reads;
  do_request(2, ReqRdShared, clean, done);
  expect_true(done.state == MesiS && mesh.hits == hits + 1, "the third read is a plain hit");
  expect_true(memory.reads == reads, "the hit reads no memory");

  // Write back a modified line
  do_request(3, ReqRdUnique, dirty, done);
  expect_true(done.state == MesiM, "RD_UNIQUE is granted M");
  do_request(3, ReqWriteback, dirty, done);
  expect_true(!done.error, "the write-back completes");

  // Move both lines in one window and hit them in the new column
  migrate_and_measure(1'b0, 0, 0, 1, "smoke");
  hits  = mesh.hits;
  reads = memory.reads;
  do_request(0, ReqRdShared, dirty, done);
  expect_true(!done.error && done.state == MesiE, "the moved dirty line is granted E");
  do_request(3, ReqRdShared, clean, done);
  expect_true(!done.error && done.state == MesiS, "the moved clean line is granted S");
  expect_true(mesh.hits == hits + 2, "both moved lines hit");
  expect_true(memory.reads == reads, "the moved lines read no memory");
  wait_idle(2000);
  report_hit_latency();
endtask

// Write back every modified line and drop the clean ones
task automatic empty_caches();
  line_addr_t addr;
  foreach (cores[core]) begin
    while (cores[core].pick_line(
        MesiI, addr
    )) begin
      if (cores[core].state_of(addr) == MesiM) void'(cores[core].issue(ReqWriteback, addr));
      else void'(cores[core].drop(addr));
      if (cores[core].wbuf.num() >= cores[core].wb_capacity) tick(20);
    end
  end
  wait_idle(20000);
endtask

// Read back every line of the resident domains and check it against the model
task automatic final_check(int unsigned domains);
  line_addr_t lines[$];
  core_done_t done;
  foreach (model.latest[addr]) lines.push_back(addr);
  tb_info($sformatf("final check: reading back %0d lines", lines.size()));
  foreach (lines[index]) begin
    int unsigned domain;
    int unsigned core;
    domain = int'(lines[index][36+:6]);
    if (domain == 0 || domain > domains || model.lost.exists(lines[index])) continue;
    core = domain - 1;
    if (cores[core].state_of(lines[index]) != MesiI) continue;
    do_request(core, ReqRdShared, lines[index], done);
    expect_true(!done.error, $sformatf("final read of %s completes", addr_str(lines[index])));
    void'(cores[core].drop(lines[index]));
  end
endtask

// RD_SHARED, entry lists only the requester: E, no snoop
task automatic test_row_rds_self();
  core_done_t  done;
  line_addr_t  addr;
  int unsigned snoops;
  int unsigned hits;

  addr = tb_addr(1, 0, 4, 2);
  start_block(1);
  do_request(0, ReqRdShared, addr, done);
  expect_true(done.state == MesiE, "first RD_SHARED granted E");
  expect_true(cores[0].drop(addr), "core drops its clean copy");
  snoops = model.snoops_seen;
  hits   = mesh.hits;
  do_request(0, ReqRdShared, addr, done);
  expect_true(done.state == MesiE, "RD_SHARED with an entry of only the requester granted E");
  expect_true(model.snoops_seen == snoops, "no snoop for the requester's own entry");
  expect_true(mesh.hits == hits + 1, "the filled line hits");
  wait_idle(2000);
endtask

// RD_SHARED, exclusive owner with dirty data: SNP_SHARED, DATA, S, data kept in the LLC
task automatic test_row_rds_owner();
  core_done_t  done;
  line_addr_t  addr;
  int unsigned reads;

  addr = tb_addr(1, 1, 2, 6);
  start_block(1);
  do_request(0, ReqRdUnique, addr, done);
  expect_true(done.state == MesiM && model.latest_of(addr) == 1, "owner holds M, version 1");
  do_request(1, ReqRdShared, addr, done);
  expect_true(done.state == MesiS, "reader of an owned line granted S");
  expect_true(cores[0].snoops_got[SnpShared] == 1, "owner got one SNP_SHARED");
  expect_true(cores[0].state_of(addr) == MesiS, "owner kept a shared copy");

  // Both copies are clean now, so the dirty data must be in the LLC
  void'(cores[0].drop(addr));
  void'(cores[1].drop(addr));
  reads = memory.reads;
  do_request(2, ReqRdShared, addr, done);
  expect_true(done.state == MesiS, "reader with stale sharers listed granted S");
  expect_true(memory.reads == reads, "snooped dirty data served from the LLC");
  wait_idle(2000);
endtask

// RD_UNIQUE with no other holder, and with the requester's own entry
task automatic test_row_rdu_none();
  core_done_t  done;
  line_addr_t  addr;
  int unsigned snoops;

  addr = tb_addr(1, 2, 9, 4);
  start_block(1);
  snoops = model.snoops_seen;
  do_request(0, ReqRdUnique, addr, done);
  expect_true(done.state == MesiM && done.with_data, "RD_UNIQUE of an unheld line granted M");
  expect_true(model.snoops_seen == snoops, "no snoop");

  addr = tb_addr(1, 2, 10, 4);
  do_request(1, ReqRdShared, addr, done);
  void'(cores[1].drop(addr));
  do_request(1, ReqRdUnique, addr, done);
  expect_true(done.state == MesiM, "RD_UNIQUE with only the requester listed granted M");
  expect_true(model.snoops_seen == snoops, "still no snoop");
  wait_idle(2000);
endtask

// RD_UNIQUE with other sharers, then with a modified owner
task automatic test_row_rdu_others();
  core_done_t done;
  line_addr_t addr;

  addr = tb_addr(1, 3, 5, 7);
  start_block(1);
  do_request(0, ReqRdShared, addr, done);
  do_request(1, ReqRdShared, addr, done);
  do_request(2, ReqRdUnique, addr, done);
  expect_true(done.state == MesiM, "RD_UNIQUE granted M");
  expect_true(cores[0].snoops_got[SnpInv] == 1 && cores[1].snoops_got[SnpInv] == 1,
              "each sharer got SNP_INV");
  expect_true(cores[0].state_of(addr) == MesiI && cores[1].state_of(addr) == MesiI,
              "sharers invalidated");

  do_request(3, ReqRdUnique, addr, done);
  expect_true(done.state == MesiM, "RD_UNIQUE of a modified line granted M");
  expect_true(cores[2].snoops_got[SnpInv] == 1, "the owner got SNP_INV");
  expect_true(model.latest_of(addr) == 2, "both owners wrote the line");
  wait_idle(2000);
endtask

// UPGRADE from a listed sharer: SNP_INV to the others and a dataless grant
task automatic test_row_upg_listed();
  core_done_t done;
  line_addr_t addr;

  addr = tb_addr(1, 0, 11, 8);
  start_block(1);
  do_request(0, ReqRdShared, addr, done);
  do_request(1, ReqRdShared, addr, done);
  expect_true(cores[0].state_of(addr) == MesiS, "both cores share the line");
  do_request(0, ReqUpgrade, addr, done);
  expect_true(!done.error && !done.with_data && done.state == MesiM, "dataless GRANT of M");
  expect_true(cores[1].snoops_got[SnpInv] == 1 && cores[1].state_of(addr) == MesiI,
              "the other sharer invalidated");
  wait_idle(2000);
endtask

// UPGRADE that arrives after an earlier RD_UNIQUE took the line away
task automatic test_row_upg_unlisted();
  core_done_t done;
  line_addr_t addr;
  int first;
  int second;
  int unsigned sent;

  addr = tb_addr(1, 1, 12, 8);
  start_block(1);
  do_request(0, ReqRdShared, addr, done);
  do_request(1, ReqRdShared, addr, done);

  sent = mesh.reqs_sent;
  request(2, ReqRdUnique, addr, first);
  while (mesh.reqs_sent == sent) tick(1);
  request(0, ReqUpgrade, addr, second);
  wait_done(2, first, done);
  expect_true(done.state == MesiM, "RD_UNIQUE granted M");
  wait_done(0, second, done);
  expect_true(done.with_data && done.state == MesiM,
              "UPGRADE of an invalidated sharer answered with data and M");
  expect_true(model.latest_of(addr) == 2, "both writers' versions in order");
  wait_idle(2000);
endtask

// WRITEBACK from the owner: pull, LLC, entry removed
task automatic test_row_wb_owner();
  core_done_t  done;
  line_addr_t  addr;
  int unsigned snoops;

  addr = tb_addr(1, 2, 13, 3);
  start_block(1);
  do_request(0, ReqRdUnique, addr, done);
  do_request(0, ReqWriteback, addr, done);
  expect_true(!done.error && cores[0].pulls == 1, "write-back pulled once and done");
  snoops = model.snoops_seen;
  do_request(1, ReqRdUnique, addr, done);
  expect_true(done.state == MesiM, "the line is free after the write-back");
  expect_true(model.snoops_seen == snoops, "the old owner is no longer listed");
  wait_idle(2000);
endtask

// WRITEBACK that lost a race with a RD_UNIQUE: snooped from the buffer, then discarded
task automatic test_row_wb_stale();
  core_done_t done;
  line_addr_t addr;
  int first;
  int second;
  int unsigned sent;

  addr = tb_addr(1, 3, 14, 3);
  start_block(1);
  do_request(0, ReqRdUnique, addr, done);

  sent = mesh.reqs_sent;
  request(1, ReqRdUnique, addr, first);
  while (mesh.reqs_sent == sent) tick(1);
  request(0, ReqWriteback, addr, second);
  wait_done(1, first, done);
  expect_true(done.state == MesiM, "the reader took the line from the write-back buffer");
  wait_done(0, second, done);
  expect_true(!done.error && cores[0].pulls == 1, "stale write-back still pulled and done");

  // Core 1 holds the newest version, so a reader must be sent to it
  do_request(2, ReqRdShared, addr, done);
  expect_true(done.state == MesiS, "the next reader is served by the new owner");
  expect_true(cores[1].snoops_got[SnpShared] == 1, "the new owner was snooped");
  wait_idle(2000);
endtask

// ERROR for a domain with no resident slot, WRITEBACK included
task automatic test_err_no_slot();
  core_done_t done;
  line_addr_t addr;
  longint unsigned ready;

  // Before any table write no domain is resident
  reset_dut(16);
  wait_ready(ready);
  cores[5].domain = domain_id_t'(9);
  addr = tb_addr(9, 0, 1, 1);
  do_request(5, ReqRdShared, addr, done);
  expect_true(done.error, "RD_SHARED from a non-resident domain answered with ERROR");
  do_request(5, ReqRdUnique, addr, done);
  expect_true(done.error, "RD_UNIQUE from a non-resident domain answered with ERROR");
  if (NumDomains < 64) begin
    cores[6].domain = domain_id_t'(NumDomains);
    do_request(6, ReqRdShared, addr, done);
    expect_true(done.error, "a domain ID out of range answered with ERROR");
  end
  expect_true(memory.reads == 0 && model.snoops_seen == 0, "refused reads touch nothing");
  check_error_log(ErrRequest, 9, addr, NumDomains < 64 ? 3 : 2);

  setup_partitions(1);

  addr = tb_addr(1, 0, 2, 1);
  do_request(0, ReqRdUnique, addr, done);
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b0, 1), "slot released");
  do_request(0, ReqWriteback, addr, done);
  expect_true(done.error && cores[0].pulls == 1,
              "WRITEBACK of a released domain pulled once, then refused");
  check_error_log(ErrWbNonResident, 1, addr);
  wait_idle(2000);
endtask

// ERROR for an invalid map entry
task automatic test_err_map();
  core_done_t  done;
  int unsigned reads;

  start_block(1);
  reads = memory.reads;
  do_request(0, ReqRdShared, tb_addr(1, 9, 0, 1), done);
  expect_true(done.error, "read through an invalid map entry answered with ERROR");
  do_request(0, ReqRdUnique, tb_addr(1, 9, 3, 1), done);
  expect_true(done.error, "RD_UNIQUE through an invalid map entry answered with ERROR");
  expect_true(memory.reads == reads, "no memory read");
  check_error_log(ErrRequest, 1, tb_addr(1, 9, 0, 1));
  do_request(0, ReqRdShared, tb_addr(1, 0, 0, 1), done);
  expect_true(!done.error, "a mapped line still works");
  wait_idle(2000);
endtask

// ERROR for a mapped chunk of which the domain owns no column
task automatic test_err_unowned();
  core_done_t done;
  longint unsigned ready;
  bit error;
  int unsigned chunk;

  chunk = 20;
  reset_dut(16);
  wait_ready(ready);
  table_write_ok(TblLlcOwner, 0, chunk, 1, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblSfOwner, 0, chunk, 1, owner_value(1'b0, 1), "filter owner");
  table_write_ok(TblLlcMap, 0, 12, 0, map_value(chunk, 0, 1'b1, 1), "LLC map");
  table_write_ok(TblSfMap, 0, 12, 0, map_value(chunk, 0, 1'b1, 1), "filter map");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  // Take the empty LLC block away while the map still points at it
  software_rules_kept = 1'b0;
  table_write(TblLlcOwner, 0, chunk, 1, owner_value(1'b1, 0), error);
  expect_true(!error, "owner write of an empty block accepted");
  do_request(0, ReqRdShared, tb_addr(1, 12, 5, 1), done);
  expect_true(done.error, "read of a chunk without an owned LLC column answered with ERROR");
  check_error_log(ErrRequest, 1, tb_addr(1, 12, 5, 1));
  wait_idle(2000);
endtask

// Register writes that break a rule are refused and change nothing
task automatic test_reg_reject();
  core_done_t done;
  bit error;
  line_addr_t addr;

  start_block(1);
  addr = tb_addr(1, 0, 6, 1);
  do_request(0, ReqRdShared, addr, done);

  table_write(TblCam, 3, 0, 0, cam_value(1'b1, 1), error);
  expect_true(error, "CAM write of a domain already resident refused");
  table_write(TblLlcMap, 0, 5, 0, map_value(1, 0, 1'b1, 1), error);
  expect_true(error, "map write to a slot with a valid CAM entry refused");
  table_write(TblLlcMap, 4, 5, 0, map_value(0, 0, 1'b1, 2), error);
  expect_true(error, "map entry to a chunk the domain owns no column of refused");
  table_write(TblLlcOwner, 0, 0, 0, owner_value(1'b1, 0), error);
  expect_true(error, "owner write of an occupied block refused");
  if (NumDomains < 64) begin
    table_write(TblCam, 5, 0, 0, cam_value(1'b1, NumDomains), error);
    expect_true(error, "CAM write of a domain ID out of range refused");
  end
  check_error_log(ErrRegister, 0, line_addr_t'(RegTblData), NumDomains < 64 ? 5 : 4);

  // The refused writes changed nothing
  void'(cores[0].drop(addr));
  do_request(0, ReqRdShared, addr, done);
  expect_true(!done.error && mesh.hits > 0, "the domain still hits its line");
  wait_idle(2000);
endtask

// Random multi-domain traffic with backpressure everywhere
task automatic test_random_multi();
  int unsigned domains;
  domains = 4;
  watchdog_limit = 400000;
  start_block(domains);
  mesh.set_backpressure(70);
  memory.set_backpressure(70);
  foreach (cores[core]) begin
    cores[core].keep_percent = 50;
    cores[core].snoop_delay_max = 6;
    cores[core].keep_log = 1'b0;
  end
  make_pool(domains, 96);
  traffic_mix = MixRandom;
  traffic_percent = 20;
  traffic_limit = 4000;
  traffic_issued = 0;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(100);
  traffic_on = 1'b0;
  tb_info($sformatf("random traffic sent %0d requests", traffic_issued));
  wait_idle(20000);
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  mesh.set_backpressure(100);
  memory.set_backpressure(100);
  final_check(domains);
  wait_idle(5000);
  report_hit_latency();
endtask

// Profile interval after the reset, long enough for the second traffic phase
localparam int unsigned ResetProfCycles = 60000;

// Reset in the middle of traffic, then traffic again
task automatic test_reset_mid_traffic();
  int unsigned domains;
  int unsigned listed[$];
  logic [31:0] value;
  bit error;
  snap_t counts;
  longint unsigned counted_from;

  domains = 2;
  watchdog_limit = 300000;
  start_block(domains);
  make_pool(domains, 64);
  foreach (cores[core]) cores[core].keep_log = 1'b0;
  mesh.set_backpressure(80);
  memory.set_backpressure(80);

  // Count in both banks before the reset: one interval ends, and the next is counting
  prof_start(1000);
  traffic_mix = MixRandom;
  traffic_percent = 30;
  traffic_limit = 100000;
  traffic_issued = 0;
  traffic_on = 1'b1;
  tick(1500);
  read_snapshot(1, counts);
  tb_info($sformatf("before the reset SNAP[1][0] reads %0d", counts[RL_LLC_SNAP_ALL_ACCESSES]));
  expect_true(counts[RL_LLC_SNAP_ALL_ACCESSES] > 0, "domain 1 counted lookups before the reset");
  tick(1500);
  tb_info($sformatf("reset with %0d requests sent", traffic_issued));
  start_block(domains);
  foreach (cores[core]) cores[core].keep_log = 1'b0;

  // Profile registers and every snapshot read their reset values
  reg_read(RegProfCtrl, value, error);
  expect_true(!error && value == 0, $sformatf("PROF_CTRL reads 0x%0h after the reset", value));
  reg_read(RegProfInterval, value, error);
  expect_true(!error && value == RL_LLC_PROF_INTERVAL_RESET, $sformatf(
              "PROF_INTERVAL reads 0x%0h after the reset", value));
  reg_read(RegProfStatus, value, error);
  expect_true(!error && value == 0, $sformatf("PROF_STATUS reads 0x%0h after the reset", value));
  for (int unsigned domain = 0; domain < NumDomains; domain++) begin
    read_snapshot(domain, counts);
    foreach (counts[counter])
    expect_true(counts[counter] == 0, $sformatf(
                "SNAP[%0d][%0d] reads %0d after the reset", domain, counter, counts[counter]));
    listed.push_back(domain);
  end
  tb_info($sformatf("%0d snapshot counters read zero after the reset", NumDomains * 10));

  // The first interval after the reset counts from zero
  model.profile_mark();
  prof_start(ResetProfCycles);
  counted_from = tb_cycle;
  profile_intervals = 0;
  traffic_issued = 0;
  traffic_limit = 1500;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(100);
  traffic_on = 1'b0;
  wait_idle(20000);
  tb_info($sformatf("second traffic phase done %0d cycles into the interval",
                    tb_cycle - counted_from));
  check_profile_counts(listed);
  reg_write(RegProfCtrl, 32'h0, error);
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  mesh.set_backpressure(100);
  memory.set_backpressure(100);
  final_check(domains);
  wait_idle(5000);
endtask

// An access on each port in the first cycle it may be made after reset
task automatic test_reset_first_access();
  core_done_t done;
  int uid;
  longint unsigned released;
  int unsigned ready_at;
  int unsigned apb_count;

  for (int round = 0; round < 2; round++) begin
    reset_dut(4 + round * 3);
    released  = tb_cycle;
    apb_count = apb.done;

    // Register access from the first cycle, a request from the first credit
    apb.push(1'b1, RegTblIndex, tbl_index_value(TblLlcOwner, 0, 0, 0));
    apb.push(1'b1, RegTblData, owner_value(1'b0, 1));
    cores[0].domain = domain_id_t'(1);
    while (apb.done < apb_count + 2) begin
      tick(1);
      if (tb_cycle - released > 20000) fail_now("register access after reset never completed");
    end
    expect_true(!apb.slverr, "owner write right after reset accepted");
    expect_true(tb_cycle - released >= SpecSweep, "table access waited for the sweep");
    setup_domain(1, 0, 0, 2, 0, std_lchunks);
    request(0, ReqRdShared, tb_addr(1, 0, 1, round), uid);
    wait_done(0, uid, done);
    expect_true(!done.error && done.state == MesiE, "first request after reset served");
  end
  wait_idle(2000);
endtask

// Cleared by a characterization run, which reports the lookup rate without the target
bit all_hit_target_checked = 1'b1;
int unsigned all_hit_domains = 4;
real all_hit_first_rate;

// Give each domain enough chunks for one own line per set. Fewer domains than four have more
// cores each, and their lines would otherwise meet other cores' lines in a set.
task automatic all_hit_chunks(int unsigned domains);
  int unsigned lines;
  lines = (NumCores + domains - 1) / domains * all_hit_lines;
  partition_chunks = (lines + TbCfg.BlockSets - 1) / TbCfg.BlockSets;
  if (partition_chunks < 2) partition_chunks = 2;
  if (partition_chunks > std_lchunks.size() || partition_chunks * domains > LlcChunks)
    fail_now($sformatf("%0d domains need %0d chunks each for their own lines", domains,
                       partition_chunks));
  tb_info($sformatf("%0d lines of each domain in %0d chunks", lines, partition_chunks));
endtask

// Each core reads lines of its own that stay in the LLC and writes them back
task automatic test_all_hit_mix();
  int unsigned domains;
  longint unsigned cycles;
  real rate;
  real first_rate;
  int unsigned read_passes;
  int unsigned writeback_passes;

  // Four domains, or the count given with +ALL_HIT_DOMAINS=n (a figure, not a target)
  if (!$value$plusargs("ALL_HIT_DOMAINS=%d", domains)) domains = all_hit_domains;
  watchdog_limit = 300000;
  all_hit_chunks(domains);
  start_block(domains);
  traffic_domains = domains;
  foreach (cores[core]) cores[core].keep_log = 1'b0;

  // Warm up: every own line read once and written back
  traffic_mix = MixAllHit;
  traffic_percent = 100;
  traffic_issued = 0;
  traffic_limit = NumCores * all_hit_lines * 2;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(10);
  traffic_on = 1'b0;
  wait_idle(20000);
  tb_info("all-hit lines placed in the LLC");

  // Measure in steady state: 1,000 cycles to fill the queue and the trackers, then a window
  // of 4,000 cycles, which is 500 whole frames and so holds 3,500 request slots
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  tick(1000);
  mesh.clear_measure();
  read_passes = 0;
  writeback_passes = 0;
  repeat (4000) begin
    tick(1);
    if (obs_o.issue_valid && obs_o.issue_req == ReqWriteback) writeback_passes++;
    else if (obs_o.issue_valid) read_passes++;
  end
  cycles = tb_cycle - mesh.measure_start;
  traffic_on = 1'b0;

  // Let the registered observation port show the last measured cycle
  tick(1);
  tb_info($sformatf("measured %0d first lookups and %0d passes in %0d cycles from cycle %0d",
                    mesh.first_lookups, mesh.lookups, cycles, mesh.measure_start));
  tb_info($sformatf("passes in the window: %0d of reads, %0d of write-backs",
                    read_passes, writeback_passes));
  first_rate = real'(mesh.first_lookups) / real'(cycles);
  all_hit_first_rate = first_rate;
  rate = real'(mesh.lookups) / real'(cycles);
  tb_info($sformatf(
          "request link idle with a request waiting for a credit in %0d of %0d cycles",
          mesh.req_starved,
          mesh.req_waiting
          ));
  wait_idle(20000);
  expect_true(mesh.reads_disturbed == 0 || mesh.misses_done == 0, "no miss in the all-hit mix");

  // Read-only hits on the same lines, once the cores hold none of them
  empty_caches();
  read_only_done.delete();
  mesh.clear_measure();
  traffic_mix = MixReadOnly;
  traffic_issued = 0;
  traffic_limit = NumCores * all_hit_lines;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit || !mesh.idle()) tick(1);
  traffic_on = 1'b0;
  if (all_hit_target_checked)
    $display("MEASURE all_hit_lookups_per_cycle %0.3f 0.875", first_rate);
  else $display("MEASURE all_hit_lookups_per_cycle %0.3f -", first_rate);
  $display("MEASURE all_hit_passes_per_cycle %0.3f -", rate);
  $display("MEASURE all_hit_read_passes_per_cycle %0.3f -", real'(read_passes) / real'(cycles));
  $display("MEASURE all_hit_writeback_passes_per_cycle %0.3f -",
           real'(writeback_passes) / real'(cycles));
  $display("MEASURE read_only_hits_per_cycle %0.3f 0.5",
           real'(mesh.grants_done) / real'(tb_cycle - mesh.measure_start));
  if (all_hit_target_checked)
    expect_true(first_rate >= 0.875, $sformatf(
                "all-hit lookups per cycle %0.3f reach 0.875", first_rate));
  wait_idle(5000);
  report_hit_latency();
endtask

// The all-hit mix with two domains of more cores each, reported without a target
task automatic test_all_hit_mix_two_domains();
  all_hit_domains = 2;
  all_hit_target_checked = 1'b0;
  test_all_hit_mix();
  $display("MEASURE all_hit_two_domains_lookups_per_cycle %0.3f -", all_hit_first_rate);
endtask

// Clean read misses with the 80-cycle memory
task automatic test_miss_rate();
  int unsigned domains;
  real rate;

  // Four domains, or the count given with +ALL_HIT_DOMAINS=n (a figure, not a target)
  if (!$value$plusargs("ALL_HIT_DOMAINS=%d", domains)) domains = 4;
  watchdog_limit = 300000;
  start_block(domains);
  traffic_domains = domains;
  foreach (cores[core]) cores[core].keep_log = 1'b0;
  traffic_mix = MixMiss;
  traffic_percent = 100;
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  tick(1000);
  mesh.clear_measure();
  tick(5000);
  rate = real'(mesh.misses_done) / real'(tb_cycle - mesh.measure_start);
  traffic_on = 1'b0;
  wait_idle(20000);
  tb_info($sformatf(
          "request link idle with a request waiting for a credit in %0d of %0d cycles",
          mesh.req_starved,
          mesh.req_waiting
          ));
  $display("MEASURE clean_misses_per_cycle %0.3f 0.4", rate);
  expect_true(rate >= 0.4, $sformatf("clean read misses per cycle %0.3f reach 0.4", rate));
endtask

// Read hits of some domains among misses and forwarded fills of others
task automatic test_link_booking();
  int unsigned domains;

  // Four domains, or the count given with +ALL_HIT_DOMAINS=n (a figure, not a target)
  if (!$value$plusargs("ALL_HIT_DOMAINS=%d", domains)) domains = 4;
  watchdog_limit = 300000;
  start_block(domains);
  traffic_domains = domains;
  foreach (cores[core]) cores[core].keep_log = 1'b0;
  traffic_mix = MixMixed;
  traffic_percent = 60;
  traffic_issued = 0;
  traffic_limit = 3000;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(100);
  traffic_on = 1'b0;
  wait_idle(20000);
  expect_true(mesh.hits > 100, $sformatf("read hits among the misses (%0d)", mesh.hits));
  expect_true(mesh.misses_done > 100, $sformatf("misses among the hits (%0d)", mesh.misses_done));
  report_hit_latency();
endtask

// A read hit whose filter victim finds every shared back-invalidation entry busy
task automatic test_hit_binv_full();
  core_done_t done;
  longint unsigned ready;
  line_addr_t target;
  int unsigned hits;
  int unsigned held;

  watchdog_limit = 300000;
  reset_dut(16);
  wait_ready(ready);

  // The LLC gets two columns of each chunk and the filter one
  for (int unsigned chunk = 0; chunk < 2; chunk++) begin
    table_write_ok(TblLlcOwner, 0, chunk, 0, owner_value(1'b0, 1), "LLC owner");
    table_write_ok(TblLlcOwner, 0, chunk, 1, owner_value(1'b0, 1), "LLC owner");
    table_write_ok(TblSfOwner, 0, chunk, 0, owner_value(1'b0, 1), "filter owner");
  end
  for (int unsigned lchunk = 0; lchunk < 2; lchunk++) begin
    table_write_ok(TblLlcMap, 0, lchunk, 0, map_value(lchunk, 0, 1'b1, 1), "LLC map");
    table_write_ok(TblSfMap, 0, lchunk, 0, map_value(lchunk, 0, 1'b1, 1), "filter map");
  end
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  // Target line in the LLC but not in the filter
  target = tb_addr(1, 0, 0, 0);
  do_request(0, ReqRdUnique, target, done);
  do_request(0, ReqWriteback, target, done);

  // Fill the target's filter set
  for (int unsigned tag = 1; tag <= 4; tag++)
    do_request(tag, ReqRdShared, tb_addr(1, 0, 0, tag), done);

  // Sixteen more sets each get a fifth line, and their BACK_INV answers are held
  foreach (cores[core]) cores[core].hold_back_inv = 1'b1;
  for (int unsigned set = 1; set <= 16; set++) begin
    for (int unsigned tag = 1; tag <= 5; tag++) begin
      do_request(tag % NumCores, ReqRdShared, tb_addr(1, set / 16, set % 16, tag + 8), done);
    end
  end
  held = 0;
  foreach (cores[core]) held += cores[core].held_q.size();
  expect_true(held >= TbCfg.BinvShared, $sformatf("%0d BACK_INV answers held", held));

  hits = mesh.hits;
  do_request(5, ReqRdShared, target, done);
  expect_true(done.state == MesiE, "read of a line no core holds granted E");
  expect_true(mesh.hits == hits + 1, "the read is a hit at the fixed latency");

  foreach (cores[core]) begin
    cores[core].hold_back_inv = 1'b0;
    cores[core].release_held();
  end
  wait_idle(5000);
  report_hit_latency();
endtask

// Identification, build and status registers, and refused plain accesses
task automatic test_reg_id();
  longint unsigned ready;
  logic [31:0] value;
  bit error;
  bit small_build;

  small_build = NumDomains < 64;
  reset_dut(16);
  wait_ready(ready);
  reg_read(RegId, value, error);
  expect_true(!error && value == RegIdValue, $sformatf("ID reads 0x%0h", value));
  reg_read(16'h0004, value, error);
  expect_true(value == (small_build ? {16'd1024, 16'd512} : {16'd2048, 16'd2048}), $sformatf(
              "CFG_SETS reads 0x%0h", value));
  reg_read(16'h0008, value, error);
  expect_true(value == {8'd4, 8'd16, 8'd16, 8'd16}, $sformatf("CFG_WAYS reads 0x%0h", value));
  reg_read(16'h000c, value, error);
  expect_true(value == (small_build ? {8'd48, 8'd8, 8'd8, 8'd16} : {8'd48, 8'd32, 8'd16, 8'd64}),
              $sformatf("CFG_DOMAINS reads 0x%0h", value));
  reg_read(16'h0010, value, error);
  expect_true(value == {16'd66, 16'd162}, $sformatf("CFG_WINDOW reads 0x%0h", value));
  reg_read(16'h0014, value, error);
  expect_true(value == {8'd8, 8'd64, 8'd16, 8'd64}, $sformatf("CFG_BUFFERS reads 0x%0h", value));
  reg_read(RegStatus, value, error);
  expect_true(!error && value[0], "STATUS.INIT_DONE set after the sweep");

  reg_write(RegId, 32'h0, error);
  expect_true(error, "write to ID refused");
  reg_read(16'h0ffc, value, error);
  expect_true(error, "read of an offset without a register refused");
  check_error_log(ErrRegister, 0, line_addr_t'(RegId), 2);
endtask

// Each table written and read back through TBL_INDEX and TBL_DATA
task automatic test_reg_tables();
  longint unsigned ready;
  logic [31:0] value;
  bit error;

  reset_dut(16);
  wait_ready(ready);

  table_write_ok(TblLlcOwner, 0, 5, 2, owner_value(1'b0, 3), "LLC owner");
  table_read(TblLlcOwner, 0, 5, 2, value);
  expect_true(value[6:0] == owner_value(1'b0, 3), $sformatf("LLC owner reads 0x%0h", value));
  table_read(TblLlcOwner, 0, 5, 1, value);
  expect_true(value[6:0] == owner_value(1'b1, 0), $sformatf(
              "untouched owner reads free (0x%0h)", value));
  table_write_ok(TblSfOwner, 0, 6, 3, owner_value(1'b0, 3), "filter owner");
  table_read(TblSfOwner, 0, 6, 3, value);
  expect_true(value[6:0] == owner_value(1'b0, 3), $sformatf("filter owner reads 0x%0h", value));

  table_write_ok(TblLlcMap, 2, 9, 0, map_value(5, 2, 1'b1, 3), "LLC map");
  table_read(TblLlcMap, 2, 9, 0, value);
  expect_true(value[9:0] == map_value(5, 2, 1'b1, 0), $sformatf("LLC map reads 0x%0h", value));
  table_read(TblLlcMap, 2, 10, 0, value);
  expect_true(value[9] == 1'b0, "unwritten map entry invalid after the sweep");
  table_write_ok(TblSfMap, 2, 9, 0, map_value(6, 1, 1'b1, 3), "filter map");
  table_read(TblSfMap, 2, 9, 0, value);
  expect_true(value[9:0] == map_value(6, 1, 1'b1, 0), $sformatf("filter map reads 0x%0h", value));

  table_write_ok(TblCam, 2, 0, 0, cam_value(1'b1, 3), "CAM");
  table_read(TblCam, 2, 0, 0, value);
  expect_true(value[6:0] == cam_value(1'b1, 3), $sformatf("CAM reads 0x%0h", value));

  if (NumSlots < 16) begin
    reg_write(RegTblIndex, tbl_index_value(TblCam, NumSlots, 0, 0), error);
    expect_true(error, "TBL_INDEX of a slot out of range refused");
  end
  reg_write(RegTblIndex, 32'h5, error);
  expect_true(error, "TBL_INDEX with SEL 5 refused");
endtask

task automatic push_command(cmd_kind_e kind, bit sf, int unsigned domain, int unsigned lchunk,
                            int unsigned src_chunk, int unsigned src_column, int unsigned dst_chunk,
                            int unsigned dst_column, output bit error);
  bit unused;
  reg_write(RegCmdSrc, cmd_block_value(src_chunk, src_column, lchunk), unused);
  reg_write(RegCmdDst, cmd_block_value(dst_chunk, dst_column, 0), unused);
  reg_write(RegCmdCtrl, cmd_ctrl_value(kind, sf, 1'b0, domain, 0, 0), error);
endtask

task automatic wait_result(output logic [31:0] result);
  longint unsigned start;
  bit error;
  start  = tb_cycle;
  result = '0;
  while (!result[31]) begin
    reg_read(RegCmdResult, result, error);
    if (tb_cycle - start > 100000) fail_now("no command result within 100000 cycles");
  end
endtask

// Run one MIGRATE and check its status, its window on the observation port and HOLD
task automatic migrate_and_measure(bit sf, int unsigned lchunk, int unsigned src_column,
                                   int unsigned dst_column, string label);
  logic [31:0] result;
  logic [31:0] hold;
  bit error;
  int unsigned windows;
  int unsigned length;
  int unsigned expected;

  expected = sf ? SpecSfWindow : SpecLlcWindow;
  windows  = sf ? mesh.sf_windows.size() : mesh.llc_windows.size();
  push_command(CmdMigrate, sf, 1, lchunk, 0, src_column, 0, dst_column, error);
  expect_true(!error, $sformatf("%s: command pushed", label));
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("%s: status %0d", label, result[2:0]));
  tick(16);
  if (sf) begin
    expect_true(mesh.sf_windows.size() == windows + 1, $sformatf("%s: one filter window", label));
    length = mesh.sf_windows.size() > windows ? mesh.sf_windows[windows] : 0;
  end else begin
    expect_true(mesh.llc_windows.size() == windows + 1, $sformatf("%s: one LLC window", label));
    length = mesh.llc_windows.size() > windows ? mesh.llc_windows[windows] : 0;
  end
  reg_read(RegHold, hold, error);
  $display("MEASURE window_hold_%s %0d %0d", label, length, expected);
  expect_true(length == expected, $sformatf("%s: window of %0d cycles", label, length));
  expect_true(hold[15:0] == expected, $sformatf("%s: HOLD reads %0d", label, hold[15:0]));
endtask

// Migration windows of empty, clean, dirty and full blocks, and under other traffic
task automatic test_window_hold();
  core_done_t done;
  longint unsigned ready;
  bit error;

  watchdog_limit = 600000;
  reset_dut(16);
  wait_ready(ready);
  table_write_ok(TblLlcOwner, 0, 0, 0, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblLlcOwner, 0, 0, 1, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblSfOwner, 0, 0, 0, owner_value(1'b0, 1), "filter owner");
  table_write_ok(TblSfOwner, 0, 0, 1, owner_value(1'b0, 1), "filter owner");
  table_write_ok(TblLlcMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "LLC map");
  table_write_ok(TblSfMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "filter map");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
  setup_domain(2, 1, 2, 2, 0, std_lchunks);
  reg_write(RegBudgetBase + 4, 32'd16, error);
  expect_true(!error, "budget written");
  foreach (cores[core]) cores[core].domain = domain_id_t'((core % 2) + 1);

  migrate_and_measure(1'b0, 0, 0, 1, "empty");

  // Clean lines in the source column
  for (int unsigned tag = 1; tag <= 4; tag++) begin
    for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++) begin
      do_request(0, ReqRdShared, tb_addr(1, 0, offset, tag), done);
      void'(cores[0].drop(tb_addr(1, 0, offset, tag)));
    end
  end
  migrate_and_measure(1'b0, 0, 0, 1, "clean");

  // Dirty lines in the source column, destination full
  for (int unsigned tag = 5; tag <= 8; tag++) begin
    for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++) begin
      do_request(2, ReqRdUnique, tb_addr(1, 0, offset, tag), done);
      do_request(2, ReqWriteback, tb_addr(1, 0, offset, tag), done);
    end
  end
  migrate_and_measure(1'b0, 0, 0, 1, "dirty_full");

  // Saturating traffic of the other domain
  make_pool(2, 64);
  foreach (cores[core]) if (core % 2 == 0) traffic_skip[core] = 1'b1;
  foreach (cores[core]) cores[core].keep_log = 1'b0;
  traffic_mix = MixRandom;
  traffic_percent = 100;
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  tick(500);
  migrate_and_measure(1'b0, 0, 1, 0, "traffic");
  migrate_and_measure(1'b1, 0, 0, 1, "filter");
  traffic_on = 1'b0;
  wait_idle(20000);
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  final_check(2);
  wait_idle(5000);
endtask

// Check the count and first logged event of one error kind
task automatic check_error_log(err_kind_e kind, int unsigned domain, line_addr_t addr,
                               int unsigned count = 0);
  logic [31:0] value;
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  bit error;

  reg_read(reg_err(kind, 0), value, error);
  if (count == 0) expect_true(!error && value[15:0] != 0, $sformatf("error kind %0d logged", kind));
  else
    expect_true(!error && value[15:0] == count, $sformatf(
                "error kind %0d logged %0d times, expected %0d", kind, value[15:0], count));
  reg_read(reg_err(kind, 1), info, error);
  expect_true(info[31], $sformatf("error kind %0d log valid", kind));
  reg_read(reg_err(kind, 2), low, error);
  reg_read(reg_err(kind, 3), high, error);
  if (kind != ErrRegister)
    expect_true(info[29:24] == domain, $sformatf(
                "logged domain %0d, expected %0d", info[29:24], domain));
  expect_true({high[9:0], low} == 42'(addr), $sformatf(
              "logged line address 0x%0h, expected 0x%0h", {high[9:0], low}, addr));
endtask

// Push a MIGRATE with every field given, release included
task automatic push_migrate(bit sf, bit release_src, int unsigned domain, int unsigned lchunk,
                            int unsigned src_chunk, int unsigned src_column, int unsigned dst_chunk,
                            int unsigned dst_column, output bit error);
  bit unused;
  reg_write(RegCmdSrc, cmd_block_value(src_chunk, src_column, lchunk), unused);
  reg_write(RegCmdDst, cmd_block_value(dst_chunk, dst_column, 0), unused);
  reg_write(RegCmdCtrl, cmd_ctrl_value(
            release_src ? CmdMigrateRelease : CmdMigrate, sf, release_src, domain, 0, 0), error);
endtask

// Wait until a core's queued request has left on the request link
task automatic wait_sent(int unsigned core);
  longint unsigned start;
  start = tb_cycle;
  while (cores[core].req_q.size() > 0) begin
    tick(1);
    if (tb_cycle - start > 5000) fail_now($sformatf("core %0d request never sent", core));
  end
endtask

// Read misses of the migrating domain in flight while another domain saturates memory
task automatic test_window_hold_inflight();
  core_done_t done;
  longint unsigned ready;
  logic [31:0] result;
  logic [31:0] hold;
  line_addr_t addr;
  req_op_e op;
  bit error;
  int uid;
  int unsigned windows;
  int unsigned length;
  int unsigned src_column;

  watchdog_limit = 600000;
  reset_dut(16);
  wait_ready(ready);

  // Domain 1 gets two LLC columns of chunk 0, domain 2 a static partition
  table_write_ok(TblLlcOwner, 0, 0, 0, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblLlcOwner, 0, 0, 1, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblSfOwner, 0, 0, 0, owner_value(1'b0, 1), "filter owner");
  table_write_ok(TblLlcMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "LLC map");
  table_write_ok(TblSfMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "filter map");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
  setup_domain(2, 1, 2, 2, 0, std_lchunks);
  reg_write(RegBudgetBase + 4, 32'd16, error);
  expect_true(!error, "budget written");
  foreach (cores[core]) cores[core].domain = domain_id_t'((core % 2) + 1);

  // Slow the memory, then start domain 2's stream of misses
  memory.latency  = 200;
  traffic_domains = 2;
  foreach (cores[core]) begin
    if (core % 2 == 0) traffic_skip[core] = 1'b1;
    else cores[core].keep_log = 1'b0;
  end
  traffic_mix = MixMiss;
  traffic_percent = 100;
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  tick(500);
  tb_info($sformatf("domain 2 has sent %0d misses", traffic_issued));

  for (int unsigned round = 0; round < 4; round++) begin
    src_column = round % 2;
    addr = tb_addr(1, 0, (round * 5) % TbCfg.BlockSets, 40 + round);
    op = round == 2 ? ReqRdUnique : ReqRdShared;

    // Source and destination first, so the command follows the miss closely
    reg_write(RegCmdSrc, cmd_block_value(0, src_column, 0), error);
    reg_write(RegCmdDst, cmd_block_value(0, 1 - src_column, 0), error);
    windows = mesh.llc_windows.size();
    request(0, op, addr, uid);
    wait_sent(0);
    reg_write(RegCmdCtrl, cmd_ctrl_value(CmdMigrate, 1'b0, 1'b0, 1, 0, 0), error);
    expect_true(!error, $sformatf("round %0d: MIGRATE pushed", round));
    wait_result(result);
    expect_true(result[2:0] == CmdOk, $sformatf("round %0d: status %0d", round, result[2:0]));
    tick(16);

    // Check the hold time on the observation port and in HOLD
    expect_true(mesh.llc_windows.size() == windows + 1, $sformatf("round %0d: one LLC window", round
                ));
    length = mesh.llc_windows.size() > windows ? mesh.llc_windows[windows] : 0;
    reg_read(RegHold, hold, error);
    $display("MEASURE window_hold_inflight_%0d %0d %0d", round, length, SpecLlcWindow);
    expect_true(length == SpecLlcWindow, $sformatf(
                "round %0d: window of %0d cycles, expected %0d", round, length, SpecLlcWindow));
    expect_true(hold[15:0] == SpecLlcWindow, $sformatf(
                "round %0d: HOLD reads %0d", round, hold[15:0]));

    // Check that the miss spanned the close and still brought its line
    wait_done(0, uid, done);
    expect_true(!done.error && done.with_data, $sformatf(
                "round %0d: %s of the migrating domain completes with data", round, req_str(op)));
    expect_true(done.start < mesh.llc_closed_from && done.cycle > mesh.llc_closed_from, $sformatf(
                "round %0d: the miss was in flight when the blocks closed", round));
    if (cores[0].state_of(addr) == MesiM) do_request(0, ReqWriteback, addr, done);
    else void'(cores[0].drop(addr));
  end

  traffic_on = 1'b0;
  wait_idle(20000);
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  final_check(1);
  wait_idle(5000);
endtask

// Read trackers on a full LLC set and write-back trackers on a full filter set
task automatic test_way_deadlock();
  core_done_t done;
  longint unsigned ready;
  logic [31:0] result;
  line_addr_t a_lines[4];
  line_addr_t b_lines[4];
  int a_uids[4];
  int b_uids[4];
  bit error;
  int unsigned offset;
  longint unsigned start;
  longint unsigned longest;

  watchdog_limit = 300000;
  reset_dut(16);
  wait_ready(ready);

  // LLC blocks S (chunk 0) and D (chunk 1), one filter block for both
  table_write_ok(TblLlcOwner, 0, 0, 0, owner_value(1'b0, 1), "LLC owner of S");
  table_write_ok(TblLlcOwner, 0, 1, 0, owner_value(1'b0, 1), "LLC owner of D");
  table_write_ok(TblSfOwner, 0, 0, 0, owner_value(1'b0, 1), "filter owner");
  table_write_ok(TblLlcMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "LLC map of S");
  table_write_ok(TblLlcMap, 0, 1, 0, map_value(1, 0, 1'b1, 1), "LLC map of D");
  table_write_ok(TblSfMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "filter map");
  table_write_ok(TblSfMap, 0, 1, 0, map_value(0, 0, 1'b1, 1), "filter map");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
  reg_write(RegBudgetBase + 4, 32'd4, error);
  expect_true(!error, "budget written");
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  offset = 5;
  for (int unsigned index = 0; index < 4; index++) begin
    a_lines[index] = tb_addr(1, 1, offset, index + 1);
    b_lines[index] = tb_addr(1, 0, offset, index + 1);
  end

  // Fill D's row with A1..A4
  for (int unsigned index = 0; index < 4; index++) begin
    do_request(index + 1, ReqRdShared, a_lines[index], done);
    expect_true(!done.error, $sformatf("A%0d read", index + 1));
  end

  // Modify B1..B4 in cores, which fills the filter set and pushes A1..A4 out
  for (int unsigned index = 0; index < 4; index++) begin
    do_request(index + 5, ReqRdUnique, b_lines[index], done);
    expect_true(done.state == MesiM, $sformatf("B%0d granted M", index + 1));
  end
  wait_idle(5000);
  for (int unsigned index = 0; index < 4; index++)
    expect_true(cores[index+1].state_of(a_lines[index]) == MesiI, $sformatf(
                "A%0d back-invalidated from its core", index + 1));

  // Shrink by moving S into D, where B1..B4 find no free way and are dropped
  push_migrate(1'b0, 1'b0, 1, 0, 0, 0, 1, 0, error);
  expect_true(!error, "shrink MIGRATE pushed");
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("shrink MIGRATE status %0d", result[2:0]));

  // Read A1..A4 and write back B1..B4 together
  start = tb_cycle;
  for (int unsigned index = 0; index < 4; index++) begin
    request(index + 1, ReqRdShared, a_lines[index], a_uids[index]);
    request(index + 5, ReqWriteback, b_lines[index], b_uids[index]);
  end
  longest = 0;
  for (int unsigned index = 0; index < 4; index++) begin
    wait_done(index + 1, a_uids[index], done);
    expect_true(!done.error && done.with_data, $sformatf("read of A%0d completes", index + 1));
    if (done.cycle - start > longest) longest = done.cycle - start;
    wait_done(index + 5, b_uids[index], done);
    expect_true(!done.error, $sformatf("write-back of B%0d completes", index + 1));
    if (done.cycle - start > longest) longest = done.cycle - start;
  end
  $display("MEASURE way_deadlock_cycles %0d -", longest);
  wait_idle(5000);

  // Read the written-back lines
  for (int unsigned index = 0; index < 4; index++) begin
    do_request(index + 9, ReqRdShared, b_lines[index], done);
    expect_true(!done.error && done.with_data, $sformatf("B%0d read back", index + 1));
  end
  wait_idle(5000);
endtask

// Register-port owner writes that meet a write-back allocating in the block
task automatic test_owner_write_race();
  core_done_t done;
  longint unsigned ready;
  logic [31:0] value;
  line_addr_t addr;
  bit error;
  bit refused;
  int uid;
  int unsigned apb_count;
  int unsigned refusals;
  int delays[$] = '{-16, -8, -2, 0, 1, 2, 4, 8, 16, 32};

  watchdog_limit = 400000;
  reset_dut(16);
  wait_ready(ready);

  // One chunk a round: domain 1 owns LLC column 0, and column 1 is the block C.
  // Every filter column is owned, so the fills below push no filter entry out.
  foreach (delays[round]) begin
    table_write_ok(TblLlcOwner, 0, round, 0, owner_value(1'b0, 1), "LLC owner");
    for (int unsigned column = 0; column < NumColumns; column++)
    table_write_ok(TblSfOwner, 0, round, column, owner_value(1'b0, 1), "filter owner");
    table_write_ok(TblLlcMap, 0, round, 0, map_value(round, 0, 1'b1, 1), "LLC map");
    table_write_ok(TblSfMap, 0, round, 0, map_value(round, 0, 1'b1, 1), "filter map");
  end
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  refusals = 0;
  foreach (delays[round]) begin
    addr = tb_addr(1, round, 3, 1);
    do_request(0, ReqRdUnique, addr, done);
    expect_true(done.state == MesiM, $sformatf("round %0d: line modified in core 0", round));

    // Push the line's clean copy out of column 0 with fills of the same set
    for (int unsigned tag = 2; tag <= 9; tag++) begin
      do_request(1, ReqRdShared, tb_addr(1, round, 3, tag), done);
      void'(cores[1].drop(tb_addr(1, round, 3, tag)));
    end
    table_write_ok(TblLlcOwner, 0, round, 1, owner_value(1'b0, 1), "empty block C given to A");
    reg_write(RegTblIndex, tbl_index_value(TblLlcOwner, 0, round, 1), error);

    // Owner write of C to domain 2 placed around the write-back
    apb_count = apb.done;
    if (delays[round] < 0) begin
      apb.push(1'b1, RegTblData, owner_value(1'b0, 2));
      tick(-delays[round]);
      request(0, ReqWriteback, addr, uid);
    end else begin
      request(0, ReqWriteback, addr, uid);
      wait_sent(0);
      tick(delays[round]);
      apb.push(1'b1, RegTblData, owner_value(1'b0, 2));
    end
    while (apb.done == apb_count) begin
      tick(1);
      if (apb.wait_cycles >= apb.wait_limit) fail_now("owner write never completed");
    end
    refused = apb.slverr;
    tb_info($sformatf(
            "round %0d: owner write %0d cycles from the write-back %s",
            round,
            delays[round],
            refused ? "refused" : "taken"
            ));
    wait_done(0, uid, done);
    expect_true(!done.error, $sformatf("round %0d: write-back completes", round));
    wait_idle(5000);

    // Check that a refused write left C with A, or that C is empty and B can free it
    table_read(TblLlcOwner, 0, round, 1, value);
    if (refused) begin
      refusals++;
      expect_true(value[6:0] == owner_value(1'b0, 1), $sformatf(
                  "round %0d: refused owner write left C with A (0x%0h)", round, value));
    end else begin
      expect_true(value[6:0] == owner_value(1'b0, 2), $sformatf(
                  "round %0d: C now B's (0x%0h)", round, value));
      table_write(TblLlcOwner, 0, round, 1, owner_value(1'b1, 0), error);
      expect_true(!error, $sformatf("round %0d: C holds no line after the owner change", round));
    end

    // Read the line back for domain 1
    do_request(2, ReqRdShared, addr, done);
    expect_true(!done.error && done.with_data, $sformatf(
                "round %0d: A reads its written-back line", round));
  end
  tb_info($sformatf("%0d of %0d owner writes refused", refusals, delays.size()));
  wait_idle(5000);
endtask

// A MIGRATE to another chunk needs the source to be the domain's only column there
task automatic test_mig_columns_rule();
  core_done_t done;
  longint unsigned ready;
  logic [31:0] result;
  logic [31:0] hold;
  logic [31:0] budget;
  logic [31:0] after;
  logic [31:0] value;
  line_addr_t lines[$];
  bit error;
  int unsigned windows;
  int unsigned hits;

  watchdog_limit = 300000;
  reset_dut(16);
  wait_ready(ready);

  // Domain 1 owns columns 0 and 1 of chunk 0 and column 0 of chunk 1
  table_write_ok(TblLlcOwner, 0, 0, 0, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblLlcOwner, 0, 0, 1, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblLlcOwner, 0, 1, 0, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblSfOwner, 0, 0, 0, owner_value(1'b0, 1), "filter owner");
  table_write_ok(TblLlcMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "LLC map");
  table_write_ok(TblSfMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "filter map");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
  reg_write(RegBudgetBase + 4, 32'd8, error);
  expect_true(!error, "budget written");
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  // Fill column 0 and then column 1 of one set with dirty lines
  for (int unsigned tag = 1; tag <= 8; tag++) begin
    lines.push_back(tb_addr(1, 0, 7, tag));
    do_request(0, ReqRdUnique, lines[$], done);
    do_request(0, ReqWriteback, lines[$], done);
  end
  lines.push_back(tb_addr(1, 0, 2, 1));
  do_request(0, ReqRdUnique, lines[$], done);
  do_request(0, ReqWriteback, lines[$], done);

  // Move column 0 to chunk 1 while column 1 still holds lines
  reg_read(RegHold, hold, error);
  reg_read(RegBudgetBase + 4, budget, error);
  windows = mesh.llc_windows.size();
  push_migrate(1'b0, 1'b0, 1, 0, 0, 0, 1, 0, error);
  expect_true(!error, "MIGRATE pushed");
  wait_result(result);
  expect_true(result[2:0] == CmdErrColumns, $sformatf(
              "MIGRATE to another chunk with two source columns: status %0d, expected %0d",
              result[2:0],
              CmdErrColumns
              ));
  tick(16);
  expect_true(mesh.llc_windows.size() == windows, "the rejected command opened no window");
  reg_read(RegHold, after, error);
  expect_true(after == hold, "HOLD unchanged");
  reg_read(RegBudgetBase + 4, after, error);
  expect_true(after == budget, $sformatf("budget unchanged (%0d, was %0d)", after, budget));
  table_read(TblLlcMap, 0, 0, 0, value);
  expect_true(value[9:0] == map_value(0, 0, 1'b1, 0), $sformatf("map unchanged (0x%0h)", value));
  table_read(TblLlcOwner, 0, 1, 0, value);
  expect_true(value[6:0] == owner_value(1'b0, 1), "destination owner unchanged");

  // Read every line, each a hit where it was
  hits = mesh.hits;
  foreach (lines[index]) begin
    do_request(1, ReqRdShared, lines[index], done);
    expect_true(!done.error && done.with_data, $sformatf("line %0d readable", index));
    void'(cores[1].drop(lines[index]));
  end
  expect_true(mesh.hits == hits + lines.size(), $sformatf(
              "%0d of %0d reads hit after the rejected command", mesh.hits - hits, lines.size()));

  // Gather column 1 into column 0 and free it, then move to chunk 1
  push_migrate(1'b0, 1'b1, 1, 0, 0, 1, 0, 0, error);
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("gathering MIGRATE status %0d", result[2:0]));
  table_read(TblLlcOwner, 0, 0, 1, value);
  expect_true(value[6], $sformatf("released column 1 is free (0x%0h)", value));
  push_migrate(1'b0, 1'b0, 1, 0, 0, 0, 1, 0, error);
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("MIGRATE to chunk 1 status %0d", result[2:0]));
  table_read(TblLlcMap, 0, 0, 0, value);
  expect_true(value[9:0] == map_value(1, 0, 1'b1, 0), $sformatf(
              "map points to chunk 1 (0x%0h)", value));
  wait_idle(5000);

  // Read every line back with its latest data
  foreach (lines[index]) begin
    do_request(2, ReqRdShared, lines[index], done);
    expect_true(!done.error && done.with_data, $sformatf("line %0d readable after gathering", index
                ));
  end
  wait_idle(5000);
endtask

// Cycles between the result's posting and the end of the register read that sees it
localparam int unsigned FlushPollCycles = 16;

// Issue arbiter's wait bound: the other trackers' grants while a pass waits, at most one of each
// tracker already waiting and UrgentAfter + 1 passes that came ready after it
localparam int unsigned IssueUrgentAfter = 47;

function automatic int unsigned issue_grant_bound();
  return (TbCfg.NumTrackers - 1) + (IssueUrgentAfter + 1);
endfunction

// Pass-issue term of the flush bound. The grants of the bound and one older back-invalidation
// pass are N + K + 1 events, and each can be followed by a slot that issues nothing, with one
// more to open the wait. Every eighth slot is the migration slot, and one frame is added for
// the phase.
function automatic int unsigned pass_issue_term();
  int unsigned slots;
  slots = 2 * (issue_grant_bound() + 1) + 1;
  return (slots * 8 + 6) / 7 + 8;
endfunction

// Lines forwarded outside a booking while a booking pass waits: the requests held by the other
// trackers when the pass comes ready, and the K + 1 younger first passes that can issue ahead
function automatic int unsigned forward_lines();
  return issue_grant_bound();
endfunction

// Pass-issue term of a pass that books data-out cycles. Each forwarded line can close the
// bookings for its own wait, and the booking is refused in the cycle after it as well.
function automatic int unsigned booking_issue_term();
  return pass_issue_term() + (SpecForwardWait + 1) * forward_lines();
endfunction

// Longest interval without room after a pass books the last write-queue entry: its push at P5,
// the age limit of the oldest entry, a bubble lost to the migration slot, the holdoff before the
// next request, that bubble, its way to P5 and the registered room flag
function automatic int unsigned room_wait();
  return 6 + TbCfg.WqAgeLimit + 1 + 6 + 1 + 5 + 1;
endfunction

// Pass-issue term of a pass that books room. Room can be low when the pass comes ready, and it
// can go again after each of the at most N + K grants in the wait. A room booking that passes a
// held urgent pass counts with the tracker grant of the held domain just before it.
function automatic int unsigned room_issue_term();
  return pass_issue_term() + (issue_grant_bound() + 1) * room_wait();
endfunction

// Time from a memory fill being ready to its first beat on the data-out link. The line waits
// until two credits beyond the reads' are free. Reads issued before it send their beats within
// 10 cycles, and the mesh model returns each credit one cycle after its beat, so no such read
// holds a credit 11 cycles on. A read booked later left two credits unreserved.
localparam int unsigned ForwardCreditWait = 11;

function automatic int unsigned fill_forward_time();
  return ForwardCreditWait + SpecForwardWait;
endfunction

// Flush time allowed by the interface specification for a domain that owns sf_blocks filter
// blocks and llc_blocks LLC blocks. The term W for work in flight at the close is taken from
// the testbench models for a domain of the given cores whose filter holds at most the given
// lines, as the test plan derives it.
function automatic int unsigned flush_bound(int unsigned sf_blocks, int unsigned llc_blocks,
                                            int unsigned domain_cores, int unsigned domain_lines);
  int unsigned trackers;
  int unsigned snoop_delay;
  int unsigned issue_wait;
  int unsigned snoop_round;
  int unsigned buffer_wait;
  int unsigned memory_read;
  int unsigned completion;
  int unsigned tracker_life;
  int unsigned answers;
  int unsigned evictions;
  int unsigned fixed;

  trackers = TbCfg.NumTrackers;
  snoop_delay = cores[0].snoop_delay_max;

  // The first pass of a read books data-out cycles, and its pass after the snoops or the fill
  // books room. Its own memory fill is forwarded.
  issue_wait = room_issue_term();
  snoop_round = (trackers + TbCfg.BinvShared) * domain_cores + snoop_delay + 4;
  buffer_wait = 2 * (trackers - 1) + memory.write_latency + TbCfg.WbEntries;
  memory_read = buffer_wait + (trackers - 1) + memory.latency + 2 * trackers;
  completion = (trackers - 1) + domain_cores + 10 + fill_forward_time();
  tracker_life = booking_issue_term() + issue_wait + snoop_round + memory_read + buffer_wait
               + completion;

  // Back-invalidation answers of the domain's entries, and the eviction buffer before each block
  answers = domain_lines * (domain_cores + 2) + (sf_blocks + 1) * (snoop_delay + 4);
  evictions = llc_blocks * (2 * (TbCfg.ColumnWays + TbCfg.WbEntries) + memory.write_latency +
                            TbCfg.WbEntries);

  fixed = 64 + 4 * (SfChunks + LlcChunks) + (SpecSfWindow + 19) * sf_blocks
        + (SpecLlcWindow + 19) * llc_blocks;
  tb_info($sformatf(
          "flush bound: %0d fixed, in flight %0d for trackers, %0d for answers, %0d for evictions",
          fixed, tracker_life, answers, evictions));
  return fixed + tracker_life + answers + evictions + FlushPollCycles;
endfunction

// Refused write-backs of the flushed domain against the ErrWbNonResident log. A line whose data
// a BACK_INV took before the refusal is not lost, so the final check reads it back.
task automatic check_refused_writebacks(int unsigned domain);
  int unsigned refused;
  int unsigned taken;
  int unsigned logged;
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  bit error;
  bit found;
  bit untaken[line_addr_t];

  refused = 0;
  taken = 0;
  foreach (cores[core]) begin
    if (cores[core].domain != domain_id_t'(domain)) continue;
    refused += cores[core].wb_refused.size();
    taken += cores[core].wb_refused_taken.size();
    foreach (cores[core].wb_refused[index]) begin
      bit was_taken;
      was_taken = 1'b0;
      foreach (cores[core].wb_refused_taken[other])
      if (cores[core].wb_refused_taken[other] == cores[core].wb_refused[index]) was_taken = 1'b1;
      if (!was_taken) untaken[cores[core].wb_refused[index]] = 1'b1;
    end
  end
  err_count(ErrWbNonResident, logged);
  tb_info($sformatf(
          "domain %0d: %0d write-backs refused, %0d of them after a BACK_INV took the data, %0d logged",
          domain, refused, taken, logged));
  expect_true(logged == (refused > 16'hFFFF ? 16'hFFFF : refused), $sformatf(
              "ErrWbNonResident counts %0d, %0d write-backs refused", logged, refused));
  if (refused == 0) return;

  // The log holds the first refusal: the domain and one of the refused lines
  reg_read(reg_err(ErrWbNonResident, 1), info, error);
  reg_read(reg_err(ErrWbNonResident, 2), low, error);
  reg_read(reg_err(ErrWbNonResident, 3), high, error);
  expect_true(info[31] && info[29:24] == domain, $sformatf(
              "ErrWbNonResident log valid for domain %0d (INFO 0x%0h)", domain, info));
  found = 1'b0;
  foreach (cores[core])
  foreach (cores[core].wb_refused[index])
  if (42'(cores[core].wb_refused[index]) == {high[9:0], low}) found = 1'b1;
  expect_true(found, $sformatf("logged line 0x%0h is a refused write-back", {high[9:0], low}));

  // Lines taken by the BACK_INV hold their latest data, so take them out of the lost set
  foreach (cores[core]) begin
    if (cores[core].domain != domain_id_t'(domain)) continue;
    foreach (cores[core].wb_refused_taken[index]) begin
      line_addr_t addr;
      addr = cores[core].wb_refused_taken[index];
      if (!untaken.exists(addr)) model.lost.delete(addr);
    end
  end
endtask

// Memory read latency that keeps domain 2's misses on their trackers through the flush
localparam int unsigned SlowReadCycles = 30000;

// A WRITEBACK of the flushed domain that gets its tracker only after the CAM clear, while the
// flush's BACK_INV has taken its data from the core's write-back buffer
task automatic test_flush_wb_after_clear();
  core_done_t done;
  line_addr_t addr;
  logic [31:0] result;
  bit error;
  int uid;
  int unsigned sent;
  int unsigned active;
  longint unsigned start;

  watchdog_limit = 400000;
  request_limit = 2 * SlowReadCycles;
  start_block(2);
  foreach (cores[core]) cores[core].domain = domain_id_t'(core == 0 ? 1 : 2);

  // Core 0 of domain 1 holds line X modified, listed in the filter
  addr = tb_addr(1, 0, 3, 1);
  do_request(0, ReqRdUnique, addr, done);
  expect_true(!done.error && cores[0].state_of(addr) == MesiM, "core 0 holds X modified");

  // Domain 2's read misses take every tracker and keep them while memory is slow
  memory.latency = SlowReadCycles;
  sent = 0;
  start = tb_cycle;
  while (sent < TbCfg.NumTrackers + 8 && tb_cycle - start < 5000) begin
    for (int unsigned core = 1; core < NumCores; core++) begin
      if (sent < TbCfg.NumTrackers + 8 &&
          cores[core].issue(ReqRdShared, tb_addr(2, sent % 2, (sent / 2) % TbCfg.BlockSets,
                                                 200 + sent / (2 * TbCfg.BlockSets))) >= 0)
        sent++;
    end
    tick(1);
  end
  tick(200);
  active = 0;
  foreach (cores[core]) if (core != 0) active += cores[core].txns.num();
  tb_info($sformatf("domain 2 has %0d read misses open", active));
  expect_true(active > TbCfg.NumTrackers, "domain 2's misses exceed the trackers");

  // The write-back waits for a tracker while the flush runs to its end
  uid = cores[0].issue(ReqWriteback, addr);
  expect_true(uid >= 0, "core 0 sends WRITEBACK X");
  tick(100);
  expect_true(cores[0].pulls == 0, "WRITEBACK X not pulled before the flush");
  push_command(CmdFlushDomain, 1'b0, 1, 0, 0, 0, 0, 0, error);
  expect_true(!error, "FLUSH_DOMAIN pushed");
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("FLUSH_DOMAIN status %0d", result[2:0]));
  tb_info($sformatf("flush done at cycle %0d, WRITEBACK X %s", tb_cycle,
                    cores[0].done_log.exists(uid) ? "completed" : "still waiting"));
  expect_true(!cores[0].done_log.exists(uid) && cores[0].pulls == 0,
              "WRITEBACK X still waits for its tracker after the CAM clear");
  expect_true(cores[0].wbuf.exists(addr) && cores[0].wbuf[addr].snooped,
              "the flush's BACK_INV took X's data from the write-back buffer");

  // Memory answers, the trackers retire, and the write-back is refused and logged
  memory.latency = 80;
  wait_done(0, uid, done);
  expect_true(done.error && cores[0].pulls == 1, "WRITEBACK X pulled once and then refused");
  wait_idle(2 * SlowReadCycles);
  check_error_log(ErrWbNonResident, 1, addr, 1);
  check_refused_writebacks(1);

  // X is not lost: the BACK_INV's data reads back once the domain is resident again
  setup_domain(1, 0, 0, 2, 0, std_lchunks);
  cores[1].domain = domain_id_t'(1);
  do_request(1, ReqRdShared, addr, done);
  expect_true(!done.error && done.with_data, "X reads back after the flush");
  tb_info($sformatf("X read back with version %0d, written %0d", cores[1].cache[addr].version,
                    model.latest_of(addr)));
  expect_true(cores[1].cache[addr].version == model.latest_of(addr),
              "X holds the data that core 0 wrote");
  wait_idle(5000);
endtask

// FLUSH_DOMAIN while the domain's cores keep reading and writing back
task automatic test_flush_under_traffic(int unsigned percent);
  logic [31:0] result;
  logic [31:0] value;
  bit error;
  int unsigned errors_before;
  longint unsigned start;
  int unsigned flush_cycles;
  int unsigned bound;

  watchdog_limit = 400000;
  start_block(2);
  make_pool(2, 64);
  foreach (cores[core]) cores[core].keep_log = 1'b0;
  traffic_mix = MixRandom;
  traffic_percent = percent;
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  tick(3000);

  errors_before = 0;
  foreach (cores[core]) if (core % 2 == 0) errors_before += cores[core].errors_seen;
  tb_info($sformatf("flushing domain 1 after %0d requests", traffic_issued));
  push_command(CmdFlushDomain, 1'b0, 1, 0, 0, 0, 0, 0, error);
  expect_true(!error, "FLUSH_DOMAIN pushed");
  start = tb_cycle;
  wait_result(result);
  flush_cycles = tb_cycle - start;
  expect_true(result[2:0] == CmdOk, $sformatf("FLUSH_DOMAIN status %0d", result[2:0]));

  // Check the flush time against the specification's bound, with the domain's traffic running
  // throughout. Domain 1 owns two blocks of each array, and its pool has 64 lines.
  bound = flush_bound(2, 2, NumCores / 2, 64);
  $display("MEASURE flush_cycles %0d %0d", flush_cycles, bound);
  expect_true(flush_cycles <= bound, $sformatf(
              "flush took %0d cycles under the domain's traffic, bound %0d", flush_cycles, bound));
  tick(200);
  traffic_on = 1'b0;
  wait_idle(20000);
  value = 0;
  foreach (cores[core]) if (core % 2 == 0) value += cores[core].errors_seen;
  tb_info($sformatf(
          "domain 1 got %0d error completions during and after the flush", value - errors_before));

  // Write-backs refused after the CAM clear are logged as lost, even where the flush's BACK_INV
  // had taken the data, and that data must still read back
  check_refused_writebacks(1);

  // Check that the domain has no slot or blocks left
  table_read(TblCam, 0, 0, 0, value);
  expect_true(!value[6], $sformatf("CAM entry of domain 1 cleared (0x%0h)", value));
  table_read(TblLlcOwner, 0, 0, 0, value);
  expect_true(value[6], $sformatf("LLC block of domain 1 freed (0x%0h)", value));
  table_read(TblSfOwner, 0, 1, 0, value);
  expect_true(value[6], $sformatf("filter block of domain 1 freed (0x%0h)", value));

  // Make the domain resident again and read every line back
  setup_domain(1, 0, 0, 2, 0, std_lchunks);
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  empty_caches();
  final_check(2);
  wait_idle(5000);
endtask

// Make four dirty LLC lines in each listed set of domain 1 through core 0
task automatic make_dirty(int unsigned lchunk, int unsigned first_offset, int unsigned offsets,
                          int unsigned first_tag, int unsigned tags);
  core_done_t done;
  for (int unsigned offset = first_offset; offset < first_offset + offsets; offset++) begin
    for (int unsigned tag = first_tag; tag < first_tag + tags; tag++) begin
      do_request(0, ReqRdUnique, tb_addr(1, lchunk, offset, tag), done);
      do_request(0, ReqWriteback, tb_addr(1, lchunk, offset, tag), done);
    end
  end
endtask

// Dirty victims of many misses while write responses are slow, so the write-back buffer fills
task automatic test_wbb_full();
  int uids[$];
  line_addr_t addrs[$];
  core_done_t done;
  int unsigned outstanding;
  int unsigned peak;
  int unsigned entries;
  longint unsigned start;

  watchdog_limit = 400000;
  entries = 16;
  start_block(1);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  // Fill every owned way of 32 sets with dirty lines
  for (int unsigned lchunk = 0; lchunk < 2; lchunk++) make_dirty(lchunk, 0, TbCfg.BlockSets, 1, 4);
  wait_idle(5000);
  tb_info("32 sets full of dirty lines");

  // Miss in each set at once, so each fill has a dirty victim
  memory.write_latency = 3000;
  for (int unsigned lchunk = 0; lchunk < 2; lchunk++) begin
    for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++) begin
      int uid;
      addrs.push_back(tb_addr(1, lchunk, offset, 9));
      request(1 + (offset % 3), ReqRdShared, addrs[$], uid);
      uids.push_back(uid);
    end
  end

  // Count writes awaiting their response, at most one per write-back buffer entry
  peak  = 0;
  start = tb_cycle;
  while (!(mesh.idle() && memory.idle())) begin
    bit seen_id[int unsigned];
    outstanding = memory.wr_jobs.size() + memory.aw_q.size();
    if (outstanding > peak) peak = outstanding;
    foreach (memory.wr_jobs[index]) begin
      if (seen_id.exists(memory.wr_jobs[index].id))
        fail_now($sformatf("two writes with ID %0d outstanding", memory.wr_jobs[index].id));
      seen_id[memory.wr_jobs[index].id] = 1'b1;
    end
    tick(1);
    if (tb_cycle - start > 100000) fail_now("traffic did not drain within 100000 cycles");
  end
  tb_info($sformatf("at most %0d writes outstanding", peak));
  expect_true(peak <= entries, $sformatf("at most %0d writes outstanding, seen %0d", entries,
              peak));
  expect_true(peak >= entries - 1, $sformatf(
              "the write-back buffer filled (%0d writes outstanding at most)", peak));
  foreach (uids[index]) begin
    wait_done(1 + (index % TbCfg.BlockSets % 3), uids[index], done);
    expect_true(!done.error && done.with_data, $sformatf("miss of %s completes with data",
                addr_str(addrs[index])));
  end

  // Read every line back against the model
  memory.write_latency = 20;
  empty_caches();
  final_check(1);
  wait_idle(5000);
endtask

// A MIGRATE pushed while the eviction buffer drains waits for it to empty
task automatic test_mig_wait_buffers();
  logic [31:0] result;
  logic [31:0] hold;
  bit error;
  int unsigned writes;
  int unsigned windows;
  longint unsigned drained;
  longint unsigned start;
  longint unsigned ready;

  watchdog_limit = 400000;
  reset_dut(16);
  wait_ready(ready);

  // Domain 1 owns columns 0 and 1 of chunk 0
  table_write_ok(TblLlcOwner, 0, 0, 0, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblLlcOwner, 0, 0, 1, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblSfOwner, 0, 0, 0, owner_value(1'b0, 1), "filter owner");
  table_write_ok(TblLlcMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "LLC map");
  table_write_ok(TblSfMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "filter map");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
  reg_write(RegBudgetBase + 4, 32'd16, error);
  expect_true(!error, "budget written");
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  // Fill both columns of twelve sets with dirty lines, lowest invalid way first
  make_dirty(0, 0, 12, 1, 8);
  wait_idle(5000);
  writes = memory.writes;

  // Displace the 48 dirty lines of column 0, more than the write-back buffer takes, and hold
  // their write responses back so the eviction buffer drains slowly
  memory.write_latency = 3000;
  push_command(CmdMigrate, 1'b0, 1, 0, 0, 0, 0, 1, error);
  expect_true(!error, "first MIGRATE pushed");
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("first MIGRATE status %0d", result[2:0]));
  tick(16);
  expect_true(memory.writes < writes + 48, "displaced lines still draining after the first window");

  // Push the second at once and note when the last displaced line reaches memory
  windows = mesh.llc_windows.size();
  push_command(CmdMigrate, 1'b0, 1, 0, 0, 1, 0, 0, error);
  expect_true(!error, "second MIGRATE pushed");
  drained = 0;
  start   = tb_cycle;
  while (mesh.llc_windows.size() == windows) begin
    if (drained == 0 && memory.writes >= writes + 48) drained = tb_cycle;
    tick(1);
    if (tb_cycle - start > 100000) fail_now("no second window within 100000 cycles");
  end
  tb_info($sformatf("displaced lines written by cycle %0d, second window from cycle %0d", drained,
                    mesh.llc_closed_from));
  expect_true(drained != 0 && mesh.llc_closed_from > drained,
              "the second window starts after the eviction buffer has drained");
  expect_true(mesh.llc_windows[windows] == SpecLlcWindow, $sformatf(
              "second window of %0d cycles", mesh.llc_windows[windows]));
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("second MIGRATE status %0d", result[2:0]));
  reg_read(RegHold, hold, error);
  expect_true(hold[15:0] == SpecLlcWindow, $sformatf("HOLD reads %0d", hold[15:0]));

  memory.write_latency = 20;
  wait_idle(20000);
  final_check(1);
  wait_idle(5000);
endtask

// One pass of the replacement isolation test: domain 1 evicts one of four dirty lines in
// each of four sets, domain 2 optionally hits lines in the sets of the complement index
task automatic isolation_pass(bit with_other, int unsigned tag_base, output int unsigned victims[4]);
  core_done_t  done;
  longint unsigned ready;
  longint unsigned start;
  int unsigned writes;
  line_addr_t  addr;

  reset_dut(16);
  wait_ready(ready);
  setup_domain(1, 0, 0, 1, 0, '{0});
  setup_domain(2, 1, LlcChunks - 1, 1, 0, '{0});
  cores[0].domain = domain_id_t'(1);
  cores[1].domain = domain_id_t'(2);

  for (int unsigned set = 0; set < 4; set++) begin
    make_dirty(0, set, 1, tag_base + 1, 4);
    if (with_other) begin
      // Fill domain 2's ways of the complement set, then hit one of them
      for (int unsigned tag = 1; tag <= 4; tag++) begin
        addr = tb_addr(2, 0, TbCfg.BlockSets - 1 - set, tag_base + tag);
        do_request(1, ReqRdShared, addr, done);
        void'(cores[1].drop(addr));
      end
      addr = tb_addr(2, 0, TbCfg.BlockSets - 1 - set, tag_base + 1 + set);
      do_request(1, ReqRdShared, addr, done);
      void'(cores[1].drop(addr));
    end
    wait_idle(5000);

    // Miss in the full set and find which dirty line went to memory
    writes = memory.writes;
    addr = tb_addr(1, 0, set, tag_base + 5);
    do_request(0, ReqRdShared, addr, done);
    void'(cores[0].drop(addr));
    start = tb_cycle;
    while (memory.writes == writes && tb_cycle - start < 2000) tick(1);
    wait_idle(5000);
    victims[set] = 0;
    for (int unsigned tag = 1; tag <= 4; tag++) begin
      if (memory.mem.exists(tb_addr(1, 0, set, tag_base + tag))) begin
        expect_true(victims[set] == 0, $sformatf("one victim in set %0d", set));
        victims[set] = tag;
      end
    end
    expect_true(victims[set] != 0, $sformatf("a dirty victim of set %0d written to memory", set));
  end
endtask

// Domain 1's victims are the same with and without domain 2's hits in other sets
task automatic test_repl_isolation();
  int unsigned alone[4];
  int unsigned shared[4];

  isolation_pass(1'b0, 100, alone);
  isolation_pass(1'b1, 200, shared);
  foreach (alone[set]) begin
    tb_info($sformatf("set %0d: victim %0d alone, %0d beside domain 2", set, alone[set],
                      shared[set]));
    expect_true(alone[set] == shared[set], $sformatf(
                "set %0d: domain 1's victim does not depend on domain 2's hits", set));
  end
  final_check(2);
  wait_idle(5000);
endtask

// Eight cores miss on eight lines of one filter set at once, more than the domain's ways
task automatic test_sf_set_burst();
  line_addr_t lines[8];
  int uids[8];
  core_done_t done;
  int unsigned owner;

  watchdog_limit = 400000;
  start_block(1);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);

  for (int unsigned round = 0; round < 12; round++) begin
    // Send the eight misses back to back
    foreach (lines[index]) begin
      lines[index] = tb_addr(1, round % 4, 3 + round % 2, 16 * round + index + 1);
      request(index, ReqRdShared, lines[index], uids[index]);
    end
    foreach (lines[index]) begin
      wait_done(index, uids[index], done);
      expect_true(!done.error && done.with_data, $sformatf("round %0d: read of line %0d", round,
                  index));
    end
    wait_idle(5000);

    // Take each line unique from the next core; every other copy must be gone
    foreach (lines[index]) begin
      owner = (index + 1) % 8;
      do_request(owner, ReqRdUnique, lines[index], done);
      expect_true(!done.error && done.state == MesiM, $sformatf(
                  "round %0d: RD_UNIQUE of line %0d granted M", round, index));
      foreach (cores[core]) begin
        if (core != owner)
          expect_true(cores[core].state_of(lines[index]) == MesiI, $sformatf(
                      "round %0d: core %0d keeps no copy of line %0d once core %0d owns it",
                      round, core, index, owner));
      end
      do_request(owner, ReqWriteback, lines[index], done);
    end
    wait_idle(5000);
  end
  final_check(1);
  wait_idle(5000);
endtask

// A flush drops an LLC line and a filter entry whose stored codes are uncorrectable. Neither
// can be written back, so each loss must reach the error log with its set, way and domain.
task automatic test_flush_uncorrectable_logged();
  core_done_t done;
  line_addr_t llc_addr;
  line_addr_t sf_addr;
  int llc_way;
  int sf_way;
  bit error;
  logic [31:0] result;
  logic [31:0] count;
  logic [31:0] info;

  // Domain 1 maps logical chunk 1 onto physical chunk 1 of both arrays
  llc_addr = tb_addr(1, 1, 7, 9);
  sf_addr  = tb_addr(1, 1, 8, 9);
  start_block(1);
  do_request(0, ReqRdUnique, llc_addr, done);
  do_request(0, ReqWriteback, llc_addr, done);
  do_request(1, ReqRdUnique, sf_addr, done);
  wait_idle(2000);

  // Make both stored codes uncorrectable
  bd_find_llc_way(bd_llc_set(1, llc_addr), llc_addr, llc_way);
  bd_find_sf_way(bd_sf_set(1, sf_addr), sf_addr, sf_way);
  expect_true(llc_way >= 0 && sf_way >= 0, "dirty line and filter entry found");
  if (llc_way < 0 || sf_way < 0) return;
  bd_flip_llc_tag(bd_llc_set(1, llc_addr), llc_way, 128'd3);
  bd_flip_sf_entry(bd_sf_set(1, sf_addr), sf_way, 128'd3);
  model.mark_lost(llc_addr);
  model.mark_lost(sf_addr);

  push_command(CmdFlushDomain, 1'b0, 1, 0, 0, 0, 0, 0, error);
  expect_true(!error, "FLUSH_DOMAIN pushed");
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("FLUSH_DOMAIN status %0d", result[2:0]));

  // Check the first logged event of each kind
  reg_read(reg_err(ErrTagUncorrected, 0), count, error);
  reg_read(reg_err(ErrTagUncorrected, 1), info, error);
  tb_info($sformatf("uncorrectable tag events %0d, info 0x%0h", count, info));
  expect_true(count >= 1, "the dropped tag is logged");
  expect_true(info[31] && info[10:0] == 11'(bd_llc_set(1, llc_addr)) &&
              info[19:16] == 4'(llc_way) && info[29:24] == 6'd1,
              "the tag log names its set, way and domain");
  reg_read(reg_err(ErrSfUncorrected, 0), count, error);
  reg_read(reg_err(ErrSfUncorrected, 1), info, error);
  tb_info($sformatf("uncorrectable filter events %0d, info 0x%0h", count, info));
  expect_true(count >= 1, "the dropped filter entry is logged");
  expect_true(info[31] && info[10:0] == 11'(bd_sf_set(1, sf_addr)) &&
              info[19:16] == 4'(sf_way) && info[29:24] == 6'd1,
              "the filter log names its set, way and domain");
endtask

// Domain 1 owns columns 0 and 1 of chunk 0 in the LLC, column 0 in the filter
task automatic two_column_domain();
  longint unsigned ready;
  bit error;
  reset_dut(16);
  wait_ready(ready);
  table_write_ok(TblLlcOwner, 0, 0, 0, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblLlcOwner, 0, 0, 1, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblSfOwner, 0, 0, 0, owner_value(1'b0, 1), "filter owner");
  table_write_ok(TblLlcMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "LLC map");
  table_write_ok(TblSfMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "filter map");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
  reg_write(RegBudgetBase + 4, 32'd16, error);
  expect_true(!error, "budget written");
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);
endtask

// Move four dirty lines a set into column 1 without a lookup, free column 0, then miss in
// each set, so the victim comes from replacement state that only the sweep has written
task automatic sweep_victims(int unsigned tag_base, output int unsigned victims[4]);
  core_done_t done;
  logic [31:0] result;
  bit error;
  int unsigned writes;
  longint unsigned start;
  line_addr_t addr;

  two_column_domain();
  make_dirty(0, 1, 4, tag_base + 1, 4);
  wait_idle(5000);
  push_migrate(1'b0, 1'b1, 1, 0, 0, 0, 0, 1, error);
  expect_true(!error, "MIGRATE with release pushed");
  wait_result(result);
  expect_true(result[2:0] == CmdOk, $sformatf("MIGRATE with release status %0d", result[2:0]));
  tick(16);
  wait_idle(5000);

  for (int unsigned set = 1; set <= 4; set++) begin
    writes = memory.writes;
    addr = tb_addr(1, 0, set, tag_base + 5);
    do_request(0, ReqRdShared, addr, done);
    void'(cores[0].drop(addr));
    start = tb_cycle;
    while (memory.writes == writes && tb_cycle - start < 2000) tick(1);
    wait_idle(5000);
    victims[set-1] = 0;
    for (int unsigned tag = 1; tag <= 4; tag++) begin
      if (memory.mem.exists(tb_addr(1, 0, set, tag_base + tag))) victims[set-1] = tag;
    end
    expect_true(victims[set-1] != 0, $sformatf("a moved dirty line of set %0d evicted", set));
  end
endtask

// The sweep after each reset gives the same victims, whatever ran before the reset
task automatic test_repl_after_reset();
  core_done_t done;
  int unsigned first[4];
  int unsigned again[4];

  watchdog_limit = 400000;
  sweep_victims(300, first);

  // Fill both columns of the four sets and hit a different way of column 1 last in each
  two_column_domain();
  for (int unsigned set = 1; set <= 4; set++) begin
    for (int unsigned tag = 1; tag <= 8; tag++) begin
      do_request(0, ReqRdShared, tb_addr(1, 0, set, 400 + tag), done);
      void'(cores[0].drop(tb_addr(1, 0, set, 400 + tag)));
    end
    do_request(0, ReqRdShared, tb_addr(1, 0, set, 400 + 4 + set), done);
    void'(cores[0].drop(tb_addr(1, 0, set, 400 + 4 + set)));
  end
  wait_idle(5000);

  sweep_victims(500, again);
  foreach (first[index]) begin
    tb_info($sformatf("set %0d: victim %0d after the first reset, %0d after the second",
                      index + 1, first[index], again[index]));
    expect_true(first[index] == again[index], $sformatf(
                "set %0d: the victim does not depend on traffic before the reset", index + 1));
  end
  final_check(1);
  wait_idle(5000);
endtask

// Random traffic of every core on two filter sets with slow memory, so filter victims often
// have an active tracker
task automatic test_sf_busy_victims();
  watchdog_limit = 600000;
  start_block(1);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);
  memory.latency = 600;
  traffic_domains = 1;
  traffic_pool[0].delete();
  for (int unsigned tag = 1; tag <= 20; tag++) begin
    traffic_pool[0].push_back(tb_addr(1, 0, 3, tag));
    traffic_pool[0].push_back(tb_addr(1, 0, 4, tag));
  end
  traffic_mix = MixRandom;
  traffic_percent = 40;
  traffic_issued = 0;
  traffic_limit = 4000;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(100);
  traffic_on = 1'b0;
  wait_idle(100000);
  tb_info($sformatf("%0d requests sent", traffic_issued));
  memory.latency = 80;
  empty_caches();
  final_check(1);
  wait_idle(5000);
endtask

task automatic run_test();
  case (test_name)
    "reg_id": test_reg_id();
    "window_hold": test_window_hold();
    "reg_tables": test_reg_tables();
    "smoke_read_miss": test_smoke_read_miss();
    "smoke_read_hit": test_smoke_read_hit();
    "smoke_writeback": test_smoke_writeback();
    "smoke_mix": test_smoke_mix();
    "row_rds_self": test_row_rds_self();
    "row_rds_owner": test_row_rds_owner();
    "row_rdu_none": test_row_rdu_none();
    "row_rdu_others": test_row_rdu_others();
    "row_upg_listed": test_row_upg_listed();
    "row_upg_unlisted": test_row_upg_unlisted();
    "row_wb_owner": test_row_wb_owner();
    "row_wb_stale": test_row_wb_stale();
    "err_no_slot": test_err_no_slot();
    "err_map": test_err_map();
    "err_unowned": test_err_unowned();
    "reg_reject": test_reg_reject();
    "random_multi": test_random_multi();
    "reset_mid_traffic": test_reset_mid_traffic();
    "reset_first_access": test_reset_first_access();
    "all_hit_mix": test_all_hit_mix();
    "all_hit_mix_two_domains": test_all_hit_mix_two_domains();
    "miss_rate": test_miss_rate();
    "link_booking": test_link_booking();
    "hit_binv_full": test_hit_binv_full();
    "window_hold_inflight": test_window_hold_inflight();
    "way_deadlock": test_way_deadlock();
    "owner_write_race": test_owner_write_race();
    "mig_columns_rule": test_mig_columns_rule();
    "flush_under_traffic": test_flush_under_traffic(30);
    "flush_request_storm": test_flush_under_traffic(100);
    "flush_wb_after_clear": test_flush_wb_after_clear();
    "backdoor_access": test_backdoor_access();
    "flush_uncorrectable_logged": test_flush_uncorrectable_logged();
    "wbb_full": test_wbb_full();
    "mig_wait_buffers": test_mig_wait_buffers();
    "repl_isolation": test_repl_isolation();
    "sf_set_burst": test_sf_set_burst();
    "repl_after_reset": test_repl_after_reset();
    "sf_busy_victims": test_sf_busy_victims();
    default: begin
      bit found;
      run_protocol_test(test_name, found);
      if (!found) run_migration_test(test_name, found);
      if (!found) run_domain_test(test_name, found);
      if (!found) run_hypervisor_test(test_name, found);
      if (!found) run_limits_test(test_name, found);
      if (!found) run_cover_test(test_name, found);
      if (!found) run_fill_test(test_name, found);
      if (!found) run_tracker_test(test_name, found);
      if (!found) run_same_set_test(test_name, found);
      if (!found) run_hold_test(test_name, found);
      if (!found) run_queue_test(test_name, found);
      if (!found) run_stream_test(test_name, found);
      if (!found) run_fault_test(test_name, found);
      if (!found) run_recheck_test(test_name, found);
      if (!found) run_push_test(test_name, found);
      if (!found) fail_now($sformatf("unknown test %s", test_name));
    end
  endcase
endtask
