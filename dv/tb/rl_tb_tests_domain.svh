// Domain isolation and reference-model tests

function automatic void report_model();
  tb_info($sformatf(
          "model: %0d hits, %0d victims, %0d snoops, %0d capacity and %0d order checks, %0d commands, %0d kept fills, %0d read again",
          model.hits_checked,
          model.victims_checked,
          model.snoops_checked,
          model.capacity_checks,
          model.orders_checked,
          model.commands_applied,
          model.fills_kept,
          model.fills_checked
          ));
endfunction

// Profile counters against the model

// Start counting at an interval boundary: stop, reload the timer, wait for
// one interval to end, and clear the model's counts there
task automatic profile_start(int unsigned cycles);
  logic [31:0] value;
  bit error;
  reg_write(RegProfCtrl, 32'h0, error);
  reg_write(RegProfInterval, cycles, error);
  expect_true(!error, "PROF_INTERVAL written");
  reg_read(RegProfStatus, value, error);
  reg_write(RegProfCtrl, 32'h1, error);
  while (1) begin
    logic [31:0] now;
    reg_read(RegProfStatus, now, error);
    if (now[15:0] != value[15:0]) break;
  end
  reg_read(RegProfStatus, value, error);
  profile_intervals = value[15:0];
  model.profile_mark();
endtask

// Call with the traffic of the interval done and drained. Waits for the
// interval to end and compares each domain's snapshot with the model: the
// accesses exactly, the misses between the sure misses and the sure misses
// plus the lookups whose outcome the ports do not show.
task automatic check_profile_counts(int unsigned domains[$]);
  logic [31:0] value;
  bit error;

  reg_read(RegProfStatus, value, error);
  expect_true(value[15:0] == profile_intervals, $sformatf(
              "profile interval still running when its traffic was done (%0d intervals ended)",
              value[15:0] - profile_intervals));
  while (value[15:0] == profile_intervals) reg_read(RegProfStatus, value, error);

  foreach (domains[index]) begin
    int unsigned domain;
    domain = domains[index];
    for (int unsigned group = 0; group < 5; group++) begin
      logic [31:0] accesses;
      logic [31:0] misses;
      int unsigned want_access;
      int unsigned want_miss;
      int unsigned maybe;
      int unsigned counter;
      string name;

      counter = group == 0 ? 0 : 2 * group;
      name = group == 0 ? "all groups" : $sformatf("group %0d", group - 1);
      reg_read(reg_snap(domain, counter), accesses, error);
      expect_true(!error, $sformatf("SNAP[%0d][%0d] read", domain, counter));
      reg_read(reg_snap(domain, counter + 1), misses, error);
      want_access = 0;
      want_miss = 0;
      maybe = 0;
      if (model.prof_access.exists(domain)) begin
        want_access = model.prof_access[domain][group];
        want_miss = model.prof_miss[domain][group];
        maybe = model.prof_maybe[domain][group];
      end
      tb_info($sformatf(
              "profile domain %0d %s: %0d accesses, %0d misses (model %0d, misses %0d to %0d)",
              domain,
              name,
              accesses,
              misses,
              want_access,
              want_miss,
              want_miss + maybe
              ));
      expect_true(accesses == want_access, $sformatf(
                  "domain %0d %s: %0d accesses counted, model %0d", domain, name, accesses,
                  want_access));
      expect_true(misses >= want_miss && misses <= want_miss + maybe, $sformatf(
                  "domain %0d %s: %0d misses counted, model %0d to %0d",
                  domain,
                  name,
                  misses,
                  want_miss,
                  want_miss + maybe
                  ));
    end
  end
  profile_intervals = value[15:0];
  model.profile_mark();
endtask

// Non-interference: one fixed trace of domain A, alone and beside domain B
localparam int unsigned NiDomainA = 1;
localparam int unsigned NiDomainB = 2;
localparam int unsigned NiCoresA = NumCores / 2;

line_addr_t ni_pool_a[$];
line_addr_t ni_pool_b[$];
bit ni_a_done;
bit ni_b_paused;
int unsigned ni_b_shift;
int unsigned ni_b_sent;
int unsigned ni_b_commands;
rl_tb_rng ni_b_rng;

function automatic bit is_domain_line(line_addr_t addr, int unsigned domain);
  return int'(addr[36+:6]) == domain;
endfunction

// Give A column 0 and B columns 1 and 2 of chunks 0 and 1 in both arrays
task automatic ni_owners_b();
  for (int unsigned chunk = 0; chunk < 2; chunk++) begin
    for (int unsigned column = 1; column <= 2; column++) begin
      table_write_ok(TblLlcOwner, 0, chunk, column, owner_value(1'b0, NiDomainB), "B LLC owner");
      table_write_ok(TblSfOwner, 0, chunk, column, owner_value(1'b0, NiDomainB),
                     "B filter owner");
    end
  end
endtask

// Map B's logical chunks with a shift, so that a remap moves every one
task automatic ni_map_b(int unsigned shift);
  for (int unsigned lchunk = 0; lchunk < 4; lchunk++) begin
    table_write_ok(TblLlcMap, 1, lchunk, 0, map_value((lchunk + shift) % 2, lchunk % 4, 1'b1,
                                                      NiDomainB), "B LLC map");
    table_write_ok(TblSfMap, 1, lchunk, 0, map_value((lchunk + shift) % 2, 0, 1'b1, NiDomainB),
                   "B filter map");
  end
  table_write_ok(TblCam, 1, 0, 0, cam_value(1'b1, NiDomainB), "B CAM");
endtask

// Fresh block and memory, so that both runs start from the same state
task automatic ni_start(int unsigned run);
  longint unsigned ready;
  bit error;

  reset_dut(16);
  memory.mem.delete();
  memory.read_log.delete();
  memory.write_log.delete();
  memory.read_done_log.delete();
  memory.read_done_backlog.delete();
  memory.keep_logs = 1'b1;
  model.latest.delete();
  model.mem_version.delete();
  model.lost.delete();
  wait_ready(ready);

  // A's filter has a way for every line of its pool, so that it never
  // back-invalidates: the timing of a BACK_INV would change A's trace
  for (int unsigned chunk = 0; chunk < 2; chunk++) begin
    table_write_ok(TblLlcOwner, 0, chunk, 0, owner_value(1'b0, NiDomainA), "A LLC owner");
    table_write_ok(TblSfOwner, 0, chunk, 0, owner_value(1'b0, NiDomainA), "A filter owner");
    table_write_ok(TblSfOwner, 0, chunk, 3, owner_value(1'b0, NiDomainA), "A filter owner");
  end
  for (int unsigned lchunk = 0; lchunk < 4; lchunk++) begin
    table_write_ok(TblLlcMap, 0, lchunk, 0, map_value(lchunk % 2, lchunk % 4, 1'b1, NiDomainA),
                   "A LLC map");
    table_write_ok(TblSfMap, 0, lchunk, 0, map_value(lchunk % 2, 0, 1'b1, NiDomainA),
                   "A filter map");
  end
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, NiDomainA), "A CAM");
  ni_owners_b();
  ni_b_shift = 0;
  ni_map_b(ni_b_shift);
  reg_write(RegBudgetBase + 16'(4 * NiDomainB), 32'd1000, error);
  expect_true(!error, "B budget written");

  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'(core < NiCoresA ? NiDomainA : NiDomainB);
    cores[core].keep_percent = 100;
    cores[core].keep_log = 1'b1;
    cores[core].rng = new(seed * 7919 + core + 1000 * run);
  end
  tb_info($sformatf("non-interference run %0d set up", run));
endtask

// Pick one of a core's lines in a state, by a generator the test owns
function automatic bit ni_pick(rl_tb_core l2, mesi_e want, rl_tb_rng rng, output line_addr_t addr);
  line_addr_t candidates[$];
  foreach (l2.cache[line]) begin
    if (l2.line_busy.exists(line)) continue;
    if (l2.cache[line].state == want) candidates.push_back(line);
  end
  if (candidates.size() == 0) return 1'b0;
  addr = candidates[rng.below(candidates.size())];
  return 1'b1;
endfunction

// Domain A's trace: one request at a time, each recorded with its outcome
task automatic ni_run_a(int unsigned steps, output string trace[$]);
  rl_tb_rng rng;
  core_done_t done;
  rng = new(seed * 101 + 7);
  trace.delete();
  for (int unsigned step = 0; step < steps; step++) begin
    int unsigned core;
    int unsigned pick;
    int unsigned reads_before;
    int unsigned misses;
    int unsigned version;
    line_addr_t addr;
    req_op_e op;
    bit send;

    core = rng.below(NiCoresA);
    pick = rng.below(100);
    send = 1'b0;
    if (pick < 50) begin
      addr = ni_pool_a[rng.below(ni_pool_a.size())];
      op = rng.chance(50) ? ReqRdShared : ReqRdUnique;
      send = cores[core].can_issue(op, addr);
    end else if (pick < 62) begin
      op = ReqUpgrade;
      send = ni_pick(cores[core], MesiS, rng, addr);
    end else if (pick < 85) begin
      op = ReqWriteback;
      send = ni_pick(cores[core], MesiM, rng, addr);
    end else begin
      if (ni_pick(cores[core], MesiS, rng, addr) || ni_pick(cores[core], MesiE, rng, addr))
        void'(cores[core].drop(addr));
    end
    if (!send) continue;

    reads_before = memory.read_log.size();
    version = op == ReqWriteback ? cores[core].cache[addr].version : 0;
    do_request(core, op, addr, done);
    misses = 0;
    for (int index = reads_before; index < memory.read_log.size(); index++)
      if (is_domain_line(memory.read_log[index], NiDomainA)) misses++;
    if (done.with_data && cores[core].cache.exists(addr)) version = cores[core].cache[addr].version;
    trace.push_back($sformatf(
                    "step %0d core %0d %s %s: %s %s version %0d, %0d memory reads",
                    step,
                    core,
                    req_str(
                        op
                    ),
                    addr_str(
                        addr
                    ),
                    done.error ? "error" : "ok",
                    mesi_str(
                        done.state
                    ),
                    version,
                    misses
                    ));
  end
endtask

// Domain B's random requests on its own pool
function automatic void ni_b_traffic();
  foreach (cores[core]) begin
    rl_tb_core  l2;
    line_addr_t addr;
    int unsigned pick;
    if (core < NiCoresA || !ni_b_rng.chance(30)) continue;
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

function automatic bit ni_b_idle();
  for (int unsigned core = NiCoresA; core < NumCores; core++) if (!cores[core].idle()) return 1'b0;
  return 1'b1;
endfunction

task automatic ni_b_command_result(string label);
  logic [31:0] result;
  wait_result(result);
  ni_b_commands++;
  expect_true(result[2:0] == CmdOk, $sformatf("B %s: status %0d", label, result[2:0]));
endtask

// Write back B's modified lines and drop its clean ones, with its traffic stopped
task automatic ni_b_drain();
  line_addr_t addr;
  ni_b_paused = 1'b1;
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

// B's hypervisor: migrations inside chunk 0, filter migrations, and a flush
// followed by a new map
task automatic ni_b_hypervisor();
  int unsigned round;
  int unsigned llc_src;
  int unsigned sf_src;
  bit error;
  round = 0;
  llc_src = 1;
  sf_src = 1;
  while (!ni_a_done) begin
    tick(400 + ni_b_rng.below(800));
    if (ni_a_done) break;
    case (round % 4)
      0, 2: begin
        push_migrate(1'b0, 1'b0, NiDomainB, ni_b_shift % 2 == 0 ? 0 : 1, 0, llc_src, 0, 3 - llc_src,
                     error);
        expect_true(!error, "B LLC migration pushed");
        ni_b_command_result("LLC migration");
        llc_src = 3 - llc_src;
      end
      1: begin
        push_migrate(1'b1, 1'b0, NiDomainB, ni_b_shift % 2 == 0 ? 0 : 1, 0, sf_src, 0, 3 - sf_src,
                     error);
        expect_true(!error, "B filter migration pushed");
        ni_b_command_result("filter migration");
        sf_src = 3 - sf_src;
      end
      default: begin
        ni_b_drain();
        reg_write(RegCmdCtrl, cmd_ctrl_value(CmdFlushDomain, 1'b0, 1'b0, NiDomainB, 0, 0), error);
        expect_true(!error, "B flush pushed");
        ni_b_command_result("flush");
        ni_owners_b();
        ni_b_shift++;
        ni_map_b(ni_b_shift);
        llc_src = 1;
        sf_src = 1;
        ni_b_paused = 1'b0;
      end
    endcase
    round++;
  end
endtask

// Victims can sit in the write-back buffer after the links go quiet, so
// wait twice before the memory logs are read
task automatic ni_drain();
  wait_idle(40000);
  tick(1000);
  wait_idle(40000);
endtask

task automatic test_noninterference();
  string alone[$];
  string shared[$];
  line_t victims_alone[$];
  line_t victims_shared[$];
  line_addr_t reads_alone[$];
  line_addr_t reads_shared[$];
  int unsigned steps;

  watchdog_limit = 2000000;
  steps = 700;
  ni_pool_a.delete();
  ni_pool_b.delete();
  for (int unsigned tag = 0; tag < 4; tag++)
    for (int unsigned lchunk = 0; lchunk < 4; lchunk++)
      for (int unsigned offset = 0; offset < 4; offset++)
        ni_pool_a.push_back(tb_addr(NiDomainA, lchunk, offset, tag));
  for (int unsigned tag = 0; tag < 8; tag++)
    for (int unsigned lchunk = 0; lchunk < 4; lchunk++)
      for (int unsigned offset = 0; offset < 4; offset++)
        ni_pool_b.push_back(tb_addr(NiDomainB, lchunk, offset, tag));

  // Run 1: A alone
  ni_start(1);
  ni_run_a(steps, alone);
  ni_drain();
  foreach (memory.write_log[index]) begin
    line_addr_t addr;
    int unsigned version;
    void'(line_decode(memory.write_log[index], addr, version));
    if (is_domain_line(addr, NiDomainA)) victims_alone.push_back(memory.write_log[index]);
  end
  foreach (memory.read_log[index])
    if (is_domain_line(memory.read_log[index], NiDomainA)) reads_alone.push_back(memory.read_log[index]);
  tb_info($sformatf("run 1: %0d requests of A, %0d memory reads, %0d lines written", alone.size(),
                    reads_alone.size(), victims_alone.size()));

  // Run 2: the same trace beside B's traffic, commands and remaps, with backpressure
  ni_start(2);
  ni_b_rng = new(seed * 313 + 11);
  ni_b_sent = 0;
  ni_b_commands = 0;
  ni_b_paused = 1'b0;
  mesh.set_backpressure(75);
  memory.set_backpressure(12);
  ni_a_done = 1'b0;
  fork
    begin
      ni_run_a(steps, shared);
      ni_a_done = 1'b1;
    end
    begin
      while (!ni_a_done) begin
        if (!ni_b_paused) ni_b_traffic();
        tick(1);
      end
    end
    ni_b_hypervisor();
  join
  ni_drain();
  mesh.set_backpressure(100);
  memory.set_backpressure(100);
  foreach (memory.write_log[index]) begin
    line_addr_t addr;
    int unsigned version;
    void'(line_decode(memory.write_log[index], addr, version));
    if (is_domain_line(addr, NiDomainA)) victims_shared.push_back(memory.write_log[index]);
  end
  foreach (memory.read_log[index])
    if (is_domain_line(memory.read_log[index], NiDomainA)) reads_shared.push_back(memory.read_log[index]);
  tb_info($sformatf(
          "run 2: %0d requests of A, %0d memory reads, %0d lines written; B sent %0d requests and ran %0d commands",
          shared.size(),
          reads_shared.size(),
          victims_shared.size(),
          ni_b_sent,
          ni_b_commands
          ));

  // Compare A's outcomes
  expect_true(ni_b_sent > 500 && ni_b_commands >= 3, "B was busy during the trace");
  expect_true(alone.size() == shared.size(), $sformatf(
              "A sent %0d requests alone and %0d beside B", alone.size(), shared.size()));
  foreach (alone[index]) begin
    if (index >= shared.size()) break;
    if (alone[index] != shared[index]) begin
      tb_error($sformatf("A's trace differs: alone \"%s\", beside B \"%s\"", alone[index],
                         shared[index]));
      break;
    end
  end
  expect_true(reads_alone == reads_shared, $sformatf(
              "A's memory reads: %0d alone, %0d beside B, same lines in the same order",
              reads_alone.size(), reads_shared.size()));
  victims_alone.sort();
  victims_shared.sort();
  expect_true(victims_alone == victims_shared, $sformatf(
              "A's lines written to memory: %0d alone, %0d beside B, same lines and versions",
              victims_alone.size(), victims_shared.size()));
  memory.keep_logs = 1'b0;
  report_model();
endtask

// Requests of cores of every domain to one line are answered in arrival order
task automatic test_address_order();
  line_addr_t lines[$];
  int unsigned domains;
  int unsigned sent;
  int unsigned checked;
  rl_tb_rng rng;

  watchdog_limit = 400000;
  domains = 4;
  start_block(domains);
  rng = new(seed * 53 + 1);
  mesh.set_backpressure(80);
  foreach (cores[core]) begin
    cores[core].store_on_unique = 1'b0;
    cores[core].keep_percent = 50;
    cores[core].snoop_delay_max = 8;
    cores[core].keep_log = 1'b0;
  end

  // Two lines at the same address in every domain's own partition
  lines.push_back(tb_addr(0, 0, 5, 3));
  lines.push_back(tb_addr(0, 1, 9, 3));
  checked = model.orders_checked;
  sent = 0;
  while (sent < 600) begin
    foreach (cores[core]) begin
      line_addr_t addr;
      rl_tb_core  l2;
      l2 = cores[core];
      addr = lines[rng.below(lines.size())];
      case (l2.state_of(addr))
        MesiM: if (l2.issue(ReqWriteback, addr) >= 0) sent++;
        MesiS: begin
          if (rng.chance(50)) begin
            if (l2.issue(ReqUpgrade, addr) >= 0) sent++;
          end else void'(l2.drop(addr));
        end
        MesiE: void'(l2.drop(addr));
        default: if (l2.issue(rng.chance(50) ? ReqRdShared : ReqRdUnique, addr) >= 0) sent++;
      endcase
    end
    tick(rng.below(24));
  end
  wait_idle(40000);
  mesh.set_backpressure(100);
  tb_info($sformatf("%0d requests to %0d lines from %0d domains, %0d answers checked in order",
                    sent, lines.size(), domains, model.orders_checked - checked));
  expect_true(model.orders_checked - checked >= sent, "every request answered and checked");
  report_model();
endtask

// Two domains share the chunks and look up the same addresses: neither sees
// the other's lines, filter entries or data
task automatic test_alias_isolation();
  longint unsigned ready;
  core_done_t done;
  line_addr_t lines[$];
  int unsigned reads;
  int unsigned hits;
  int unsigned snoops;

  reset_dut(16);
  wait_ready(ready);
  for (int unsigned chunk = 0; chunk < 2; chunk++) begin
    for (int unsigned column = 0; column < 2; column++) begin
      table_write_ok(TblLlcOwner, 0, chunk, column, owner_value(1'b0, column + 1), "LLC owner");
      table_write_ok(TblSfOwner, 0, chunk, column, owner_value(1'b0, column + 1), "filter owner");
    end
  end
  for (int unsigned slot = 0; slot < 2; slot++) begin
    for (int unsigned lchunk = 0; lchunk < 2; lchunk++) begin
      table_write_ok(TblLlcMap, slot, lchunk, 0, map_value(lchunk, 0, 1'b1, slot + 1), "LLC map");
      table_write_ok(TblSfMap, slot, lchunk, 0, map_value(lchunk, 0, 1'b1, slot + 1), "filter map");
    end
    table_write_ok(TblCam, slot, 0, 0, cam_value(1'b1, slot + 1), "CAM");
  end
  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'(core < 2 ? 1 : 2);
    cores[core].store_on_unique = 1'b0;
  end
  for (int unsigned tag = 0; tag < 2; tag++)
    for (int unsigned offset = 0; offset < 4; offset++) lines.push_back(tb_addr(1, 0, offset, tag));

  // A places its lines and hits them
  tb_info("domain 1 places eight lines");
  foreach (lines[index]) begin
    do_request(0, ReqRdShared, lines[index], done);
    void'(cores[0].drop(lines[index]));
  end
  reads = memory.reads;
  hits  = mesh.hits;
  foreach (lines[index]) do_request(0, ReqRdShared, lines[index], done);
  expect_true(mesh.hits == hits + lines.size() && memory.reads == reads,
              "domain 1 hits its own lines");

  // B looks up the same addresses: misses, and no snoop of A's core
  tb_info("domain 2 reads the same addresses");
  reads  = memory.reads;
  hits   = mesh.hits;
  snoops = cores[0].snoops_got[SnpShared] + cores[0].snoops_got[SnpInv];
  foreach (lines[index]) begin
    do_request(2, ReqRdShared, lines[index], done);
    expect_true(done.state == MesiE, $sformatf(
                "domain 2 granted E for %s, which no core of it holds", addr_str(lines[index])));
  end
  expect_true(memory.reads == reads + lines.size(), $sformatf(
              "each read of domain 2 misses (%0d memory reads)", memory.reads - reads));
  expect_true(mesh.hits == hits, "domain 2 hits none of domain 1's lines");
  expect_true(cores[0].snoops_got[SnpShared] + cores[0].snoops_got[SnpInv] == snoops,
              "domain 1's holder is never snooped for domain 2");

  // A modifies a line; B still reads its own copy, and snoops only its own core
  expect_true(cores[0].store(lines[0]), "domain 1 modifies its line");
  do_request(3, ReqRdShared, lines[0], done);
  expect_true(done.state == MesiS && cores[2].snoops_got[SnpShared] == 1,
              "domain 2's reader snoops domain 2's holder");
  expect_true(cores[3].cache[lines[0]].version == 0, $sformatf(
              "domain 2 reads its own clean copy (version %0d)", cores[3].cache[lines[0]].version));
  expect_true(cores[0].state_of(lines[0]) == MesiM, "domain 1 keeps its modified copy");

  // B thrashes its own column in the same sets; A's lines stay
  tb_info("domain 2 fills its ways of the shared sets");
  for (int unsigned tag = 2; tag < 8; tag++) begin
    for (int unsigned offset = 0; offset < 4; offset++) begin
      do_request(2, ReqRdShared, tb_addr(2, 0, offset, tag), done);
      void'(cores[2].drop(tb_addr(2, 0, offset, tag)));
    end
  end
  for (int index = 1; index < lines.size(); index++) void'(cores[0].drop(lines[index]));
  reads = memory.reads;
  hits  = mesh.hits;
  for (int index = 1; index < lines.size(); index++) do_request(0, ReqRdShared, lines[index], done);
  expect_true(mesh.hits == hits + lines.size() - 1 && memory.reads == reads, $sformatf(
              "domain 1's lines survive domain 2's fills (%0d hits, %0d memory reads)",
              mesh.hits - hits, memory.reads - reads));

  // A writes its line back; B still gets memory's value
  do_request(0, ReqWriteback, lines[0], done);
  void'(cores[2].drop(lines[0]));
  void'(cores[3].drop(lines[0]));
  do_request(3, ReqRdShared, lines[0], done);
  expect_true(cores[3].cache[lines[0]].version == 0, $sformatf(
              "domain 2 does not see domain 1's written-back data (version %0d)",
              cores[3].cache[lines[0]].version));
  do_request(1, ReqRdShared, lines[0], done);
  expect_true(cores[1].cache[lines[0]].version == 1, "domain 1 reads its written-back data");
  wait_idle(5000);
  report_model();
endtask

// Profile counts of three domains with lines in every group against the model
task automatic test_profile_model();
  int unsigned domains;
  int unsigned listed[$];
  longint unsigned ready;

  domains = 3;
  watchdog_limit = 400000;
  reset_dut(16);
  wait_ready(ready);
  for (int unsigned domain = 1; domain <= domains; domain++) begin
    for (int unsigned chunk = 2 * domain; chunk < 2 * domain + 2; chunk++) begin
      table_write_ok(TblLlcOwner, 0, chunk, 0, owner_value(1'b0, domain), "LLC owner");
      table_write_ok(TblSfOwner, 0, chunk, 0, owner_value(1'b0, domain), "filter owner");
    end
    for (int unsigned lchunk = 0; lchunk < 4; lchunk++) begin
      table_write_ok(TblLlcMap, domain, lchunk, 0, map_value(2 * domain + lchunk % 2, lchunk, 1'b1,
                                                             domain), "LLC map");
      table_write_ok(TblSfMap, domain, lchunk, 0, map_value(2 * domain + lchunk % 2, 0, 1'b1,
                                                            domain), "filter map");
    end
    table_write_ok(TblCam, domain, 0, 0, cam_value(1'b1, domain), "CAM");
    listed.push_back(domain);
  end
  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'((core % domains) + 1);
    cores[core].keep_log = 1'b0;
  end
  make_pool(domains, 64);

  for (int round = 0; round < 2; round++) begin
    profile_start(30000);
    tb_info($sformatf("profile interval %0d: random traffic", round));
    traffic_mix = MixRandom;
    traffic_percent = 10;
    traffic_issued = 0;
    traffic_limit = 500;
    traffic_on = 1'b1;
    while (traffic_issued < traffic_limit) tick(50);
    traffic_on = 1'b0;
    wait_idle(20000);
    check_profile_counts(listed);
  end
  report_model();
endtask

// A filter migration displaces the entry of a line whose write-back has been
// pulled but turned back: the core answers BACK_INV from its write-back buffer
task automatic test_wb_pulled_binv();
  core_done_t done;
  line_addr_t addr;
  int uid;
  bit error;
  int unsigned offset;
  int unsigned version;
  int unsigned pulls;
  int unsigned back_invs;
  longint unsigned start;

  watchdog_limit = 300000;
  offset = 6;
  addr = tb_addr(1, 0, offset, 3);
  protocol_full_destination(offset);
  do_request(1, ReqRdUnique, addr, done);
  expect_true(!done.error && cores[1].state_of(addr) == MesiM, "core 1 holds the line modified");
  version = model.latest_of(addr);

  // Write-back sent while the filter blocks are closed
  pulls = cores[1].pulls;
  back_invs = cores[1].snoops_got[SnpBackInv];
  push_command(CmdMigrate, 1'b1, 1, 0, 0, 0, 0, 1, error);
  expect_true(!error, "filter MIGRATE pushed");
  start = tb_cycle;
  while (!mesh.sf_closed_prev) begin
    tick(1);
    if (tb_cycle - start > 20000) fail_now("filter window never opened");
  end
  request(1, ReqWriteback, addr, uid);
  start = tb_cycle;
  while (cores[1].pulls == pulls) begin
    tick(1);
    if (tb_cycle - start > 2000) fail_now("write-back never pulled");
  end
  expect_true(mesh.sf_closed_prev, "write-back pulled while the filter blocks are closed");
  tb_info("write-back pulled inside the window");

  protocol_migrate_done(1'b1, "wb_pulled_binv");
  wait_done(1, uid, done);
  expect_true(!done.error, "the write-back completes with WB_DONE");
  expect_true(cores[1].pulls == pulls + 1, "its data was pulled once");
  expect_true(cores[1].snoops_got[SnpBackInv] == back_invs + 1,
              "core 1 got BACK_INV for its displaced entry");

  do_request(0, ReqRdShared, addr, done);
  expect_true(!done.error && done.state == MesiE, "core 0 granted E");
  expect_true(cores[0].cache.exists(addr) && cores[0].cache[addr].version == version, $sformatf(
              "core 0 reads the written-back version %0d", version));
  wait_idle(5000);
endtask

// A write-back pulled before a filter window, with its beats held on the data-in link until the
// window has opened. Its pass meets the closed block and is turned back, and the window
// displaces its entry, so the BACK_INV must not wait for the write-back's tracker.
task automatic test_wb_pulled_window();
  core_done_t done;
  line_addr_t addr;
  int uid;
  bit error;
  int unsigned offset;
  int unsigned version;
  int unsigned pulls;
  int unsigned back_invs;
  longint unsigned start;
  longint unsigned opened;

  watchdog_limit = 300000;
  offset = 7;
  addr = tb_addr(1, 0, offset, 3);
  protocol_full_destination(offset);
  do_request(1, ReqRdUnique, addr, done);
  expect_true(!done.error && cores[1].state_of(addr) == MesiM, "core 1 holds the line modified");
  version = model.latest_of(addr);

  // Pull the write-back with the data-in link held
  pulls = cores[1].pulls;
  back_invs = cores[1].snoops_got[SnpBackInv];
  mesh.din_hold = 1'b1;
  request(1, ReqWriteback, addr, uid);
  start = tb_cycle;
  while (cores[1].pulls == pulls) begin
    tick(1);
    if (tb_cycle - start > 2000) fail_now("write-back never pulled");
  end
  expect_true(!mesh.sf_closed_prev, "write-back pulled before the filter window");

  // Open the window, then let the beats go
  push_command(CmdMigrate, 1'b1, 1, 0, 0, 0, 0, 1, error);
  expect_true(!error, "filter MIGRATE pushed");
  start = tb_cycle;
  while (!mesh.sf_closed_prev) begin
    tick(1);
    if (tb_cycle - start > 20000) fail_now("filter window never opened");
  end
  opened = tb_cycle;
  tick(16);
  expect_true(!cores[1].done_log.exists(uid), "write-back not done while its beats are held");
  mesh.din_hold = 1'b0;
  tb_info("beats of the pulled write-back sent inside the window");

  protocol_migrate_done(1'b1, "wb_pulled_window");
  wait_done(1, uid, done);
  expect_true(!done.error, "the write-back completes with WB_DONE");
  expect_true(done.cycle > opened, "the write-back completes after the window opened");
  expect_true(cores[1].pulls == pulls + 1, "its data was pulled once");
  expect_true(cores[1].snoops_got[SnpBackInv] == back_invs + 1,
              "core 1 got BACK_INV for its displaced entry");

  do_request(0, ReqRdShared, addr, done);
  expect_true(!done.error && done.state == MesiE, "core 0 granted E");
  expect_true(cores[0].cache.exists(addr) && cores[0].cache[addr].version == version, $sformatf(
              "core 0 reads the written-back version %0d", version));
  wait_idle(5000);
endtask

task automatic run_domain_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "noninterference": test_noninterference();
    "wb_pulled_window": test_wb_pulled_window();
    "address_order": test_address_order();
    "alias_isolation": test_alias_isolation();
    "profile_model": test_profile_model();
    "wb_pulled_binv": test_wb_pulled_binv();
    default: found = 1'b0;
  endcase
endtask
