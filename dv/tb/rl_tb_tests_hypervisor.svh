// Hypervisor driver, profiling and register tests

// Read one error kind's count
task automatic err_count(err_kind_e kind, output int unsigned count);
  logic [31:0] value;
  bit error;
  reg_read(reg_err(kind, 0), value, error);
  count = reg_field(value, RL_LLC_ERR_COUNT_COUNT_MASK, RL_LLC_ERR_COUNT_COUNT_SHIFT);
endtask

// Clear the count and the log of one error kind
task automatic err_clear(err_kind_e kind);
  bit error;
  reg_write(reg_err(kind, 0), 32'h0, error);
  expect_true(!error, $sformatf("ERR_COUNT[%0d] cleared", kind));
endtask

// Check the first logged ErrRegister event of a command rejected by a check
task automatic check_cmd_log(int unsigned domain, int unsigned src_chunk, int unsigned src_column,
                             int unsigned count);
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  int unsigned logged;
  bit error;

  err_count(ErrRegister, logged);
  expect_true(logged == count, $sformatf("ErrRegister count %0d, expected %0d", logged, count));
  reg_read(reg_err(ErrRegister, 1), info, error);
  reg_read(reg_err(ErrRegister, 2), low, error);
  reg_read(reg_err(ErrRegister, 3), high, error);
  expect_true(reg_field(info, RL_LLC_ERR_INFO_VALID_MASK, RL_LLC_ERR_INFO_VALID_SHIFT) == 1,
              "ErrRegister log valid");
  expect_true(reg_field(info, RL_LLC_ERR_INFO_DOMAIN_MASK, RL_LLC_ERR_INFO_DOMAIN_SHIFT) == domain,
              $sformatf("rejected command logged with domain %0d (INFO 0x%0h)", domain, info));
  expect_true(reg_field(info, RL_LLC_ERR_INFO_SET_MASK, RL_LLC_ERR_INFO_SET_SHIFT) ==
                  src_chunk * TbCfg.BlockSets,
              $sformatf("rejected command logged with the source chunk's first set (INFO 0x%0h)",
                        info));
  expect_true(reg_field(info, RL_LLC_ERR_INFO_WAY_MASK, RL_LLC_ERR_INFO_WAY_SHIFT) ==
                  src_column * TbCfg.ColumnWays,
              $sformatf("rejected command logged with the source column's first way (INFO 0x%0h)",
                        info));
  expect_true({high[9:0], low} == 42'(RL_LLC_CMD_CTRL_OFFSET), $sformatf(
              "rejected command logged at offset 0x%0h", {high[9:0], low}));
endtask

