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

// Owner and map writes whose chunk lies past the build's count. The index of every out-of-range
// write folds onto an in-range block by its low bits, and the blocks that it folds onto are
// owned by domain 2 or free, so that a write taken at the folded block shows in the table.
localparam int unsigned RangeRefusalWaits = 2;
localparam int unsigned RangeIndexMax = RL_LLC_TBL_INDEX_INDEX_MASK >> RL_LLC_TBL_INDEX_INDEX_SHIFT;
localparam int unsigned RangePchunkMax = RL_LLC_TBL_MAP_PCHUNK_MASK >> RL_LLC_TBL_MAP_PCHUNK_SHIFT;
localparam int unsigned RangeMaxChunks = RangeIndexMax + 1;
localparam int unsigned RangeOwner = 2;
localparam int unsigned RangeNewOwner = 3;
localparam int unsigned RangeColumn = 1;
localparam int unsigned RangeFreeChunk = 5;
localparam int unsigned RangeOwnedChunk = 8;
localparam int unsigned RangeScratchChunk = 1;
localparam int unsigned RangeScratchColumn = 2;
localparam int unsigned RangeSlot = 1;
localparam int unsigned RangeLchunk = 3;

// Wait states of a table access served in the first migration slot that can take it
localparam int unsigned TableWaitsMin = 8;
localparam int unsigned TableWaitsMax = 15;

// Expected owner and map entries, as this test wrote them
logic [6:0] range_owner[2][RangeMaxChunks][NumColumns];
bit range_owner_written[2][RangeMaxChunks][NumColumns];
logic [9:0] range_map[2][NumSlots][RangeMaxChunks];
bit range_map_written[2][NumSlots][RangeMaxChunks];
int unsigned range_chunks[2];
int unsigned range_turn;
int unsigned range_max_waits;
int unsigned range_map_max_waits;
int unsigned range_map_min_waits;

function automatic tbl_sel_e range_owner_sel(bit sf);
  return sf ? TblSfOwner : TblLlcOwner;
endfunction

function automatic tbl_sel_e range_map_sel(bit sf);
  return sf ? TblSfMap : TblLlcMap;
endfunction

// Logical chunks of a map: the array's set bits above the chunk offset
function automatic int unsigned range_lchunks(bit sf);
  return sf ? SfChunks : LlcChunks;
endfunction

// First chunk past the count, ones that fold onto a free and an owned block, and the field's top
function automatic void range_values(int unsigned count, int unsigned top,
                                     ref int unsigned values[$]);
  int unsigned candidates[4];
  values.delete();
  candidates = '{count, count + RangeFreeChunk, count + RangeOwnedChunk, top};
  foreach (candidates[index]) begin
    bit seen;
    if (candidates[index] < count || candidates[index] > top) continue;
    seen = 1'b0;
    foreach (values[earlier]) if (values[earlier] == candidates[index]) seen = 1'b1;
    if (!seen) values.push_back(candidates[index]);
  end
endfunction

// Write an in-range owner entry that the test expects to be taken, and record it
task automatic range_give(bit sf, int unsigned chunk, int unsigned column, int unsigned domain,
                          string what);
  longint unsigned closed;
  bit error;

  closed = sf ? mesh.sf_any_closed_cycles : mesh.llc_any_closed_cycles;
  table_write(range_owner_sel(sf), 0, chunk, column, owner_value(1'b0, domain), error);
  tick(4);
  expect_true(!error, $sformatf("%s: owner write of %s block %0d.%0d taken", what,
                                hv_array(sf), chunk, column));
  expect_true((sf ? mesh.sf_any_closed_cycles : mesh.llc_any_closed_cycles) > closed, $sformatf(
              "%s: owner write of %s block %0d.%0d closed the block for its first phase", what,
              hv_array(sf), chunk, column));
  if (!error) begin
    range_owner[sf][chunk][column] = 7'(owner_value(1'b0, domain));
    range_owner_written[sf][chunk][column] = 1'b1;
  end
  range_expect_owner(sf, chunk, column, what);
