// Tests of flush bounds, credit loops and owner ranges

// Cycles that the other domain's cores hold their BACK_INV answers after the flush starts
localparam int unsigned DeferHold = 2000;

// Cycles from a data-in beat to its credit, and from the credit to the beat that the mesh stop
// sends with it, at the latest that the interface allows and later for characterization
localparam int unsigned DinCreditReturn = 2;
localparam int unsigned DinUseAllowed = 2;
localparam int unsigned DinUseLong = 4;

line_addr_t defer_pool[$];
bit defer_traffic_on;
bit defer_compete;

// Domain 1 gets two LLC columns and one filter column of chunk 0, with logical chunk 0 mapped
// there, so that five lines of one set fit the LLC but not the filter
task automatic defer_setup_domain_one();
  table_write_ok(TblLlcOwner, 0, 0, 0, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblLlcOwner, 0, 0, 1, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblSfOwner, 0, 0, 0, owner_value(1'b0, 1), "filter owner");
  table_write_ok(TblLlcMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "LLC map");
  table_write_ok(TblSfMap, 0, 0, 0, map_value(0, 0, 1'b1, 1), "filter map");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM");
endtask

// Domain 2 reads its pool at random and drops clean copies, so that its filter sets overflow.
// Domain 3 runs the all-hit mix on lines of its own.
function automatic void defer_traffic_step();
  line_addr_t addr;
  foreach (cores[core]) begin
    case (core % 3)
      1: begin
        if (!defer_compete || !traffic_rng.chance(50)) continue;
        if (traffic_rng.chance(30) && cores[core].pick_line(MesiE, addr))
          void'(cores[core].drop(addr));
        if (traffic_rng.chance(30) && cores[core].pick_line(MesiS, addr))
          void'(cores[core].drop(addr));
        addr = defer_pool[traffic_rng.below(defer_pool.size())];
        if (cores[core].can_issue(ReqRdShared, addr)) void'(cores[core].issue(ReqRdShared, addr));
      end
      2: if (traffic_rng.chance(50)) traffic_all_hit(core);
      default: ;
    endcase
  end
endfunction

task automatic defer_run_traffic();
  while (defer_traffic_on) begin
    defer_traffic_step();
    tick(1);
  end
endtask

// A read hit of domain 1 whose filter update waits for a shared back-invalidation entry,
// held by domain 2's victims, while FLUSH_DOMAIN of domain 1 starts
task automatic test_flush_deferred_filter_update();
  core_done_t done;
  longint unsigned ready;
  logic [31:0] result;
  logic [31:0] value;
  line_addr_t target;
  longint unsigned start;
  longint unsigned released;
  int unsigned flush_cycles;
  int unsigned bound;
  int unsigned held;
  int unsigned hits;
  int unsigned reader;
  int unsigned domain_cores;
  int unsigned other_errors;
  int unsigned back_invalidations;
  bit error;
  bit flush_over;

  watchdog_limit = 600000;
  reset_dut(16);
  wait_ready(ready);

  // Set up three domains, each with every third core
  defer_setup_domain_one();
  setup_domain(2, 1, 2, 2, 0, std_lchunks);
  setup_domain(3, 2, 4, 2, 0, std_lchunks);
  foreach (cores[core]) cores[core].domain = domain_id_t'((core % 3) + 1);
  traffic_domains = 3;
  domain_cores = 0;
  foreach (cores[core]) if (core % 3 == 0) domain_cores++;
  for (int unsigned line = 0; line < 128; line++)
    defer_pool.push_back(tb_addr(2, line % 4, (line / 4) % 4, 16 + line / 16));

  // Place the target in domain 1's LLC as a dirty line with no filter entry
  target = tb_addr(1, 0, 0, 0);
  do_request(0, ReqRdUnique, target, done);
  do_request(0, ReqWriteback, target, done);
  expect_true(!done.error, "target written back into the LLC");

  // Fill the target's filter set with four lines of another core of domain 1
  for (int unsigned tag = 1; tag <= 4; tag++) begin
    do_request(3, ReqRdShared, tb_addr(1, 0, 0, tag), done);
    expect_true(!done.error && done.state == MesiE, $sformatf("domain 1 line %0d granted E", tag));
  end

  // Hold every shared back-invalidation entry with domain 2's filter victims
  foreach (cores[core]) if (core % 3 == 1) cores[core].hold_back_inv = 1'b1;
  for (int unsigned offset = 0; offset < TbCfg.BinvShared; offset++) begin
    for (int unsigned tag = 1; tag <= TbCfg.ColumnWays + 1; tag++) begin
      int unsigned core;
      core = 1 + 3 * ((offset + tag) % 2);
      do_request(core, ReqRdShared, tb_addr(2, 0, offset, tag), done);
      expect_true(!done.error, $sformatf("domain 2 read at offset %0d", offset));
    end
  end
  held = 0;
  foreach (cores[core]) held += cores[core].held_q.size();
  tb_info($sformatf("%0d BACK_INV answers of domain 2 held", held));
  expect_true(held >= TbCfg.BinvShared, $sformatf(
              "%0d BACK_INV answers held for %0d shared entries", held, TbCfg.BinvShared));

  // Read the target from a third core of domain 1, a hit whose filter update must wait
  reader = 6;
  hits = mesh.hits;
  do_request(reader, ReqRdShared, target, done);
  expect_true(!done.error && done.state == MesiE, "target read granted E");
  expect_true(mesh.hits == hits + 1, "target read is a hit at the fixed latency");

  // Flush domain 1 while domain 3 keeps hitting
  other_errors = 0;
  foreach (cores[core]) if (core % 3 != 0) other_errors += cores[core].errors_seen;
  foreach (cores[core]) cores[core].keep_log = 1'b0;
  push_command(CmdFlushDomain, 1'b0, 1, 0, 0, 0, 0, 0, error);
  expect_true(!error, "FLUSH_DOMAIN pushed");
  start = tb_cycle;
  released = 0;
  flush_over = 1'b0;
  defer_compete = 1'b0;
  defer_traffic_on = 1'b1;
  fork
    begin
      wait_result(result);
      flush_cycles = int'(tb_cycle - start);
      flush_over = 1'b1;
    end
    begin
      while (!flush_over && tb_cycle - start < DeferHold) tick(1);
      expect_true(!flush_over, $sformatf(
                  "flush still waits for the deferred filter update after %0d cycles",
                  tb_cycle - start));

      // Release the held answers, and let domain 2 compete for the entries from then on
      released = tb_cycle;
      foreach (cores[core]) begin
        cores[core].hold_back_inv = 1'b0;
        cores[core].release_held();
      end
      defer_compete = 1'b1;
      back_invalidations = 0;
      foreach (cores[core])
        if (core % 3 == 1) back_invalidations += cores[core].snoops_got[SnpBackInv];
      tb_info($sformatf("domain 2 answers released %0d cycles after the flush started",
                        released - start));
    end
    defer_run_traffic();
    begin
      while (!flush_over) tick(1);
      defer_traffic_on = 1'b0;
    end
  join

  value = 0;
  foreach (cores[core]) if (core % 3 == 1) value += cores[core].snoops_got[SnpBackInv];
  tb_info($sformatf("domain 2 got %0d BACK_INV snoops between the release and the flush's end",
                    value - back_invalidations));

  // Check the flush time against the hold plus the bound with the models' allowance
  expect_true(result[2:0] == CmdOk, $sformatf("FLUSH_DOMAIN status %0d", result[2:0]));
  bound = int'(released - start) + flush_bound(1, 2, domain_cores, TbCfg.ColumnWays + 1);
  $display("MEASURE flush_deferred_cycles %0d %0d", flush_cycles, bound);
  expect_true(flush_cycles <= bound, $sformatf(
              "flush took %0d cycles, bound %0d with %0d cycles of held answers",
              flush_cycles, bound, released - start));
  wait_idle(20000);

  // Check that domain 1 is gone and its cores hold none of its lines
  table_read(TblCam, 0, 0, 0, value);
  expect_true(!value[6], $sformatf("CAM entry of domain 1 cleared (0x%0h)", value));
  for (int unsigned column = 0; column < 2; column++) begin
    table_read(TblLlcOwner, 0, 0, column, value);
    expect_true(value[6], $sformatf("LLC block 0.%0d of domain 1 freed (0x%0h)", column, value));
  end
  table_read(TblSfOwner, 0, 0, 0, value);
  expect_true(value[6], $sformatf("filter block of domain 1 freed (0x%0h)", value));
  foreach (cores[core]) begin
    if (core % 3 != 0) continue;
    foreach (cores[core].cache[addr])
      if (int'(addr[36+:6]) == 1)
        tb_error($sformatf("core %0d still holds %s %s of domain 1 after the flush", core,
                           mesi_str(cores[core].cache[addr].state), addr_str(addr)));
  end
  expect_true(cores[reader].state_of(target) == MesiI, "the target's reader was back-invalidated");
  expect_true(memory.mem.exists(target) && memory.mem[target] ==
                  line_value(target, model.latest_of(target)), $sformatf(
              "target in memory with version %0d", model.latest_of(target)));

  // Check that domains 2 and 3 kept their slots, blocks and requests
  table_read(TblCam, 1, 0, 0, value);
  expect_true(value[6:0] == cam_value(1'b1, 2), $sformatf("CAM entry of domain 2 (0x%0h)", value));
  table_read(TblCam, 2, 0, 0, value);
  expect_true(value[6:0] == cam_value(1'b1, 3), $sformatf("CAM entry of domain 3 (0x%0h)", value));
  for (int unsigned chunk = 2; chunk < 6; chunk++) begin
    table_read(TblLlcOwner, 0, chunk, 0, value);
    expect_true(value[6:0] == owner_value(1'b0, chunk < 4 ? 2 : 3), $sformatf(
                "LLC owner of chunk %0d kept (0x%0h)", chunk, value));
  end
  value = 0;
  foreach (cores[core]) if (core % 3 != 0) value += cores[core].errors_seen;
  expect_true(value == other_errors, $sformatf(
              "domains 2 and 3 got %0d error completions during the flush", value - other_errors));

  // Make domain 1 resident again and read every line back
  defer_setup_domain_one();
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  empty_caches();
  final_check(3);
  wait_idle(5000);
  report_hit_latency();
endtask

// The all-hit mix with the mesh stop using each data-in credit a given number of cycles after
// the credit pulse
task automatic test_all_hit_mix_din_loop(int unsigned use_cycles, bit check_target);
  int unsigned loop_cycles;
  loop_cycles = DinCreditReturn + use_cycles;
  mesh.din_credit_delay = use_cycles - 1;
  mesh.clear_din_loop();
  all_hit_target_checked = check_target;
  tb_info($sformatf("data-in credits used %0d cycles after their pulse, target %s", use_cycles,
                    check_target ? "checked" : "reported only"));
  test_all_hit_mix();

  // Check the loop that the mesh stop ran, measured at the ports
  $display("MEASURE din_credit_return_max %0d %0d", mesh.din_return_max, DinCreditReturn);
  $display("MEASURE din_credit_loop_min %0d %0d", mesh.din_loop_min, loop_cycles);
  expect_true(mesh.din_returns > 0 && mesh.din_return_min == DinCreditReturn &&
                  mesh.din_return_max == DinCreditReturn, $sformatf(
              "data-in credits returned %0d to %0d cycles after their beats, expected %0d",
              mesh.din_return_min, mesh.din_return_max, DinCreditReturn));
  expect_true(mesh.din_loops > 0 && mesh.din_loop_min == loop_cycles, $sformatf(
              "shortest data-in credit loop %0d cycles, expected %0d", mesh.din_loop_min,
              loop_cycles));
endtask

// Write TBL_DATA with an owner of a domain past the build's count, after TBL_INDEX has read
// the entry. The register port must refuse it at once and leave both registers as they were.
task automatic range_refusal_write(tbl_sel_e sel, int unsigned chunk, int unsigned column,
                                   int unsigned domain, logic [31:0] previous,
                                   int unsigned plain_waits, string what);
  logic [31:0] value;
  int unsigned waits;
  bit error;

  reg_write(RegTblData, owner_value(1'b0, domain), error);
  waits = apb_last_waits;
  expect_true(error, $sformatf("%s: owner write of domain %0d refused", what, domain));
  expect_true(waits == plain_waits, $sformatf(
              "%s: refusal took %0d wait cycles, a plain register write %0d", what, waits,
              plain_waits));
  reg_read(RegTblData, value, error);
  expect_true(value == previous, $sformatf(
              "%s: TBL_DATA kept 0x%0h (reads 0x%0h)", what, previous, value));
  reg_read(RegTblIndex, value, error);
  expect_true(value == tbl_index_value(sel, 0, chunk, column), $sformatf(
              "%s: TBL_INDEX unchanged (0x%0h)", what, value));
endtask

task automatic range_refusal(tbl_sel_e sel, int unsigned chunk, int unsigned column,
                             int unsigned domain, int unsigned plain_waits, string what);
  logic [31:0] previous;
  table_read(sel, 0, chunk, column, previous);
  range_refusal_write(sel, chunk, column, domain, previous, plain_waits, what);
  expect_owner(sel, chunk, column, previous, what);
endtask

// Owner writes naming a domain past the build's count are refused and logged
task automatic test_owner_write_range();
  longint unsigned ready;
  core_done_t done;
  logic [31:0] value;
  logic [31:0] previous;
  logic [31:0] low;
  logic [31:0] high;
  int unsigned domains[$];
  int unsigned plain_waits;
  int unsigned refusals;
  int unsigned logged;
  int unsigned hits;
  bit error;

  watchdog_limit = 400000;
  reset_dut(16);
  wait_ready(ready);
  setup_domain(2, 1, 4, 1, 0, '{0});
  foreach (cores[core]) cores[core].domain = domain_id_t'(2);
  err_clear(ErrRegister);
  reg_write(RegIrqStatus, 32'hffff_ffff, error);
  reg_write(RegIrqEnable, 32'h0, error);
  plain_waits = apb_last_waits;

  // Accept the lowest and highest domains and FREE in both tables
  owner_write(TblLlcOwner, 3, 1, 1'b0, NumDomains - 1, 1'b0, "LLC block to the last domain");
  owner_write(TblLlcOwner, 3, 1, 1'b0, 0, 1'b0, "LLC block to domain 0");
  owner_write(TblLlcOwner, 3, 1, 1'b1, 0, 1'b0, "LLC block freed");
  owner_write(TblSfOwner, 3, 1, 1'b0, NumDomains - 1, 1'b0, "filter block to the last domain");
  owner_write(TblSfOwner, 3, 1, 1'b0, 0, 1'b0, "filter block to domain 0");
  owner_write(TblSfOwner, 3, 1, 1'b1, 0, 1'b0, "filter block freed");
  err_count(ErrRegister, logged);
  expect_true(logged == 0, $sformatf("%0d ErrRegister events for accepted owner writes", logged));

  // Refuse the first domain numbers past the build's count and the last that the field holds
  for (int unsigned domain = NumDomains; domain < 64; domain++) begin
    if (domain == NumDomains || domain == NumDomains + 1 || domain == 63) domains.push_back(domain);
  end
  if (domains.size() == 0)
    tb_info($sformatf("the owner field names no domain past the build's %0d", NumDomains));
  refusals = 0;
  foreach (domains[index]) begin
    range_refusal(TblLlcOwner, 3, 2, domains[index], plain_waits, "free LLC block");
    range_refusal(TblSfOwner, 3, 2, domains[index], plain_waits, "free filter block");
    range_refusal(TblLlcOwner, 4, 0, domains[index], plain_waits, "domain 2's LLC block");
    range_refusal(TblSfOwner, 4, 0, domains[index], plain_waits, "domain 2's filter block");
    refusals += 4;
  end

  // Take FREE whatever the domain bits hold
  if (domains.size() > 0) begin
    owner_write(TblLlcOwner, 3, 2, 1'b0, 5, 1'b0, "LLC block to domain 5");
    table_write(TblLlcOwner, 0, 3, 2, owner_value(1'b1, domains[0]), error);
    expect_true(!error, $sformatf("FREE with domain bits %0d taken", domains[0]));
    table_read(TblLlcOwner, 0, 3, 2, value);
    expect_true(value[6], $sformatf("LLC block freed by FREE with domain bits (0x%0h)", value));
  end

  // Check one logged event a refusal, at the offset of TBL_DATA
  err_count(ErrRegister, logged);
  expect_true(logged == refusals, $sformatf("%0d ErrRegister events for %0d refusals", logged,
                                            refusals));
  if (refusals > 0) begin
    reg_read(reg_err(ErrRegister, 2), low, error);
    reg_read(reg_err(ErrRegister, 3), high, error);
    expect_true({high[9:0], low} == 42'(RL_LLC_TBL_DATA_OFFSET), $sformatf(
                "refused owner write logged at offset 0x%0h", {high[9:0], low}));
    reg_read(RegIrqStatus, value, error);
    expect_true(reg_field(value, RL_LLC_IRQ_ERROR_MASK, RL_LLC_IRQ_ERROR_SHIFT) == 1, $sformatf(
                "IRQ_STATUS.ERROR set by the refusals (0x%0h)", value));
  end

  // Check that a miss of domain 2 still places a line in its block, which the next read hits
  do_request(1, ReqRdShared, tb_addr(2, 0, 5, 1), done);
  expect_true(!done.error && done.state == MesiE, "domain 2 read after the refusals granted E");
  void'(cores[1].drop(tb_addr(2, 0, 5, 1)));
  hits = mesh.hits;
  do_request(1, ReqRdShared, tb_addr(2, 0, 5, 1), done);
  expect_true(!done.error && mesh.hits == hits + 1, "domain 2 hits the line in its block");
  void'(cores[1].drop(tb_addr(2, 0, 5, 1)));
  wait_idle(5000);

  // Refuse at once during a migration window and during FLUSH_DOMAIN of domain 2. TBL_INDEX is
  // set before each command starts, because a table read of these blocks waits for it.
  if (domains.size() > 0) begin
    owner_write(TblLlcOwner, 4, 1, 1'b0, 2, 1'b0, "second LLC column of chunk 4 to domain 2");
    write_budget(2, 1);
    table_read(TblLlcOwner, 0, 4, 1, previous);
    push_migrate(1'b0, 1'b0, 2, 0, 4, 0, 4, 1, error);
    expect_true(!error, "MIGRATE pushed");
    while (!mesh.llc_closed_prev) tick(1);
    range_refusal_write(TblLlcOwner, 4, 1, domains[0], previous, plain_waits,
                        "migrating LLC block");
    expect_true(mesh.llc_closed_prev, "refusal completed inside the window");
    refusals++;
    wait_result(value);
    expect_true(value[2:0] == CmdOk, $sformatf("MIGRATE status %0d", value[2:0]));
    expect_owner(TblLlcOwner, 4, 1, previous, "migrating LLC block");

    table_read(TblSfOwner, 0, 4, 0, previous);
    push_command(CmdFlushDomain, 1'b0, 2, 0, 0, 0, 0, 0, error);
    expect_true(!error, "FLUSH_DOMAIN pushed");
    tick(64);
    range_refusal_write(TblSfOwner, 4, 0, domains[0], previous, plain_waits,
                        "filter block under FLUSH_DOMAIN");
    refusals++;
    reg_read(RegCmdStatus, value, error);
    expect_true(reg_field(value, RL_LLC_CMD_STATUS_RESULTS_MASK, RL_LLC_CMD_STATUS_RESULTS_SHIFT) ==
                    0, $sformatf("refusal completed while the flush runs (CMD_STATUS 0x%0h)",
                                 value));
    wait_result(value);
    expect_true(value[2:0] == CmdOk, $sformatf("FLUSH_DOMAIN status %0d", value[2:0]));
    err_count(ErrRegister, logged);
    expect_true(logged == refusals, $sformatf("%0d ErrRegister events for %0d refusals", logged,
                                              refusals));
  end
  wait_idle(5000);
  report_hit_latency();
endtask

task automatic run_limits_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "flush_deferred_filter_update": test_flush_deferred_filter_update();
    "all_hit_mix_din_loop": test_all_hit_mix_din_loop(DinUseAllowed, 1'b1);
    "all_hit_mix_din_loop_long": test_all_hit_mix_din_loop(DinUseLong, 1'b0);
    "owner_write_range": test_owner_write_range();
    default: found = 1'b0;
  endcase
endtask