// Own one LLC column and one filter column of a chunk each, map logical chunks
// 0..count-1 with a profile group each and make the domain resident
task automatic setup_grouped(int unsigned domain, int unsigned slot, int unsigned llc_chunk,
                             int unsigned sf_chunk, int unsigned column, int unsigned count);
  table_write_ok(TblLlcOwner, 0, llc_chunk, column, owner_value(1'b0, domain), "LLC owner");
  table_write_ok(TblSfOwner, 0, sf_chunk, column, owner_value(1'b0, domain), "filter owner");
  for (int unsigned lchunk = 0; lchunk < count; lchunk++) begin
    table_write_ok(TblLlcMap, slot, lchunk, 0, map_value(llc_chunk, lchunk % 4, 1'b1, domain),
                   "LLC map entry");
    table_write_ok(TblSfMap, slot, lchunk, 0, map_value(sf_chunk, lchunk % 4, 1'b1, domain),
                   "filter map entry");
  end
  table_write_ok(TblCam, slot, 0, 0, cam_value(1'b1, domain), "CAM entry");
  tb_info($sformatf(
          "partition: domain %0d in slot %0d, LLC block %0d.%0d, filter block %0d.%0d, %0d logical chunks",
          domain,
          slot,
          llc_chunk,
          column,
          sf_chunk,
          column,
          count
          ));
endtask

// Check that an LLC map entry and an owner hold what the test expects
task automatic expect_map(tbl_sel_e sel, int unsigned slot, int unsigned lchunk,
                          logic [31:0] expected, string what);
  logic [31:0] value;
  table_read(sel, slot, lchunk, 0, value);
  expect_true(value[9:0] == expected[9:0], $sformatf(
              "%s: map entry 0x%0h, expected 0x%0h", what, value[9:0], expected[9:0]));
endtask

task automatic expect_owner(tbl_sel_e sel, int unsigned chunk, int unsigned column,
                            logic [31:0] expected, string what);
  logic [31:0] value;
  table_read(sel, 0, chunk, column, value);
  expect_true(value[6:0] == expected[6:0], $sformatf(
              "%s: owner 0x%0h, expected 0x%0h", what, value[6:0], expected[6:0]));
endtask

// Push a command with every field and wait for its result
task automatic run_command(cmd_kind_e kind, bit sf, int unsigned domain, int unsigned lchunk,
                           int unsigned src_chunk, int unsigned src_column,
                           int unsigned dst_chunk, int unsigned dst_column, int unsigned group,
                           bit free_src, int unsigned new_owner, output cmd_status_e status);
  logic [31:0] result;
  bit error;
  reg_write(RegCmdSrc, cmd_block_value(src_chunk, src_column, lchunk), error);
  reg_write(RegCmdDst, cmd_block_value(dst_chunk, dst_column, 0), error);
  reg_write(RegCmdCtrl, cmd_ctrl_value(kind, sf, free_src, domain, new_owner, group), error);
  expect_true(!error, "command pushed");
  wait_result(result);
  status = cmd_status_e'(reg_field(
      result, RL_LLC_CMD_RESULT_STATUS_MASK, RL_LLC_CMD_RESULT_STATUS_SHIFT
  ));
  tb_info($sformatf(
          "command kind %0d of domain %0d, %0d.%0d to %0d.%0d: status %0d",
          kind,
          domain,
          src_chunk,
          src_column,
          dst_chunk,
          dst_column,
          status
          ));
  expect_true(reg_field(result, RL_LLC_CMD_RESULT_DOMAIN_MASK, RL_LLC_CMD_RESULT_DOMAIN_SHIFT) ==
                  domain, "command result names its domain");
  expect_true(reg_field(result, RL_LLC_CMD_RESULT_KIND_MASK, RL_LLC_CMD_RESULT_KIND_SHIFT) == kind,
              "command result names its kind");
endtask

task automatic read_budget(int unsigned domain, output int unsigned units);
  logic [31:0] value;
  bit error;
  reg_read(reg_budget(domain), value, error);
  expect_true(!error, $sformatf("BUDGET[%0d] read", domain));
  units = reg_field(value, RL_LLC_BUDGET_UNITS_MASK, RL_LLC_BUDGET_UNITS_SHIFT);
endtask

task automatic write_budget(int unsigned domain, int unsigned units);
  bit error;
  reg_write(reg_budget(domain), units, error);
  expect_true(!error, $sformatf("BUDGET[%0d] written", domain));
endtask

// Each MIGRATE takes one budget unit; one that would overdraw is rejected and logged
task automatic test_budget_reject();
  longint unsigned ready;
  core_done_t done;
  cmd_status_e status;
  logic [31:0] value;
  logic [31:0] hold;
  line_addr_t lines[$];
  bit error;
  int unsigned units;
  int unsigned windows;
  int unsigned hits;
  int unsigned queued;

  watchdog_limit = 400000;
  reset_dut(16);
  wait_ready(ready);

  // Domain 1 owns columns 0 and 1 of LLC chunk 0; domain 2 a block of chunk 4
  setup_grouped(1, 0, 0, 0, 0, 2);
  table_write_ok(TblLlcOwner, 0, 0, 1, owner_value(1'b0, 1), "second LLC column");
  setup_grouped(2, 1, 4, 4, 0, 2);
  table_write_ok(TblLlcOwner, 0, 4, 1, owner_value(1'b0, 2), "second LLC column");
  foreach (cores[core]) cores[core].domain = domain_id_t'((core % 2) + 1);

  // Dirty and clean lines of domain 1 in column 0
  for (int unsigned offset = 0; offset < 4; offset++) begin
    lines.push_back(tb_addr(1, 0, offset, 1));
    do_request(0, ReqRdUnique, lines[$], done);
    do_request(0, ReqWriteback, lines[$], done);
    lines.push_back(tb_addr(1, 0, offset, 2));
    do_request(0, ReqRdShared, lines[$], done);
    void'(cores[0].drop(lines[$]));
  end

  // Zero after reset: the first MIGRATE is rejected, budget before owner check
  read_budget(1, units);
  expect_true(units == 0, $sformatf("BUDGET[1] reads %0d after reset", units));
  reg_read(RegHold, hold, error);
  windows = mesh.llc_windows.size();
  run_command(CmdMigrate, 1'b0, 1, 0, 0, 0, 0, 1, 1, 1'b0, 0, status);
  expect_true(status == CmdErrBudget, $sformatf("MIGRATE with budget 0: status %0d", status));
  run_command(CmdMigrate, 1'b0, 1, 0, 0, 2, 0, 1, 1, 1'b0, 0, status);
  expect_true(status == CmdErrBudget, $sformatf(
              "MIGRATE with budget 0 from an unowned block: status %0d (budget is checked first)",
              status));
  check_cmd_log(1, 0, 0, 2);
  tick(16);
  expect_true(mesh.llc_windows.size() == windows, "rejected commands opened no window");
  reg_read(RegHold, value, error);
  expect_true(value == hold, "HOLD unchanged by rejected commands");
  expect_map(TblLlcMap, 0, 0, map_value(0, 0, 1'b1, 0), "map unchanged after budget rejection");

  // Each committed MIGRATE takes exactly one unit, whatever it moves
  write_budget(1, 2);
  read_budget(1, units);
  expect_true(units == 2, $sformatf("BUDGET[1] reads back %0d", units));
  run_command(CmdMigrate, 1'b0, 1, 0, 0, 0, 0, 1, 1, 1'b0, 0, status);
  expect_true(status == CmdOk, $sformatf("MIGRATE with budget 2: status %0d", status));
  read_budget(1, units);
  expect_true(units == 1, $sformatf("budget after one MIGRATE of 8 lines: %0d", units));
  expect_map(TblLlcMap, 0, 0, map_value(0, 1, 1'b1, 0), "MIGRATE wrote the new group");
  run_command(CmdMigrate, 1'b0, 1, 0, 0, 2, 0, 1, 0, 1'b0, 0, status);
  expect_true(status == CmdErrOwner, $sformatf("MIGRATE from an unowned block: status %0d",
                                               status));
  read_budget(1, units);
  expect_true(units == 1, $sformatf("budget after a rejected MIGRATE: %0d", units));
  run_command(CmdMigrate, 1'b0, 1, 0, 0, 1, 0, 0, 2, 1'b0, 0, status);
  expect_true(status == CmdOk, $sformatf("MIGRATE with budget 1: status %0d", status));
  read_budget(1, units);
  expect_true(units == 0, $sformatf("budget after the second MIGRATE: %0d", units));

  // The overdrawing MIGRATE changes nothing and is logged
  err_clear(ErrRegister);
  reg_write(RegIrqStatus, '1, error);
  reg_write(RegIrqEnable, RL_LLC_IRQ_ERROR_MASK, error);
  tick(2);
  expect_true(!irq_o, "interrupt low before the rejection");
  reg_read(RegHold, hold, error);
  windows = mesh.llc_windows.size();
  run_command(CmdMigrate, 1'b0, 1, 0, 0, 0, 0, 1, 3, 1'b0, 0, status);
  expect_true(status == CmdErrBudget, $sformatf("MIGRATE that would overdraw: status %0d", status));
  check_cmd_log(1, 0, 0, 1);
  reg_read(RegIrqStatus, value, error);
  expect_true(reg_field(value, RL_LLC_IRQ_ERROR_MASK, RL_LLC_IRQ_ERROR_SHIFT) == 1 &&
                  reg_field(value, RL_LLC_IRQ_CMD_DONE_MASK, RL_LLC_IRQ_CMD_DONE_SHIFT) == 1,
              $sformatf("IRQ_STATUS 0x%0h has ERROR and CMD_DONE", value));
  expect_true(irq_o, "error interrupt raised");
  reg_write(RegIrqStatus, '1, error);
  tick(2);
  expect_true(!irq_o, "interrupt cleared");
  reg_write(RegIrqEnable, 32'h0, error);
  tick(16);
  expect_true(mesh.llc_windows.size() == windows, "rejected MIGRATE opened no window");
  reg_read(RegHold, value, error);
  expect_true(value == hold, "HOLD unchanged");
  read_budget(1, units);
  expect_true(units == 0, $sformatf("budget stays at %0d", units));
  expect_map(TblLlcMap, 0, 0, map_value(0, 2, 1'b1, 0), "map unchanged by the rejected MIGRATE");
  expect_owner(TblLlcOwner, 0, 0, owner_value(1'b0, 1), "source owner unchanged");
  expect_owner(TblLlcOwner, 0, 1, owner_value(1'b0, 1), "destination owner unchanged");

  // The lines are where the committed commands left them
  hits = mesh.hits;
  foreach (lines[index]) begin
    do_request(0, ReqRdShared, lines[index], done);
    expect_true(!done.error && done.with_data, $sformatf("line %0d read back", index));
    void'(cores[0].drop(lines[index]));
  end
  tb_info($sformatf("%0d of %0d lines hit after two migrations", mesh.hits - hits, lines.size()));

  // A budget raised while the command waits in the queue counts
  write_budget(2, 1);
  reg_write(RegCmdSrc, cmd_block_value(4, 0, 0), error);
  reg_write(RegCmdDst, cmd_block_value(4, 1, 0), error);
  reg_write(RegCmdCtrl, cmd_ctrl_value(CmdMigrate, 1'b0, 1'b0, 2, 0, 0), error);
  reg_write(RegCmdSrc, cmd_block_value(0, 0, 0), error);
  reg_write(RegCmdDst, cmd_block_value(0, 1, 0), error);
  reg_write(RegCmdCtrl, cmd_ctrl_value(CmdMigrate, 1'b0, 1'b0, 1, 0, 0), error);
  reg_read(RegCmdStatus, value, error);
  queued = reg_field(value, RL_LLC_CMD_STATUS_QUEUED_MASK, RL_LLC_CMD_STATUS_QUEUED_SHIFT);
  write_budget(1, 1);
  tb_info($sformatf("budget raised with %0d command queued behind a running one", queued));
  expect_true(queued == 1, $sformatf("domain 1's MIGRATE still queued (%0d)", queued));
  wait_result(value);
  expect_true(value[2:0] == CmdOk, $sformatf("domain 2's MIGRATE: status %0d", value[2:0]));
  wait_result(value);
  expect_true(value[2:0] == CmdOk, $sformatf("MIGRATE with the raised budget: status %0d",
                                             value[2:0]));
  read_budget(1, units);
  expect_true(units == 0, $sformatf("budget of domain 1 back to %0d", units));
  read_budget(2, units);
  expect_true(units == 0, $sformatf("budget of domain 2 down to %0d", units));

  // FLUSH_DOMAIN costs nothing and needs no budget
  run_command(CmdFlushDomain, 1'b0, 2, 0, 0, 0, 0, 0, 0, 1'b0, 0, status);
  expect_true(status == CmdOk, $sformatf("FLUSH_DOMAIN with budget 0: status %0d", status));
  read_budget(2, units);
  expect_true(units == 0, "FLUSH_DOMAIN took no budget");

  // Field width and the domain range
  write_budget(1, 32'hffff_ffff);
  read_budget(1, units);
  expect_true(units == 16'hffff, $sformatf("BUDGET keeps 16 bits (0x%0h)", units));
  reg_read(reg_budget(NumDomains - 1), value, error);
  expect_true(!error, "BUDGET of the last domain exists");
  reg_read(reg_budget(NumDomains), value, error);
  expect_true(error, "BUDGET past the build's domains refused");
  write_budget(1, 0);

  wait_idle(5000);
  final_check(1);
  wait_idle(5000);
endtask

// Try an owner write and check whether it was taken
task automatic owner_write(tbl_sel_e sel, int unsigned chunk, int unsigned column, bit free,
                           int unsigned domain, bit expect_refused, string what);
  logic [31:0] previous;
  bit error;
  table_read(sel, 0, chunk, column, previous);
  table_write(sel, 0, chunk, column, owner_value(free, domain), error);
  expect_true(error == expect_refused, $sformatf(
              "%s: owner write %s", what, error ? "refused" : "taken"));
  expect_owner(sel, chunk, column, expect_refused ? previous : owner_value(free, domain), what);
endtask

// Owner writes need an empty block; refusals raise PSLVERR and are logged
task automatic test_owner_write_rules();
  longint unsigned ready;
  core_done_t done;
  cmd_status_e status;
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  line_addr_t lines[$];
  bit error;
  int unsigned refusals;
  int unsigned logged;
  int unsigned waits;
  int unsigned ticket;

  watchdog_limit = 400000;
  reset_dut(16);
  wait_ready(ready);
  foreach (cores[core]) cores[core].domain = domain_id_t'(1);
  refusals = 0;

  // Empty blocks change hands freely
  owner_write(TblLlcOwner, 2, 1, 1'b0, 1, 1'b0, "free LLC block to domain 1");
  owner_write(TblLlcOwner, 2, 1, 1'b0, 2, 1'b0, "empty LLC block from domain 1 to 2");
  owner_write(TblLlcOwner, 2, 1, 1'b1, 0, 1'b0, "empty LLC block freed");
  owner_write(TblSfOwner, 3, 2, 1'b0, 3, 1'b0, "free filter block to domain 3");
  owner_write(TblSfOwner, 3, 2, 1'b1, 0, 1'b0, "empty filter block freed");

  // A block that holds a line keeps its owner
  setup_grouped(1, 0, 0, 0, 0, 1);
  owner_write(TblLlcOwner, 0, 1, 1'b0, 1, 1'b0, "second LLC column of chunk 0 to domain 1");
  for (int unsigned offset = 0; offset < 4; offset++) begin
    lines.push_back(tb_addr(1, 0, offset, 1));
    do_request(0, ReqRdUnique, lines[$], done);
    do_request(0, ReqWriteback, lines[$], done);
  end
  err_clear(ErrRegister);
  owner_write(TblLlcOwner, 0, 0, 1'b1, 0, 1'b1, "occupied LLC block freed");
  refusals++;
  owner_write(TblLlcOwner, 0, 0, 1'b0, 2, 1'b1, "occupied LLC block to domain 2");
  refusals++;
  owner_write(TblSfOwner, 0, 0, 1'b0, 2, 1'b1, "filter block with entries to domain 2");
  refusals++;

  // Moving the lines away leaves the block occupied
  write_budget(1, 4);
  run_command(CmdMigrate, 1'b0, 1, 0, 0, 0, 0, 1, 0, 1'b0, 0, status);
  expect_true(status == CmdOk, $sformatf("MIGRATE column 0 to 1: status %0d", status));
  owner_write(TblLlcOwner, 0, 0, 1'b1, 0, 1'b1, "emptied block that once held lines");
  refusals++;

  // A release clears the source block's occupancy
  run_command(CmdMigrateRelease, 1'b0, 1, 0, 0, 1, 0, 0, 0, 1'b1, 0, status);
  expect_true(status == CmdOk, $sformatf("MIGRATE column 1 back with release: status %0d", status
              ));
  expect_owner(TblLlcOwner, 0, 1, owner_value(1'b1, 0), "released column is free");
  owner_write(TblLlcOwner, 0, 1, 1'b0, 2, 1'b0, "released column to domain 2");
  owner_write(TblLlcOwner, 0, 1, 1'b1, 0, 1'b0, "released column freed again");

  // Every refusal was logged at TBL_DATA
  err_count(ErrRegister, logged);
  expect_true(logged == refusals, $sformatf("%0d ErrRegister events for %0d refusals", logged,
                                            refusals));
  reg_read(reg_err(ErrRegister, 2), low, error);
  reg_read(reg_err(ErrRegister, 3), high, error);
  expect_true({high[9:0], low} == 42'(RL_LLC_TBL_DATA_OFFSET), $sformatf(
              "refused owner write logged at offset 0x%0h", {high[9:0], low}));

  // An owner write waits while a command runs
  owner_write(TblLlcOwner, 0, 1, 1'b0, 1, 1'b0, "column 1 back to domain 1");
  reg_write(RegCmdSrc, cmd_block_value(0, 0, 0), error);
  reg_write(RegCmdDst, cmd_block_value(0, 1, 0), error);
  reg_write(RegCmdCtrl, cmd_ctrl_value(CmdMigrate, 1'b0, 1'b0, 1, 0, 0), error);
  reg_write(RegTblIndex, tbl_index_value(TblLlcOwner, 0, 5, 3), error);
  reg_write(RegTblData, owner_value(1'b0, 4), error);
  waits = apb_last_waits;
  expect_true(!error, "owner write during a command taken");
  reg_read(RegCmdStatus, value, error);
  tb_info($sformatf("owner write during a MIGRATE waited %0d cycles", waits));
  expect_true(reg_field(value, RL_LLC_CMD_STATUS_RESULTS_MASK, RL_LLC_CMD_STATUS_RESULTS_SHIFT) ==
                  1, $sformatf("the MIGRATE had its result before the owner write ended (0x%0h)",
                               value));
  expect_true(waits >= SpecLlcWindow, $sformatf(
              "owner write waited %0d cycles, at least a window of %0d", waits, SpecLlcWindow));
  wait_result(value);
  expect_true(value[2:0] == CmdOk, $sformatf("MIGRATE status %0d", value[2:0]));

  // A map read of the migrating domain waits for the commit and sees the new entry
  reg_write(RegCmdSrc, cmd_block_value(0, 1, 0), error);
  reg_write(RegCmdDst, cmd_block_value(0, 0, 0), error);
  reg_write(RegCmdCtrl, cmd_ctrl_value(CmdMigrate, 1'b0, 1'b0, 1, 0, 3), error);
  while (mesh.llc_closed_prev == 1'b0) tick(1);
  reg_write(RegTblIndex, tbl_index_value(TblLlcMap, 0, 0, 0), error);
  waits = apb_last_waits;
  reg_read(RegTblData, value, error);
  tb_info($sformatf("map read during the window waited %0d cycles", waits));
  expect_true(value[9:0] == map_value(0, 3, 1'b1, 0), $sformatf(
              "map read during the window returns the committed entry (0x%0h)", value));
  wait_result(value);
  expect_true(value[2:0] == CmdOk, $sformatf("MIGRATE status %0d", value[2:0]));
  tb_info($sformatf("longest APB wait so far %0d cycles", apb.max_wait));

  // FLUSH_DOMAIN frees the blocks and clears their occupancy
  empty_caches();
  run_command(CmdFlushDomain, 1'b0, 1, 0, 0, 0, 0, 0, 0, 1'b0, 0, status);
  expect_true(status == CmdOk, $sformatf("FLUSH_DOMAIN: status %0d", status));
  expect_owner(TblLlcOwner, 0, 0, owner_value(1'b1, 0), "flushed LLC block free");
  expect_owner(TblSfOwner, 0, 0, owner_value(1'b1, 0), "flushed filter block free");
  owner_write(TblLlcOwner, 0, 0, 1'b0, 2, 1'b0, "flushed LLC block to domain 2");
  owner_write(TblSfOwner, 0, 0, 1'b0, 2, 1'b0, "flushed filter block to domain 2");

  // The flushed lines reach memory with their latest data
  wait_idle(5000);
  foreach (lines[index]) begin
    expect_true(memory.mem.exists(lines[index]) && memory.mem[lines[index]] ==
                    line_value(lines[index], model.latest_of(lines[index])), $sformatf(
                "flushed line %s in memory with version %0d",
                addr_str(
                    lines[index]
                ),
                model.latest_of(
                    lines[index]
                )
                ));
  end
endtask

// Save a domain's maps, give its slot to another domain and restore it elsewhere
task automatic save_map(int unsigned slot, output logic [31:0] llc_map[],
                        output logic [31:0] sf_map[]);
  llc_map = new[LlcChunks];
  sf_map  = new[SfChunks];
  for (int unsigned lchunk = 0; lchunk < LlcChunks; lchunk++)
  table_read(TblLlcMap, slot, lchunk, 0, llc_map[lchunk]);
  for (int unsigned lchunk = 0; lchunk < SfChunks; lchunk++)
  table_read(TblSfMap, slot, lchunk, 0, sf_map[lchunk]);
endtask

// Write a whole map, invalid entries included, then the CAM entry last
task automatic restore_map(int unsigned domain, int unsigned slot, logic [31:0] llc_map[],
                           logic [31:0] sf_map[]);
  for (int unsigned lchunk = 0; lchunk < LlcChunks; lchunk++) begin
    table_write_ok(TblLlcMap, slot, lchunk, 0, (llc_map[lchunk] & 32'h3ff) | map_value(
                   0, 0, 1'b0, domain), "LLC map restore");
  end
  for (int unsigned lchunk = 0; lchunk < SfChunks; lchunk++) begin
    table_write_ok(TblSfMap, slot, lchunk, 0, (sf_map[lchunk] & 32'h3ff) | map_value(
                   0, 0, 1'b0, domain), "filter map restore");
  end
  table_write_ok(TblCam, slot, 0, 0, cam_value(1'b1, domain), "CAM entry last");
  tb_info($sformatf("restored domain %0d into slot %0d", domain, slot));
endtask

task automatic test_map_save_restore();
  longint unsigned ready;
  core_done_t done;
  cmd_status_e status;
  logic [31:0] llc_saved[];
  logic [31:0] sf_saved[];
  logic [31:0] other_llc[];
  logic [31:0] other_sf[];
  logic [31:0] value;
  line_addr_t lines[$];
  bit error;
  int unsigned reads;
  int unsigned hits;
  int unsigned valid;
  int unsigned refusals;
  int unsigned logged;

  watchdog_limit = 600000;
  reset_dut(16);
  wait_ready(ready);

  // Domain 1 in slot 0 on LLC chunks 0 and 1, domain 2 in slot 1 on chunk 2
  table_write_ok(TblLlcOwner, 0, 1, 0, owner_value(1'b0, 1), "LLC owner");
  table_write_ok(TblLlcMap, 0, 1, 0, map_value(1, 2, 1'b1, 1), "LLC map entry");
  table_write_ok(TblLlcMap, 0, 2, 0, map_value(1, 3, 1'b1, 1), "LLC map entry");
  setup_grouped(1, 0, 0, 0, 0, 1);
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b0, 1), "CAM entry off for the filter entries");
  table_write_ok(TblSfMap, 0, 1, 0, map_value(0, 1, 1'b1, 1), "filter map entry");
  table_write_ok(TblSfMap, 0, 2, 0, map_value(0, 2, 1'b1, 1), "filter map entry");
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b1, 1), "CAM entry");
  setup_grouped(2, 1, 2, 2, 0, 2);
  foreach (cores[core]) cores[core].domain = domain_id_t'((core % 2) + 1);

  // Dirty and clean lines of domain 1 in the LLC, private caches emptied
  for (int unsigned lchunk = 0; lchunk < 3; lchunk++) begin
    for (int unsigned offset = 0; offset < 3; offset++) begin
      lines.push_back(tb_addr(1, lchunk, offset, 1));
      do_request(0, ReqRdUnique, lines[$], done);
      do_request(0, ReqWriteback, lines[$], done);
      lines.push_back(tb_addr(1, lchunk, offset, 2));
      do_request(0, ReqRdShared, lines[$], done);
      void'(cores[0].drop(lines[$]));
    end
  end
  do_request(1, ReqRdUnique, tb_addr(2, 0, 1, 1), done);
  do_request(1, ReqWriteback, tb_addr(2, 0, 1, 1), done);

  // Save domain 1's maps as software does on a context switch
  save_map(0, llc_saved, sf_saved);
  valid = 0;
  foreach (llc_saved[lchunk]) if (llc_saved[lchunk][9]) valid++;
  expect_true(valid == 3, $sformatf("saved LLC map holds %0d valid entries", valid));
  expect_true(llc_saved[1][9:0] == map_value(1, 2, 1'b1, 0), $sformatf(
              "saved LLC entry 1 reads 0x%0h", llc_saved[1]));
  expect_true(sf_saved[2][9:0] == map_value(0, 2, 1'b1, 0), $sformatf(
              "saved filter entry 2 reads 0x%0h", sf_saved[2]));

  // Map writes are refused while the slot is resident
  err_clear(ErrRegister);
  refusals = 0;
  table_write(TblLlcMap, 0, 5, 0, map_value(0, 0, 1'b1, 1), error);
  expect_true(error, "map write to a resident slot refused");
  refusals++;
  table_write(TblSfMap, 1, 0, 0, map_value(3, 0, 1'b1, 2), error);
  expect_true(error, "filter map write to a resident slot refused");
  refusals++;
  expect_map(TblLlcMap, 0, 5, map_value(0, 0, 1'b0, 0), "refused write left the entry invalid");
  expect_map(TblSfMap, 1, 0, map_value(2, 0, 1'b1, 0), "refused write left the entry unchanged");

  // Release slot 0; domain 1 is then refused
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b0, 1), "CAM entry released");
  do_request(0, ReqRdShared, lines[0], done);
  expect_true(done.error, "read of a domain without a slot answered with ERROR");

  // Domain 3 takes slot 0 with a fresh map
  table_write_ok(TblLlcOwner, 0, 3, 0, owner_value(1'b0, 3), "LLC owner");
  table_write_ok(TblSfOwner, 0, 3, 0, owner_value(1'b0, 3), "filter owner");
  other_llc = new[LlcChunks];
  other_sf  = new[SfChunks];
  foreach (other_llc[lchunk]) other_llc[lchunk] = '0;
  foreach (other_sf[lchunk]) other_sf[lchunk] = '0;
  other_llc[0] = map_value(3, 1, 1'b1, 0);
  other_sf[0]  = map_value(3, 1, 1'b1, 0);
  restore_map(3, 0, other_llc, other_sf);
  cores[2].domain = domain_id_t'(3);
  do_request(2, ReqRdUnique, tb_addr(3, 0, 4, 1), done);
  expect_true(!done.error, "domain 3 reads in slot 0");
  do_request(2, ReqWriteback, tb_addr(3, 0, 4, 1), done);
  do_request(2, ReqRdShared, tb_addr(3, 1, 4, 1), done);
  expect_true(done.error, "domain 3 does not see domain 1's old entry 1");

  // Entries naming chunks that the restored domain owns no column of are refused
  table_write(TblLlcMap, 4, 0, 0, map_value(2, 0, 1'b1, 1), error);
  expect_true(error, "restore of an entry into domain 2's chunk refused");
  refusals++;
  table_write(TblCam, 4, 0, 0, cam_value(1'b1, 2), error);
  expect_true(error, "CAM entry of a domain resident in another slot refused");
  refusals++;

  // Move a logical chunk of domain 1 while it is not resident
  table_write_ok(TblLlcOwner, 0, 5, 0, owner_value(1'b0, 1), "LLC owner");
  write_budget(1, 2);
  run_command(CmdMigrate, 1'b1, 1, 1, 0, 0, 1, 0, 0, 1'b0, 0, status);
  expect_true(status == CmdErrSlot, $sformatf("filter MIGRATE of a non-resident domain: %0d",
                                              status));
  refusals++;
  run_command(CmdMigrate, 1'b0, 1, 1, 1, 0, 5, 0, 3, 1'b0, 0, status);
  expect_true(status == CmdOk, $sformatf("LLC MIGRATE of a non-resident domain: status %0d",
                                         status));
  llc_saved[1] = map_value(5, 3, 1'b1, 0);
  expect_map(TblLlcMap, 0, 1, map_value(0, 0, 1'b0, 0),
             "the MIGRATE wrote no entry into domain 3's slot");
  err_count(ErrRegister, logged);
  expect_true(logged == refusals, $sformatf("%0d ErrRegister events for %0d refusals", logged,
                                            refusals));

  // Switch domain 3 out and restore domain 1 into another slot
  save_map(0, other_llc, other_sf);
  table_write_ok(TblCam, 0, 0, 0, cam_value(1'b0, 3), "CAM entry of domain 3 released");
  restore_map(1, 4, llc_saved, sf_saved);
  for (int unsigned lchunk = 0; lchunk < 3; lchunk++)
  expect_map(TblLlcMap, 4, lchunk, llc_saved[lchunk], "restored LLC entry");

  // Every line of domain 1 is still in the LLC
  reads = memory.reads;
  hits  = mesh.hits;
  foreach (lines[index]) begin
    do_request(0, ReqRdShared, lines[index], done);
    expect_true(!done.error && done.with_data, $sformatf("line %s read after the restore",
                                                         addr_str(lines[index])));
    void'(cores[0].drop(lines[index]));
  end
  tb_info($sformatf(
          "after the restore %0d of %0d reads hit and %0d read memory",
          mesh.hits - hits,
          lines.size(),
          memory.reads - reads
          ));
  expect_true(memory.reads == reads, "no line of the restored domain was read from memory");
  expect_true(mesh.hits - hits == lines.size(), "every read of the restored domain hit");

  // Domain 3 comes back into slot 0 and finds its line
  restore_map(3, 0, other_llc, other_sf);
  do_request(2, ReqRdShared, tb_addr(3, 0, 4, 1), done);
  expect_true(!done.error && done.with_data, "domain 3 reads its line after its restore");
  void'(cores[2].drop(tb_addr(3, 0, 4, 1)));
  wait_idle(5000);
  final_check(2);
  wait_idle(5000);
endtask

task automatic run_hypervisor_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "budget_reject": test_budget_reject();
    "owner_write_rules": test_owner_write_rules();
    "map_save_restore": test_map_save_restore();
    default: found = 1'b0;
  endcase
endtask