endtask

// Compare one owner entry with the record. An entry never written is free after the sweep.
task automatic range_expect_owner(bit sf, int unsigned chunk, int unsigned column, string what);
  logic [31:0] value;
  table_read(range_owner_sel(sf), 0, chunk, column, value);
  if (range_owner_written[sf][chunk][column])
    expect_true(value[6:0] == range_owner[sf][chunk][column], $sformatf(
                "%s: %s owner %0d.%0d reads 0x%0h, written 0x%0h", what, hv_array(sf), chunk,
                column, value[6:0], range_owner[sf][chunk][column]));
  else
    expect_true(value[6], $sformatf("%s: %s owner %0d.%0d reads 0x%0h, free since the sweep",
                                    what, hv_array(sf), chunk, column, value[6:0]));
endtask

task automatic range_expect_map(bit sf, int unsigned slot, int unsigned lchunk, string what);
  logic [31:0] value;
  table_read(range_map_sel(sf), slot, lchunk, 0, value);
  if (range_map_written[sf][slot][lchunk])
    expect_true(value[9:0] == range_map[sf][slot][lchunk], $sformatf(
                "%s: %s map %0d.%0d reads 0x%0h, written 0x%0h", what, hv_array(sf), slot,
                lchunk, value[9:0], range_map[sf][slot][lchunk]));
  else
    expect_true(!value[9], $sformatf("%s: %s map %0d.%0d reads 0x%0h, invalid since the sweep",
                                     what, hv_array(sf), slot, lchunk, value[9:0]));
endtask

// Read back every owner entry of the build in both arrays
task automatic range_check_owners(string what);
  int unsigned errors_from;
  errors_from = tb_errors;
  for (int sf = 0; sf < 2; sf++)
    for (int unsigned chunk = 0; chunk < range_chunks[sf]; chunk++)
      for (int unsigned column = 0; column < NumColumns; column++)
        range_expect_owner(1'(sf), chunk, column, what);
  tb_info($sformatf("%s: %0d LLC and %0d filter owner entries read back, %0d mismatches", what,
                    range_chunks[0] * NumColumns, range_chunks[1] * NumColumns,
                    tb_errors - errors_from));
endtask

task automatic range_check_maps(string what);
  int unsigned errors_from;
  errors_from = tb_errors;
  for (int sf = 0; sf < 2; sf++)
    for (int unsigned slot = 0; slot < NumSlots; slot++)
      for (int unsigned lchunk = 0; lchunk < range_lchunks(1'(sf)); lchunk++)
        range_expect_map(1'(sf), slot, lchunk, what);
  tb_info($sformatf("%s: %0d LLC and %0d filter map entries read back, %0d mismatches", what,
                    NumSlots * range_lchunks(1'b0), NumSlots * range_lchunks(1'b1),
                    tb_errors - errors_from));
endtask

// Check that the last refusal left one ErrRegister event at the offset of TBL_DATA
task automatic range_expect_logged(string what);
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  int unsigned logged;
  bit error;

  err_count(ErrRegister, logged);
  reg_read(reg_err(ErrRegister, 1), info, error);
  reg_read(reg_err(ErrRegister, 2), low, error);
  reg_read(reg_err(ErrRegister, 3), high, error);
  expect_true(logged == 1 && reg_field(info, RL_LLC_ERR_INFO_VALID_MASK,
                                       RL_LLC_ERR_INFO_VALID_SHIFT) == 1, $sformatf(
              "%s: %0d ErrRegister events logged (INFO 0x%0h), expected 1", what, logged, info));
  expect_true({high[9:0], low} == 42'(RL_LLC_TBL_DATA_OFFSET), $sformatf(
              "%s: ErrRegister logged at offset 0x%0h, expected 0x%0h", what, {high[9:0], low},
              RL_LLC_TBL_DATA_OFFSET));
endtask

// An owner write past the chunk count. The register port must refuse it after the plain wait,
// without a migration slot, and leave TBL_DATA, TBL_INDEX and every owner entry as they were.
task automatic range_owner_refusal(bit sf, int unsigned index);
  logic [31:0] previous;
  logic [31:0] value;
  longint unsigned closed;
  int unsigned waits;
  int unsigned folded;
  string what;
  bit error;

  what = $sformatf("%s owner write at index %0d", hv_array(sf), index);
  folded = index % range_chunks[sf];
  tb_info($sformatf("%s, which folds onto block %0d.%0d", what, folded, RangeColumn));

  // Set the index, which reads the entry. The table refuses the read of a chunk out of range,
  // and the log is cleared after it so that the owner write's event is counted alone.
  reg_write(RegTblIndex, tbl_index_value(range_owner_sel(sf), 0, index, RangeColumn), error);
  expect_true(error, $sformatf("%s: TBL_INDEX write refused for its chunk", what));
  reg_read(RegTblData, previous, error);
  err_clear(ErrRegister);

  // Give the block to a valid domain
  closed = mesh.llc_any_closed_cycles + mesh.sf_any_closed_cycles;
  reg_write(RegTblData, owner_value(1'b0, RangeNewOwner), error);
  waits = apb_last_waits;
  tick(4);
  if (waits > range_max_waits) range_max_waits = waits;
  expect_true(error, $sformatf("%s: refused with PSLVERR", what));
  expect_true(waits == RangeRefusalWaits, $sformatf(
              "%s: completed after %0d wait states, expected %0d", what, waits,
              RangeRefusalWaits));
  expect_true(mesh.llc_any_closed_cycles + mesh.sf_any_closed_cycles == closed, $sformatf(
              "%s: closed a block for %0d cycles, expected no migration slot", what,
              mesh.llc_any_closed_cycles + mesh.sf_any_closed_cycles - closed));

  // Check the registers, the log and the block that the index folds onto
  reg_read(RegTblData, value, error);
  expect_true(value == previous, $sformatf("%s: TBL_DATA reads 0x%0h, before the write 0x%0h",
                                           what, value, previous));
  reg_read(RegTblIndex, value, error);
  expect_true(value == tbl_index_value(range_owner_sel(sf), 0, index, RangeColumn), $sformatf(
              "%s: TBL_INDEX reads 0x%0h", what, value));
  range_expect_logged(what);
  range_expect_owner(sf, folded, RangeColumn, what);

  // Move the scratch block between two domains right after the refusal
  range_give(sf, RangeScratchChunk, RangeScratchColumn, 4 + range_turn % 2,
             $sformatf("in-range write after the %s", what));
  range_turn++;
endtask

// A map write whose physical chunk is past the count. The table refuses it, so TBL_DATA keeps
// the written data. Domain 2 owns a column of the chunk that the value folds onto, except for
// the free block, so a range check made on the low bits alone would take the write.
task automatic range_map_refusal(bit sf, int unsigned pchunk);
  logic [31:0] data;
  logic [31:0] value;
  longint unsigned closed;
  int unsigned waits;
  int unsigned folded;
  string what;
  bit error;

  what = $sformatf("%s map write of physical chunk %0d", hv_array(sf), pchunk);
  folded = pchunk % range_chunks[sf];
  tb_info($sformatf("%s, which folds onto chunk %0d", what, folded));
  err_clear(ErrRegister);

  reg_write(RegTblIndex, tbl_index_value(range_map_sel(sf), RangeSlot, RangeLchunk, 0), error);
  expect_true(!error, $sformatf("%s: TBL_INDEX write taken", what));
  data = map_value(pchunk, 1, 1'b1, RangeOwner);

  // Start each refused write one cycle later in the frame than the one before
  tick(range_turn % MigFrameCycles);
  closed = mesh.llc_any_closed_cycles + mesh.sf_any_closed_cycles;
  reg_write(RegTblData, data, error);
  waits = apb_last_waits;
  tick(4);
  if (waits > range_map_max_waits) range_map_max_waits = waits;
  if (waits < range_map_min_waits) range_map_min_waits = waits;

  // Check the wait of a table access, because the table refuses a map write in its migration
  // slot, where the register port refuses an owner write before the table
  expect_true(error, $sformatf("%s: refused with PSLVERR", what));
  tb_info($sformatf("%s: completed after %0d wait states", what, waits));
  expect_true(waits >= TableWaitsMin && waits <= TableWaitsMax, $sformatf(
              "%s: completed after %0d wait states, expected %0d to %0d", what, waits,
              TableWaitsMin, TableWaitsMax));
  expect_true(mesh.llc_any_closed_cycles + mesh.sf_any_closed_cycles == closed, $sformatf(
              "%s: closed a block for %0d cycles, expected none", what,
              mesh.llc_any_closed_cycles + mesh.sf_any_closed_cycles - closed));

  reg_read(RegTblData, value, error);
  expect_true(value == data, $sformatf("%s: TBL_DATA reads 0x%0h, written 0x%0h", what, value,
                                       data));
  reg_read(RegTblIndex, value, error);
  expect_true(value == tbl_index_value(range_map_sel(sf), RangeSlot, RangeLchunk, 0), $sformatf(
              "%s: TBL_INDEX reads 0x%0h", what, value));
  range_expect_logged(what);
  range_expect_map(sf, RangeSlot, RangeLchunk, what);

  // Map the entry in range right after the refusal, alternating between two owned chunks
  range_map_write(sf, range_turn % 2 ? RangeOwnedChunk : 0, 2 * (range_turn % 2),
                  $sformatf("in-range write after the %s", what));
  range_turn++;
endtask

task automatic range_map_write(bit sf, int unsigned pchunk, int unsigned group, string what);
  logic [31:0] data;
  bit error;
  data = map_value(pchunk, group, 1'b1, RangeOwner);
  table_write(range_map_sel(sf), RangeSlot, RangeLchunk, 0, data, error);
  expect_true(!error, $sformatf("%s: %s map write of physical chunk %0d taken", what,
                                hv_array(sf), pchunk));
  if (!error) begin
    range_map[sf][RangeSlot][RangeLchunk] = data[9:0];
    range_map_written[sf][RangeSlot][RangeLchunk] = 1'b1;
  end
  range_expect_map(sf, RangeSlot, RangeLchunk, what);
endtask

// Owner writes at TBL_INDEX.INDEX past the build's chunk count, and map writes of a physical
// chunk past it, are refused and change no entry
task automatic test_owner_index_range();
  longint unsigned ready;
  logic [31:0] sets;
  logic [31:0] ways;
  int unsigned block_sets;
  int unsigned values[$];
  int unsigned owner_cases;
  int unsigned map_cases;
  bit error;

  watchdog_limit = 600000;
  reset_dut(16);
  wait_ready(ready);
  foreach (range_owner_written[sf, chunk, column]) range_owner_written[sf][chunk][column] = 1'b0;
  foreach (range_map_written[sf, slot, lchunk]) range_map_written[sf][slot][lchunk] = 1'b0;
  range_turn = 0;
  range_max_waits = 0;
  range_map_max_waits = 0;
  range_map_min_waits = '1;

  // Take the chunk counts from the build registers
  reg_read(ApbAddrWidth'(RL_LLC_CFG_SETS_OFFSET), sets, error);
  reg_read(ApbAddrWidth'(RL_LLC_CFG_WAYS_OFFSET), ways, error);
  block_sets = reg_field(ways, RL_LLC_CFG_WAYS_BLOCK_SETS_MASK, RL_LLC_CFG_WAYS_BLOCK_SETS_SHIFT);
  expect_true(block_sets > 0, $sformatf("CFG_WAYS.BLOCK_SETS reads %0d", block_sets));
  if (block_sets == 0) return;
  range_chunks[0] = reg_field(sets, RL_LLC_CFG_SETS_LLC_SETS_MASK,
                              RL_LLC_CFG_SETS_LLC_SETS_SHIFT) / block_sets;
  range_chunks[1] = reg_field(sets, RL_LLC_CFG_SETS_SF_SETS_MASK,
                              RL_LLC_CFG_SETS_SF_SETS_SHIFT) / block_sets;
  tb_info($sformatf("%0d LLC chunks and %0d filter chunks, INDEX field up to %0d",
                    range_chunks[0], range_chunks[1], RangeIndexMax));
  expect_true(range_chunks[0] == LlcChunks && range_chunks[1] == SfChunks, $sformatf(
              "CFG_* give %0d LLC and %0d filter chunks, the build has %0d and %0d",
              range_chunks[0], range_chunks[1], LlcChunks, SfChunks));
  if (range_chunks[0] != LlcChunks || range_chunks[1] != SfChunks) return;

  // Give domain 2 columns 0 and 1 of the chunks that the test folds onto, and the last chunk
  for (int sf = 0; sf < 2; sf++) begin
    int unsigned owned[3];
    owned = '{0, RangeOwnedChunk, range_chunks[sf] - 1};
    foreach (owned[index])
      for (int unsigned column = 0; column <= RangeColumn; column++)
        range_give(1'(sf), owned[index], column, RangeOwner, "set-up");
  end
  range_check_owners("before the out-of-range writes");

  // Map writes past the count, made first because they need domain 2's columns
  map_cases = 0;
  for (int sf = 0; sf < 2; sf++) begin
    range_map_write(1'(sf), range_chunks[sf] - 1, 0, "last physical chunk");
    range_values(range_chunks[sf], RangePchunkMax, values);
    if (values.size() == 0)
      tb_info($sformatf("the %s map's physical chunk field names no chunk past the build's %0d",
                        hv_array(1'(sf)), range_chunks[sf]));
    foreach (values[index]) range_map_refusal(1'(sf), values[index]);
    map_cases += values.size();
  end
  if (map_cases > 0) range_check_maps("after the out-of-range map writes");
  else tb_info("no map write past the count in this build, so the map tables are not swept");

  // Check that a full turn of start cycles reaches both ends of the table-access wait
  if (map_cases >= MigFrameCycles)
    expect_true(range_map_min_waits == TableWaitsMin && range_map_max_waits == TableWaitsMax,
                $sformatf("map refusals from %0d start cycles waited %0d to %0d, expected %0d to %0d",
                          map_cases, range_map_min_waits, range_map_max_waits, TableWaitsMin,
                          TableWaitsMax));

  // Owner writes past the count
  owner_cases = 0;
  for (int sf = 0; sf < 2; sf++) begin
    range_values(range_chunks[sf], RangeIndexMax, values);
    if (values.size() == 0)
      tb_info($sformatf("the INDEX field names no %s chunk past the build's %0d",
                        hv_array(1'(sf)), range_chunks[sf]));
    foreach (values[index]) range_owner_refusal(1'(sf), values[index]);
    owner_cases += values.size();
  end
  if (owner_cases > 0)
    $display("MEASURE owner_range_refusal_waits %0d %0d", range_max_waits, RangeRefusalWaits);
  if (map_cases > 0) begin
    $display("MEASURE map_range_refusal_waits_min %0d %0d", range_map_min_waits, TableWaitsMin);
    $display("MEASURE map_range_refusal_waits %0d %0d", range_map_max_waits, TableWaitsMax);
  end
  range_check_owners("after the out-of-range writes");
  tb_info($sformatf("%0d owner writes and %0d map writes past the chunk count", owner_cases,
                    map_cases));
endtask

task automatic run_limits_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "flush_deferred_filter_update": test_flush_deferred_filter_update();
    "all_hit_mix_din_loop": test_all_hit_mix_din_loop(DinUseAllowed, 1'b1);
    "all_hit_mix_din_loop_long": test_all_hit_mix_din_loop(DinUseLong, 1'b0);
    "owner_write_range": test_owner_write_range();
    "owner_index_range": test_owner_index_range();
    default: found = 1'b0;
  endcase
endtask
