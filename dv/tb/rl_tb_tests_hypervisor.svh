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
                             int unsigned count, bit budget = 1'b1, bit place = 1'b1);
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
  if (place) begin
    expect_true(reg_field(info, RL_LLC_ERR_INFO_SET_MASK, RL_LLC_ERR_INFO_SET_SHIFT) ==
                    src_chunk * TbCfg.BlockSets,
                $sformatf("rejected command logged with the source chunk's first set (INFO 0x%0h)",
                          info));
    expect_true(reg_field(info, RL_LLC_ERR_INFO_WAY_MASK, RL_LLC_ERR_INFO_WAY_SHIFT) ==
                    src_column * TbCfg.ColumnWays,
                $sformatf("rejected command logged with the source column's first way (INFO 0x%0h)",
                          info));
  end

  // Only a budget rejection is a refused CMD_CTRL access with an offset
  if (budget)
    expect_true({high[9:0], low} == 42'(RL_LLC_CMD_CTRL_OFFSET), $sformatf(
                "budget rejection logged at offset 0x%0h", {high[9:0], low}));
  else tb_info($sformatf("rejected command logged with line address 0x%0h", {high[9:0], low}));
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
  err_clear(ErrRegister);
  run_command(CmdMigrate, 1'b0, 1, 0, 0, 2, 0, 1, 0, 1'b0, 0, status);
  expect_true(status == CmdErrOwner, $sformatf("MIGRATE from an unowned block: status %0d",
                                               status));
  check_cmd_log(1, 0, 2, 1, 1'b0);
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

// The log of a rejected command names its domain, source set and source way
task automatic test_cmd_log_fields();
  longint unsigned ready;
  cmd_status_e status;
  bit error;

  watchdog_limit = 200000;
  reset_dut(16);
  wait_ready(ready);
  setup_grouped(2, 0, 5, 5, 1, 1);
  table_write_ok(TblLlcOwner, 0, 5, 2, owner_value(1'b0, 2), "second LLC column");
  table_write_ok(TblLlcOwner, 0, 6, 3, owner_value(1'b0, 2), "LLC column of chunk 6");
  foreach (cores[core]) cores[core].domain = domain_id_t'(2);

  // Budget rejections from columns 1 and 2 of chunk 5
  err_clear(ErrRegister);
  run_command(CmdMigrate, 1'b0, 2, 0, 5, 1, 5, 2, 0, 1'b0, 0, status);
  expect_true(status == CmdErrBudget, $sformatf("MIGRATE with budget 0: status %0d", status));
  check_cmd_log(2, 5, 1, 1);
  err_clear(ErrRegister);
  run_command(CmdMigrate, 1'b0, 2, 0, 5, 2, 5, 1, 0, 1'b0, 0, status);
  expect_true(status == CmdErrBudget, $sformatf("MIGRATE with budget 0: status %0d", status));
  check_cmd_log(2, 5, 2, 1);

  // Rejections by the owner and column checks
  write_budget(2, 4);
  err_clear(ErrRegister);
  run_command(CmdMigrate, 1'b0, 2, 0, 5, 3, 5, 1, 0, 1'b0, 0, status);
  expect_true(status == CmdErrOwner, $sformatf("MIGRATE from an unowned block: status %0d",
                                               status));
  check_cmd_log(2, 5, 3, 1, 1'b0);
  err_clear(ErrRegister);
  run_command(CmdMigrate, 1'b0, 2, 0, 5, 2, 6, 3, 0, 1'b0, 0, status);
  expect_true(status == CmdErrColumns, $sformatf("MIGRATE out of a two-column chunk: status %0d",
                                                 status));
  check_cmd_log(2, 5, 2, 1, 1'b0);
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

// Counts that the test keeps of its own requests, by domain
snap_t prof_expected[int unsigned];
bit prof_placed[line_addr_t];

function automatic void prof_note(int unsigned domain, int unsigned group, bit miss);
  snap_t counts;
  int unsigned accesses;
  int unsigned misses;
  foreach (counts[index]) counts[index] = 0;
  if (prof_expected.exists(domain)) counts = prof_expected[domain];
  accesses = RL_LLC_SNAP_GROUP_ACCESSES(group);
  misses = RL_LLC_SNAP_GROUP_MISSES(group);
  counts[RL_LLC_SNAP_ALL_ACCESSES]++;
  counts[accesses]++;
  if (miss) begin
    counts[RL_LLC_SNAP_ALL_MISSES]++;
    counts[misses]++;
  end
  prof_expected[domain] = counts;
endfunction

// Send one request and count it: a line that the LLC has never held misses
task automatic prof_request(int unsigned core, req_op_e op, line_addr_t addr, bit keep = 1'b0);
  core_done_t done;
  int unsigned domain;
  bit miss;
  domain = int'(addr[36+:6]);
  miss = !prof_placed.exists(addr);
  do_request(core, op, addr, done);
  expect_true(!done.error, $sformatf("%s %s completes", req_str(op), addr_str(addr)));
  prof_placed[addr] = 1'b1;
  prof_note(domain, int'(addr[OffsetBits+:LlcChunkBits]) % 4, miss);
  if (!keep && op != ReqRdUnique && op != ReqUpgrade && cores[core].state_of(addr) != MesiM)
    void'(cores[core].drop(addr));
endtask

task automatic prof_compare(int unsigned domain, string what);
  snap_t counts;
  snap_t expected;
  read_snapshot(domain, counts);
  foreach (expected[index]) expected[index] = 0;
  if (prof_expected.exists(domain)) expected = prof_expected[domain];
  tb_info($sformatf(
          "%s domain %0d: accesses %0d misses %0d, groups %0d/%0d %0d/%0d %0d/%0d %0d/%0d",
          what,
          domain,
          counts[0],
          counts[1],
          counts[2],
          counts[3],
          counts[4],
          counts[5],
          counts[6],
          counts[7],
          counts[8],
          counts[9]
          ));
  foreach (counts[index])
  expect_true(counts[index] == expected[index], $sformatf(
              "%s: SNAP[%0d][%0d] reads %0d, expected %0d",
              what,
              domain,
              index,
              counts[index],
              expected[index]
              ));
endtask

function automatic void prof_reset_counts();
  prof_expected.delete();
endfunction

// Profile counters, snapshots, interval timing and reads across the swap
task automatic test_prof_counts();
  longint unsigned ready;
  longint unsigned start;
  longint unsigned due;
  core_done_t done;
  logic [31:0] value;
  logic [31:0] previous;
  snap_t first;
  bit error;
  bit seen_new;
  int unsigned intervals;
  int unsigned count;
  int unsigned interval;
  int unsigned rises;
  int unsigned old_reads;
  int unsigned new_reads;
  int unsigned swap_wait;
  int unsigned sent;

  watchdog_limit = 600000;
  reset_dut(16);
  wait_ready(ready);
  interval = 6000;

  // Domain 1 owns a whole chunk and maps logical chunks 0..3 in groups 0..3
  for (int unsigned column = 1; column < NumColumns; column++)
  table_write_ok(TblLlcOwner, 0, 0, column, owner_value(1'b0, 1), "LLC owner");
  setup_grouped(1, 0, 0, 0, 0, 4);
  setup_grouped(2, 1, 4, 4, 0, 2);
  foreach (cores[core]) cores[core].domain = domain_id_t'((core % 2) + 1);

  // Interval register
  reg_read(RegProfInterval, value, error);
  expect_true(value == RL_LLC_PROF_INTERVAL_RESET, $sformatf("PROF_INTERVAL resets to 0x%0h",
                                                             value));
  reg_write(RegProfInterval, RL_LLC_PROF_INTERVAL_MIN - 1, error);
  expect_true(error, "PROF_INTERVAL below the minimum refused");
  reg_read(RegProfInterval, value, error);
  expect_true(value == RL_LLC_PROF_INTERVAL_RESET, "refused write left PROF_INTERVAL unchanged");
  reg_read(reg_snap(1, RL_LLC_SNAP_COUNTERS), value, error);
  expect_true(error, "SNAP counter 10 refused");
  reg_read(reg_snap(NumDomains, 0), value, error);
  expect_true(error, "SNAP of a domain past the build's count refused");
  reg_write(reg_snap(1, 0), 32'h1, error);
  expect_true(error, "write to SNAP refused");

  // Lookups before profiling is enabled are not counted
  prof_request(0, ReqRdShared, tb_addr(1, 0, 15, 9));
  prof_reset_counts();

  // Interval 1: traffic of both domains, errors and a non-resident domain
  prof_start(interval);
  prof_wait(interval + 100, intervals);
  prof_clear();
  expect_true(intervals == 1, $sformatf("PROF_STATUS counts %0d interval", intervals));
  prof_compare(1, "empty interval");
  for (int unsigned group = 0; group < 4; group++) begin
    for (int unsigned line = 0; line <= group; line++)
    prof_request(0, ReqRdShared, tb_addr(1, group, line, 1));
    prof_request(0, ReqRdShared, tb_addr(1, group, 0, 1));
  end
  prof_request(0, ReqRdShared, tb_addr(1, 0, 15, 9));
  prof_request(1, ReqRdUnique, tb_addr(2, 1, 3, 1));
  prof_request(1, ReqWriteback, tb_addr(2, 1, 3, 1));
  do_request(0, ReqRdShared, tb_addr(1, 9, 0, 1), done);
  expect_true(done.error, "read of an unmapped chunk answered with ERROR and not counted");
  cores[2].domain = domain_id_t'(5);
  do_request(2, ReqRdShared, tb_addr(5, 0, 0, 1), done);
  expect_true(done.error, "read of a non-resident domain answered with ERROR and not counted");
  cores[2].domain = domain_id_t'(1);
  expect_true(tb_cycle - irq_rises[$] < interval - 500, $sformatf(
              "interval 1 traffic ended %0d cycles into the interval", tb_cycle - irq_rises[$]));
  prof_wait(interval + 100, intervals);
  expect_true(intervals == 2, $sformatf("PROF_STATUS counts %0d intervals", intervals));
  prof_compare(1, "interval 1");
  prof_compare(2, "interval 1");
  prof_compare(5, "interval 1");
  read_snapshot(1, first);
  prof_clear();
  prof_reset_counts();

  // Interval 2: write-backs, upgrades and reads that hit
  for (int unsigned group = 0; group < 4; group++) begin
    prof_request(0, ReqRdUnique, tb_addr(1, group, 8, 1));
    prof_request(0, ReqWriteback, tb_addr(1, group, 8, 1));
  end
  prof_request(0, ReqRdShared, tb_addr(1, 2, 9, 1), 1'b1);
  prof_request(2, ReqRdShared, tb_addr(1, 2, 9, 1), 1'b1);
  prof_request(2, ReqUpgrade, tb_addr(1, 2, 9, 1));
  prof_request(2, ReqWriteback, tb_addr(1, 2, 9, 1));
  void'(cores[0].drop(tb_addr(1, 2, 9, 1)));
  prof_wait(interval + 100, intervals);
  expect_true(intervals == 3, $sformatf("PROF_STATUS counts %0d intervals", intervals));
  prof_compare(1, "interval 2");
  prof_compare(2, "interval 2");
  prof_clear();
  prof_reset_counts();

  // Interval 3: a shorter interval takes effect at the next one
  reg_write(RegProfInterval, interval / 2, error);
  prof_request(0, ReqRdShared, tb_addr(1, 3, 10, 1));
  prof_request(1, ReqRdShared, tb_addr(2, 0, 10, 1));

  // Read one counter back to back across the end of the interval
  due = irq_rises[$] + interval;
  while (tb_cycle + 200 < due) tick(1);
  reg_read(reg_snap(1, RL_LLC_SNAP_ALL_ACCESSES), previous, error);
  old_reads = 0;
  new_reads = 0;
  seen_new = 1'b0;
  swap_wait = 0;
  start = tb_cycle;
  while (tb_cycle < due + 200) begin
    reg_read(reg_snap(1, RL_LLC_SNAP_ALL_ACCESSES), value, error);
    expect_true(!error, "SNAP read across the swap");
    if (value == previous && !seen_new) old_reads++;
    else if (value == 1) begin
      new_reads++;
      seen_new = 1'b1;
      if (apb_last_waits > swap_wait) swap_wait = apb_last_waits;
    end else tb_error($sformatf("SNAP read across the swap returned %0d (old %0d, new 1)", value,
                                previous));
  end
  tb_info($sformatf(
          "across the swap %0d reads returned the old snapshot and %0d the new, longest wait %0d cycles",
          old_reads,
          new_reads,
          swap_wait
          ));
  expect_true(old_reads > 0 && new_reads > 0, "reads saw both snapshots across the swap");
  prof_wait(interval, intervals);
  prof_compare(1, "interval 3");
  prof_compare(2, "interval 3");
  prof_clear();
  prof_reset_counts();

  // Interval lengths between interrupts
  rises = irq_rises.size();
  for (int unsigned index = 1; index < rises; index++) begin
    tb_info($sformatf("interval %0d: %0d cycles", index, irq_rises[index] - irq_rises[index-1]));
  end
  expect_true(irq_rises[1] - irq_rises[0] == interval, "interval 1 lasts PROF_INTERVAL cycles");
  expect_true(irq_rises[3] - irq_rises[2] == interval,
              "interval 3 keeps its length after a new value");

  // A stream of reads across two interval ends is counted once
  sent = 0;
  start = tb_cycle;
  prof_wait(interval, intervals);
  expect_true(irq_rises[$] - irq_rises[$-1] == interval / 2, $sformatf(
              "the new PROF_INTERVAL takes effect at the next interval (%0d cycles)",
              irq_rises[$] - irq_rises[$-1]));
  prof_clear();
  prof_reset_counts();
  fork
    begin
      for (int unsigned line = 0; line < 64; line++) begin
        prof_request(0, ReqRdShared, tb_addr(1, line % 4, 11 + line / 16, line / 4 % 4 + 2));
        sent++;
      end
    end
    begin
      int unsigned round;
      round = 0;
      while (sent < 64) begin
        prof_wait(interval, intervals);
        read_snapshot(1, first);
        prof_clear();
        tb_info($sformatf("stream interval %0d counted %0d accesses with %0d requests sent",
                          round, first[RL_LLC_SNAP_ALL_ACCESSES], sent));
        foreach (first[index]) prof_expected[1][index] -= first[index];
        round++;
      end
      expect_true(round >= 2, $sformatf("the stream crossed %0d interval ends", round));
    end
  join
  prof_wait(interval, intervals);
  read_snapshot(1, first);
  prof_clear();
  foreach (first[index]) prof_expected[1][index] -= first[index];
  foreach (first[index])
  expect_true(prof_expected[1][index] == 0, $sformatf(
              "stream of %0d requests: counter %0d differs by %0d over the intervals",
              sent,
              index,
              prof_expected[1][index]
              ));

  // Clearing ENABLE stops counting and reloads the timer
  reg_write(RegProfCtrl, 32'h0, error);
  prof_reset_counts();
  prof_request(0, ReqRdShared, tb_addr(1, 1, 14, 1));
  prof_reset_counts();
  tick(interval);
  expect_true(!irq_o, "no interval ends while profiling is off");
  rises = irq_rises.size();
  reg_write(RegProfCtrl, RL_LLC_PROF_CTRL_ENABLE_MASK, error);
  start = tb_cycle;
  prof_request(0, ReqRdShared, tb_addr(1, 1, 14, 2));
  prof_wait(interval, intervals);
  tb_info($sformatf("first interval after re-enabling ended %0d cycles after the write",
                    irq_rises[$] - start));
  expect_true(irq_rises[$] - start >= interval / 2 - 4 && irq_rises[$] - start <= interval / 2 + 8,
              "a re-enabled timer runs a full interval");
  prof_compare(1, "after re-enabling");
  prof_clear();

  // Count a lookup in its LLC map entry's group, whatever the filter entry holds
  table_write_ok(TblLlcOwner, 0, 8, 0, owner_value(1'b0, 3), "LLC owner");
  table_write_ok(TblSfOwner, 0, 8, 0, owner_value(1'b0, 3), "filter owner");
  table_write_ok(TblLlcMap, 2, 0, 0, map_value(8, 1, 1'b1, 3), "LLC map entry in group 1");
  table_write_ok(TblSfMap, 2, 0, 0, map_value(8, 2, 1'b1, 3), "filter map entry in group 2");
  table_write_ok(TblCam, 2, 0, 0, cam_value(1'b1, 3), "CAM entry");
  cores[2].domain = domain_id_t'(3);
  do_request(2, ReqRdShared, tb_addr(3, 0, 0, 1), done);
  expect_true(!done.error, "domain 3 read completes");
  prof_wait(interval, intervals);
  read_snapshot(3, first);
  prof_clear();
  tb_info($sformatf("a lookup with LLC group 1 and filter group 2 counted in group %0s",
                    first[RL_LLC_SNAP_GROUP_ACCESSES(1)] == 1 ? "1 (LLC map)" :
                    first[RL_LLC_SNAP_GROUP_ACCESSES(2)] == 1 ? "2 (filter map)" : "neither"));
  expect_true(first[RL_LLC_SNAP_ALL_ACCESSES] == 1 && first[RL_LLC_SNAP_GROUP_ACCESSES(1)] == 1,
              "the lookup is counted once, in the LLC map entry's group");

  // Random traffic of both domains in one interval, checked by the reference model
  foreach (cores[core]) cores[core].domain = domain_id_t'((core % 2) + 1);
  traffic_domains = 2;
  traffic_pool[0].delete();
  traffic_pool[1].delete();
  for (int unsigned line = 0; line < 64; line++) begin
    traffic_pool[0].push_back(tb_addr(1, line % 4, (line / 4) % 8, 20 + line / 32));
    traffic_pool[1].push_back(tb_addr(2, line % 2, (line / 2) % 8, 20 + line / 16));
  end
  foreach (cores[core]) cores[core].keep_log = 1'b0;
  profile_start(40000);
  traffic_mix = MixRandom;
  traffic_percent = 10;
  traffic_issued = 0;
  traffic_limit = 400;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(50);
  traffic_on = 1'b0;
  wait_idle(20000);
  tb_info($sformatf("random interval: %0d requests sent", traffic_issued));
  check_profile_counts('{1, 2});
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  reg_write(RegProfCtrl, 32'h0, error);
  wait_idle(5000);
endtask

// Intervals of the back-to-back profile test
localparam int unsigned ProfRunCycles = 1000;
localparam int unsigned ProfRunIntervals = 12;
localparam int unsigned ProfMixedFrom = 8;

// Domain 4 is quiet in these intervals: its cores stop at the start of the interval before
function automatic bit prof_quiet_interval(int unsigned interval);
  return interval == 4 || interval == 10;
endfunction

// Counts of short intervals at the all-hit rate and then with clean misses, summed over the
// intervals and compared with the model, and intervals without lookups that read zero
task automatic test_prof_interval();
  longint unsigned ready;
  int unsigned domains;
  int unsigned intervals;
  int unsigned expected_intervals;
  int unsigned busy_intervals;
  longint unsigned busy_lookups;
  real rate;
  real best_rate;
  logic [31:0] value;
  bit error;
  snap_t counts;
  longint unsigned total[int unsigned][RL_LLC_SNAP_COUNTERS];

  domains = 4;
  watchdog_limit = 600000;
  reset_dut(16);
  wait_ready(ready);

  // Each domain's LLC map entries carry groups that differ between domains
  for (int unsigned domain = 1; domain <= domains; domain++) begin
    int unsigned first_chunk;
    first_chunk = 2 * (domain - 1);
    for (int unsigned chunk = first_chunk; chunk < first_chunk + 2; chunk++) begin
      table_write_ok(TblLlcOwner, 0, chunk, (domain - 1) % NumColumns, owner_value(1'b0, domain),
                     "LLC owner");
      table_write_ok(TblSfOwner, 0, chunk, (domain - 1) % NumColumns, owner_value(1'b0, domain),
                     "filter owner");
    end
    for (int unsigned lchunk = 0; lchunk < 4; lchunk++) begin
      table_write_ok(TblLlcMap, domain - 1, lchunk, 0, map_value(first_chunk + lchunk % 2,
                                                                 (lchunk + domain) % 4, 1'b1,
                                                                 domain), "LLC map");
      table_write_ok(TblSfMap, domain - 1, lchunk, 0, map_value(first_chunk + lchunk % 2, 0, 1'b1,
                                                                domain), "filter map");
    end
    table_write_ok(TblCam, domain - 1, 0, 0, cam_value(1'b1, domain), "CAM");
    for (int unsigned counter = 0; counter < RL_LLC_SNAP_COUNTERS; counter++)
      total[domain][counter] = 0;
  end
  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'((core % domains) + 1);
    cores[core].keep_log = 1'b0;
  end
  traffic_domains = domains;

  // Place the all-hit lines with profiling off
  traffic_mix = MixAllHit;
  traffic_percent = 100;
  traffic_issued = 0;
  traffic_limit = NumCores * all_hit_lines * 2;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(10);
  traffic_on = 1'b0;
  wait_idle(20000);
  tb_info("all-hit lines placed in the LLC");

  // Start the intervals with nothing in flight, and count in the model from there
  reg_read(RegProfStatus, value, error);
  expected_intervals = value[15:0];
  model.profile_mark();
  prof_start(ProfRunCycles);
  traffic_skip.delete();
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  busy_intervals = 0;
  busy_lookups = 0;
  best_rate = 0.0;

  // Read every domain's snapshot after each interval end, before the next one
  for (int unsigned interval = 0; interval <= ProfRunIntervals + 1; interval++) begin
    longint unsigned lookups;
    prof_wait(2 * ProfRunCycles, intervals);
    if (prof_quiet_interval(interval + 1)) begin
      foreach (cores[core])
      if (core % domains == 3)
        expect_true(cores[core].idle(), $sformatf(
                    "core %0d of domain 4 idle at the start of its quiet interval %0d", core,
                    interval + 1));
    end
    expected_intervals = (expected_intervals + 1) % 65536;
    expect_true(intervals == expected_intervals, $sformatf(
                "interval %0d: PROF_STATUS counts %0d, expected %0d", interval, intervals,
                expected_intervals));
    lookups = 0;
    for (int unsigned domain = 1; domain <= domains; domain++) begin
      read_snapshot(domain, counts);
      foreach (counts[counter]) total[domain][counter] += counts[counter];
      lookups += counts[RL_LLC_SNAP_ALL_ACCESSES];
      if ((domain == 4 && prof_quiet_interval(interval)) || interval >= ProfRunIntervals) begin
        foreach (counts[counter])
        expect_true(counts[counter] == 0, $sformatf(
                    "interval %0d: SNAP[%0d][%0d] reads %0d in an interval without lookups",
                    interval, domain, counter, counts[counter]));
      end
    end
    reg_read(RegProfStatus, value, error);
    expect_true(value[15:0] == intervals, $sformatf(
                "interval %0d: the next interval ended before its snapshot was read", interval));
    prof_clear();
    rate = real'(lookups) / real'(ProfRunCycles);
    tb_info($sformatf("interval %0d: %0d lookups counted (%0.3f a cycle)%s", interval, lookups,
                      rate, prof_quiet_interval(interval) ? ", domain 4 quiet" : ""));
    if (interval > 0 && interval < ProfMixedFrom && !prof_quiet_interval(interval - 1) &&
        !prof_quiet_interval(interval) && !prof_quiet_interval(interval + 1)) begin
      busy_intervals++;
      busy_lookups += lookups;
      if (rate > best_rate) best_rate = rate;
    end

    // Quiet domain 4 for the interval after next, and wake it after the quiet one
    if (prof_quiet_interval(interval + 2)) begin
      foreach (cores[core]) if (core % domains == 3) traffic_skip[core] = 1'b1;
    end
    if (prof_quiet_interval(interval)) traffic_skip.delete();

    // Reads and clean misses from here on, then drain for the last three intervals
    if (interval + 1 == ProfMixedFrom) traffic_mix = MixMixed;
    if (interval + 2 == ProfRunIntervals) begin
      traffic_on = 1'b0;
      wait_idle(ProfRunCycles / 2);
      tb_info($sformatf("traffic stopped after %0d requests", traffic_issued));
    end
  end

  // Sums over the intervals against the model: accesses exactly, misses within the lookups
  // whose outcome the ports do not show
  for (int unsigned domain = 1; domain <= domains; domain++) begin
    for (int unsigned group = 0; group < 5; group++) begin
      int unsigned counter;
      int unsigned want_access;
      int unsigned want_miss;
      int unsigned maybe;
      string name;
      counter = group == 0 ? 0 : 2 * group;
      name = group == 0 ? "all groups" : $sformatf("group %0d", group - 1);
      want_access = 0;
      want_miss = 0;
      maybe = 0;
      if (model.prof_access.exists(domain)) begin
        want_access = model.prof_access[domain][group];
        want_miss = model.prof_miss[domain][group];
        maybe = model.prof_maybe[domain][group];
      end
      tb_info($sformatf(
              "domain %0d %s over %0d intervals: %0d accesses, %0d misses (model %0d, misses %0d to %0d)",
              domain, name, ProfRunIntervals + 2, total[domain][counter],
              total[domain][counter+1], want_access, want_miss, want_miss + maybe));
      expect_true(total[domain][counter] == want_access, $sformatf(
                  "domain %0d %s: %0d accesses counted over the intervals, model %0d", domain,
                  name, total[domain][counter], want_access));
      expect_true(total[domain][counter+1] >= want_miss &&
                  total[domain][counter+1] <= want_miss + maybe, $sformatf(
                  "domain %0d %s: %0d misses counted over the intervals, model %0d to %0d",
                  domain, name, total[domain][counter+1], want_miss, want_miss + maybe));
    end
    expect_true(total[domain][RL_LLC_SNAP_ALL_ACCESSES] > 0, $sformatf(
                "domain %0d made lookups", domain));
  end
  expect_true(busy_intervals > 0, "an interval ran the all-hit mix of every domain throughout");
  if (busy_intervals > 0) begin
    $display("MEASURE prof_interval_lookups_per_cycle %0.3f -",
             real'(busy_lookups) / real'(busy_intervals * ProfRunCycles));
  end
  tb_info($sformatf("best interval %0.3f lookups a cycle", best_rate));
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  reg_write(RegProfCtrl, 32'h0, error);
  wait_idle(5000);
endtask

// Resize tests: the test's own view of the tables and of the decisions

int unsigned hv_tags[HvMaxDomains];
int unsigned hv_spread[HvMaxDomains];
int unsigned hv_hold[HvMaxDomains];
int unsigned hv_region[2];
bit hv_traffic_on;
int unsigned hv_gap;
rl_tb_rng hv_rng;
int check_owner[2][HvChunks][NumColumns];
int unsigned check_chunk[2][HvMaxDomains][HvLchunks];
int unsigned check_group[2][HvMaxDomains][HvLchunks];
int unsigned check_quiet[HvMaxDomains];
bit check_passive[HvMaxDomains];
int unsigned check_passive_misses[HvMaxDomains];

// Reads and write-backs of one core on its domain's working set
task automatic hv_traffic(int unsigned core);
  rl_tb_core l2;
  line_addr_t addr;
  int unsigned index;
  l2 = cores[core];
  index = core % hv_count;
  while (hv_traffic_on) begin
    if (l2.pick_line(MesiM, addr)) void'(l2.issue(ReqWriteback, addr));
    if (l2.pick_line(MesiE, addr)) begin
      if (hv_rng.chance(30)) void'(l2.store(addr));
      else void'(l2.drop(addr));
    end
    if (l2.pick_line(MesiS, addr)) void'(l2.drop(addr));
    addr = tb_addr(hv_id[index], hv_rng.below(HvLchunks), hv_rng.below(TbCfg.BlockSets),
                   hv_rng.below(hv_tags[index]) + 1);
    void'(l2.issue(hv_rng.chance(20) ? ReqRdUnique : ReqRdShared, addr));
    tick(hv_gap + hv_rng.below(hv_gap));
  end
endtask

// Like hv_traffic, but the core keeps up to hv_hold lines of its domain and
// reads from the first hv_spread logical chunks only. Clean lines leave
// silently, so the filter keeps listing the core until it evicts the entry.
task automatic hv_hold_traffic(int unsigned core);
  rl_tb_core l2;
  line_addr_t addr;
  int unsigned index;
  l2 = cores[core];
  index = core % hv_count;
  while (hv_traffic_on) begin
    // Make room down to the holding size
    while (l2.cache.num() >= hv_hold[index] && hv_traffic_on) begin
      if (l2.pick_line(MesiM, addr) && hv_rng.chance(50)) void'(l2.issue(ReqWriteback, addr));
      else if (l2.pick_line(MesiE, addr)) void'(l2.drop(addr));
      else if (l2.pick_line(MesiS, addr)) void'(l2.drop(addr));
      else if (l2.pick_line(MesiM, addr)) void'(l2.issue(ReqWriteback, addr));
      if (l2.cache.num() >= hv_hold[index]) tick(1 + hv_rng.below(hv_gap));
    end

    // Store to some exclusive lines, then read one more line
    if (l2.pick_line(MesiE, addr) && hv_rng.chance(30)) void'(l2.store(addr));
    addr = tb_addr(hv_id[index], hv_rng.below(hv_spread[index]), hv_rng.below(TbCfg.BlockSets),
                   hv_rng.below(hv_tags[index]) + 1);
    void'(l2.issue(hv_rng.chance(20) ? ReqRdUnique : ReqRdShared, addr));
    tick(hv_gap + hv_rng.below(hv_gap));
  end
endtask

// Read the owners of every chunk in the region and the maps of every managed domain
task automatic hv_read_tables(bit sf);
  logic [31:0] value;
  for (int unsigned chunk = 0; chunk < HvChunks; chunk++) begin
    for (int unsigned column = 0; column < NumColumns; column++) begin
      check_owner[sf][chunk][column] = -1;
    end
  end
  for (int unsigned chunk = 0; chunk < hv_region[sf]; chunk++) begin
    for (int unsigned column = 0; column < NumColumns; column++) begin
      table_read(hv_owner_table(sf), 0, chunk, column, value);
      check_owner[sf][chunk][column] = reg_field(value, RL_LLC_TBL_OWNER_FREE_MASK,
                                                 RL_LLC_TBL_OWNER_FREE_SHIFT) ? -1 : int'(reg_field(
          value, RL_LLC_TBL_OWNER_DOMAIN_MASK, RL_LLC_TBL_OWNER_DOMAIN_SHIFT));
    end
  end
  for (int unsigned index = 0; index < hv_count; index++) begin
    for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++) begin
      table_read(hv_map_table(sf), hv_slot[index], lchunk, 0, value);
      expect_true(reg_field(value, RL_LLC_TBL_MAP_VALID_MASK, RL_LLC_TBL_MAP_VALID_SHIFT) == 1,
                  $sformatf("domain %0d %s map entry %0d valid", hv_id[index], hv_array(sf),
                            lchunk));
      check_chunk[sf][index][lchunk] = reg_field(value, RL_LLC_TBL_MAP_PCHUNK_MASK,
                                                 RL_LLC_TBL_MAP_PCHUNK_SHIFT);
      check_group[sf][index][lchunk] = reg_field(value, RL_LLC_TBL_MAP_GROUP_MASK,
                                                 RL_LLC_TBL_MAP_GROUP_SHIFT);
    end
  end
endtask

// Compare one array's tables with the driver's intent
task automatic hv_check_tables(bit sf, string when);
  int unsigned mismatches;
  hv_read_tables(sf);
  mismatches = 0;
  for (int unsigned chunk = 0; chunk < hv_region[sf]; chunk++)
  for (int unsigned column = 0; column < NumColumns; column++)
  if (check_owner[sf][chunk][column] != hv_owner[sf][chunk][column]) begin
    mismatches++;
    tb_error($sformatf("%s: %s owner of %0d.%0d is %0d, the driver expects %0d", when,
                       hv_array(sf), chunk, column, check_owner[sf][chunk][column],
                       hv_owner[sf][chunk][column]));
  end
  for (int unsigned index = 0; index < hv_count; index++)
  for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++)
  if (check_chunk[sf][index][lchunk] != hv_chunk[sf][index][lchunk] ||
      check_group[sf][index][lchunk] != hv_group[sf][index][lchunk]) begin
    mismatches++;
    tb_error($sformatf("%s: domain %0d %s lchunk %0d maps to %0d group %0d, the driver expects %0d group %0d",
                       when, hv_id[index], hv_array(sf), lchunk, check_chunk[sf][index][lchunk],
                       check_group[sf][index][lchunk], hv_chunk[sf][index][lchunk],
                       hv_group[sf][index][lchunk]));
  end
  checks++;
  tb_info($sformatf("%s: %s tables match the driver's intent (%0d mismatches)", when,
                    hv_array(sf), mismatches));
endtask

function automatic int unsigned check_columns(bit sf, int unsigned index, int unsigned chunk);
  int unsigned count;
  count = 0;
  for (int unsigned column = 0; column < NumColumns; column++)
  if (check_owner[sf][chunk][column] == int'(hv_id[index])) count++;
  return count;
endfunction

function automatic int unsigned check_mapped(bit sf, int unsigned index, int unsigned chunk);
  int unsigned count;
  count = 0;
  for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++)
  if (check_chunk[sf][index][lchunk] == chunk) count++;
  return count;
endfunction

function automatic void check_init();
  for (int unsigned index = 0; index < HvMaxDomains; index++) begin
    check_quiet[index] = 0;
    check_passive[index] = 1'b0;
    check_passive_misses[index] = 0;
  end
endfunction

// Counts of the LLC from the test's own snapshot reads, in the driver's layout
task automatic hv_llc_counts(snap_t snaps[HvMaxDomains], output int unsigned accesses[HvMaxDomains][5],
                             output int unsigned misses[HvMaxDomains][5]);
  for (int unsigned index = 0; index < hv_count; index++) begin
    for (int unsigned counter = 0; counter < RL_LLC_SNAP_COUNTERS; counter++)
    expect_true(snaps[index][counter] == hv_snap[index][counter], $sformatf(
                "domain %0d counter %0d read %0d by the driver and %0d by the test",
                hv_id[index], counter, hv_snap[index][counter], snaps[index][counter]));
    accesses[index][0] = snaps[index][RL_LLC_SNAP_ALL_ACCESSES];
    misses[index][0] = snaps[index][RL_LLC_SNAP_ALL_MISSES];
    for (int unsigned group = 0; group < 4; group++) begin
      accesses[index][group+1] = snaps[index][RL_LLC_SNAP_GROUP_ACCESSES(group)];
      misses[index][group+1] = snaps[index][RL_LLC_SNAP_GROUP_MISSES(group)];
    end
  end
endtask

// Counts of the filter as the driver read them from the cores, with their group sums checked
task automatic hv_sf_counts(output int unsigned accesses[HvMaxDomains][5],
                            output int unsigned misses[HvMaxDomains][5]);
  for (int unsigned index = 0; index < hv_count; index++) begin
    int unsigned access_sum;
    int unsigned miss_sum;
    access_sum = 0;
    miss_sum = 0;
    for (int unsigned slot = 0; slot < 5; slot++) begin
      accesses[index][slot] = hv_accesses[1][index][slot];
      misses[index][slot] = hv_misses[1][index][slot];
      if (slot > 0) begin
        access_sum += accesses[index][slot];
        miss_sum += misses[index][slot];
      end
    end
    expect_true(access_sum == accesses[index][0] && miss_sum == misses[index][0], $sformatf(
                "domain %0d filter groups add up to %0d reads and %0d lost lines of %0d and %0d",
                hv_id[index], access_sum, miss_sum, accesses[index][0], misses[index][0]));
  end
endtask

// Recompute one array's step from the test's own table view and counts
task automatic hv_check_step(bit sf, int unsigned accesses[HvMaxDomains][5],
                             int unsigned misses[HvMaxDomains][5]);
  real k[HvMaxDomains];
  bit sensitive[HvMaxDomains];
  bit passive[HvMaxDomains];
  int unsigned size[HvMaxDomains];
  int unsigned target[HvMaxDomains];
  int delta[HvMaxDomains];
  real root[HvMaxDomains];
  int unsigned total;
  int unsigned space;
  int unsigned rank[$];
  real root_sum;
  int unsigned after;
  int unsigned units;
  int lost;
  int got;

  total = 0;
  for (int unsigned index = 0; index < hv_count; index++) begin
    real xs[$];
    real ys[$];
    real mean_u;
    real mean_y;
    real covariance;
    real variance;

    size[index] = 0;
    for (int unsigned chunk = 0; chunk < hv_chunks(sf); chunk++)
    size[index] += check_columns(sf, index, chunk);
    total += size[index];
    expect_true(size[index] == hv_size[sf][index], $sformatf(
                "domain %0d: %s size %0d blocks, the driver counted %0d", hv_id[index],
                hv_array(sf), size[index], hv_size[sf][index]));

    // Passive mode: leave on a sharp change, otherwise only the total counts
    passive[index] = 1'b0;
    if (!sf && check_passive[index]) begin
      int unsigned now;
      int unsigned earlier;
      now = misses[index][0] < HvFewMisses ? HvFewMisses : misses[index][0];
      earlier = check_passive_misses[index] < HvFewMisses ? HvFewMisses :
          check_passive_misses[index];
      if (now >= HvPassiveJump * earlier || earlier >= HvPassiveJump * now) begin
        tb_info($sformatf("domain %0d: %0d misses after %0d end passive profiling",
                          hv_id[index], misses[index][0], check_passive_misses[index]));
        check_passive[index] = 1'b0;
        check_quiet[index] = 0;
      end else begin
        check_passive_misses[index] = misses[index][0];
        passive[index] = 1'b1;
      end
    end
    if (passive[index]) begin
      k[index] = 0.0;
      sensitive[index] = 1'b0;
      expect_true(hv_passive[index] && !hv_sensitive[sf][index], $sformatf(
                  "domain %0d stays in passive profiling", hv_id[index]));
      continue;
    end

    // Points of the miss curve from the test's own table view
    for (int unsigned group = 0; group < 4; group++) begin
      real blocks;
      int unsigned members;
      blocks = 0.0;
      members = 0;
      for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++) begin
        if (check_group[sf][index][lchunk] != group) continue;
        members++;
        blocks += real'(check_columns(sf, index, check_chunk[sf][index][lchunk])) /
            real'(check_mapped(sf, index, check_chunk[sf][index][lchunk]));
      end
      if (members == 0 || accesses[index][group+1] == 0) continue;
      xs.push_back(blocks * real'(HvLchunks) / real'(members));
      ys.push_back(real'(misses[index][group+1]) * real'(HvLchunks) / real'(members));
    end

    // Least squares in 1/size with centred sums
    mean_u = 0.0;
    mean_y = 0.0;
    foreach (xs[point]) begin
      mean_u += 1.0 / xs[point] / real'(xs.size());
      mean_y += ys[point] / real'(xs.size());
    end
    covariance = 0.0;
    variance = 0.0;
    foreach (xs[point]) begin
      covariance += (1.0 / xs[point] - mean_u) * (ys[point] - mean_y);
      variance += (1.0 / xs[point] - mean_u) * (1.0 / xs[point] - mean_u);
    end
    if (xs.size() >= 2 && variance * real'(xs.size()) > 1.0e-9) k[index] = covariance / variance;
    else if (xs.size() > 0) k[index] = mean_y / mean_u;
    else k[index] = 0.0;
    expect_true(k[index] - hv_k[sf][index] < 1.0e-6 * (1.0 + (k[index] < 0 ? -k[index] : k[index])) &&
                hv_k[sf][index] - k[index] < 1.0e-6 * (1.0 + (k[index] < 0 ? -k[index] : k[index])),
                $sformatf("domain %0d: driver's %s k %0.3f, test's k %0.3f", hv_id[index],
                          hv_array(sf), hv_k[sf][index], k[index]));
    sensitive[index] = misses[index][0] >= hv_few_misses(sf) && k[index] > 0.0 &&
        k[index] >= hv_flat_share(sf) * real'(misses[index][0]) * real'(size[index]);
    expect_true(sensitive[index] == hv_sensitive[sf][index], $sformatf(
                "domain %0d: %s sensitivity %0d, the test finds %0d", hv_id[index], hv_array(sf),
                hv_sensitive[sf][index], sensitive[index]));

    // Three insensitive steps in a row start passive profiling
    if (!sf && hv_passive_mode) begin
      check_quiet[index] = sensitive[index] ? 0 : check_quiet[index] + 1;
      if (check_quiet[index] >= HvPassivePeriods) begin
        check_passive[index] = 1'b1;
        check_passive_misses[index] = misses[index][0];
        passive[index] = 1'b1;
      end
    end
    if (!sf)
      expect_true(hv_passive[index] == passive[index], $sformatf(
                  "domain %0d: driver's passive mode %0d, the test's %0d", hv_id[index],
                  hv_passive[index], passive[index]));
  end

  // Targets: fixed sizes for the insensitive, square-root shares with largest remainders
  space = total;
  root_sum = 0.0;
  for (int unsigned index = 0; index < hv_count; index++) begin
    root[index] = sensitive[index] ? $sqrt(k[index]) : 0.0;
    root_sum += root[index];
    if (!sensitive[index]) space -= passive[index] ? HvPassivePartition : hv_min_partition(sf);
  end
  for (int unsigned index = 0; index < hv_count; index++) begin
    if (sensitive[index]) begin
      target[index] = int'($floor(real'(space) * root[index] / root_sum));
      rank.push_back(index);
    end else begin
      target[index] = passive[index] ? HvPassivePartition : hv_min_partition(sf);
    end
  end
  // Larger remainders first, equal ones to the lower domain
  rank.rsort() with (real'(space) * root[item] / root_sum - $floor(real'(space) * root[item] /
                                                                  root_sum) - real'(item) * 1.0e-9);
  after = 0;
  for (int unsigned index = 0; index < hv_count; index++) after += target[index];
  foreach (rank[position]) if (after < total) begin
    target[rank[position]]++;
    after++;
  end
  for (int unsigned index = 0; index < hv_count; index++) begin
    while (!passive[index] && target[index] < hv_min_partition(sf)) begin
      int unsigned largest;
      largest = 0;
      for (int unsigned other = 1; other < hv_count; other++)
      if (target[other] > target[largest]) largest = other;
      target[largest]--;
      target[index]++;
    end
  end
  for (int unsigned index = 0; index < hv_count; index++) begin
    delta[index] = int'(target[index]) - int'(size[index]);
    if (delta[index] < -int'(hv_max_loss(sf))) delta[index] = -int'(hv_max_loss(sf));
    expect_true(target[index] == hv_target[sf][index] && delta[index] == hv_delta[sf][index],
                $sformatf("domain %0d: driver's %s target %0d delta %0d, the test's %0d and %0d",
                          hv_id[index], hv_array(sf), hv_target[sf][index], hv_delta[sf][index],
                          target[index], delta[index]));
  end

  // Donations come from the least dense chunk and receipts relieve a dense one
  foreach (hv_moves[number]) begin
    if (hv_moves[number].sf != sf) continue;
    expect_true(hv_moves[number].density == hv_moves[number].min_density, $sformatf(
                "%s donation %0d: domain %0d gave chunk %0d of density %0.2f, least %0.2f",
                hv_array(sf), number, hv_moves[number].donor, hv_moves[number].chunk,
                hv_moves[number].density, hv_moves[number].min_density));
    if (hv_moves[number].moved_in)
      expect_true(hv_moves[number].from_density >= 2.0, $sformatf(
                  "%s receipt %0d: domain %0d relieved chunk %0d of density %0.2f (densest %0.2f)",
                  hv_array(sf), number, hv_moves[number].receiver, hv_moves[number].from_chunk,
                  hv_moves[number].from_density, hv_moves[number].max_density));
  end

  // Tables, sizes and limits after the step
  hv_check_tables(sf, $sformatf("step %0d", hv_steps));
  lost = 0;
  got = 0;
  for (int unsigned index = 0; index < hv_count; index++) begin
    int unsigned least;
    after = 0;
    for (int unsigned chunk = 0; chunk < hv_chunks(sf); chunk++)
    after += check_columns(sf, index, chunk);
    expect_true(int'(after) == int'(size[index]) + hv_done_delta[sf][index], $sformatf(
                "domain %0d: %0d %s blocks after the step, expected %0d", hv_id[index], after,
                hv_array(sf), int'(size[index]) + hv_done_delta[sf][index]));
    least = passive[index] ? HvPassivePartition : hv_min_partition(sf);
    expect_true(after >= least || after >= size[index], $sformatf(
                "domain %0d keeps %0d %s blocks of at least %0d", hv_id[index], after,
                hv_array(sf), least));
    expect_true(int'(after) >= int'(size[index]) - int'(hv_max_loss(sf)), $sformatf(
                "domain %0d lost at most %0d %s blocks", hv_id[index], hv_max_loss(sf),
                hv_array(sf)));
    expect_true((hv_done_delta[sf][index] >= 0) == (delta[index] >= 0) ||
                hv_done_delta[sf][index] == 0,
                $sformatf("domain %0d moved %s blocks in the planned direction", hv_id[index],
                          hv_array(sf)));
    if (hv_done_delta[sf][index] < 0) lost -= hv_done_delta[sf][index];
    else got += hv_done_delta[sf][index];
  end
  expect_true(lost == got, $sformatf("%s blocks lost %0d, gained %0d", hv_array(sf), lost, got));
  tb_info($sformatf("step %0d checked: %0d %s blocks moved", hv_steps, got, hv_array(sf)));
endtask

// Each budget is what the step read, less one unit for every committed MIGRATE
task automatic hv_check_budgets();
  for (int unsigned index = 0; index < hv_count; index++) begin
    int unsigned units;
    read_budget(hv_id[index], units);
    expect_true(units == hv_budget[index] - hv_spent[index], $sformatf(
                "domain %0d: budget %0d after %0d MIGRATEs from %0d", hv_id[index], units,
                hv_spent[index], hv_budget[index]));
    expect_true(hv_spent[index] <= hv_budget[index], $sformatf(
                "domain %0d spent %0d of its budget of %0d", hv_id[index], hv_spent[index],
                hv_budget[index]));
  end
endtask

// Read back every line that was written, from both cores of its domain at once;
// the reference model checks each grant's data
task automatic hv_readback();
  line_addr_t lines[HvMaxDomains][$];
  int unsigned errors;
  int unsigned grants;
  int unsigned total;
  longint unsigned start;

  total = 0;
  foreach (model.latest[addr]) begin
    int index;
    index = hv_index(int'(addr[36+:6]));
    if (index < 0 || model.lost.exists(addr)) continue;
    lines[index].push_back(addr);
    total++;
  end
  errors = 0;
  foreach (cores[core]) errors += cores[core].errors_seen;
  grants = model.grants_checked;
  tb_info($sformatf("read-back of %0d written lines", total));
  start = tb_cycle;
  for (int unsigned core = 0; core < 2 * HvMaxDomains; core++) begin
    fork
      automatic int unsigned number = core;
      begin
        int unsigned index;
        line_addr_t addr;
        index = number % HvMaxDomains;
        foreach (lines[index][position]) begin
          if (position % 2 != number / HvMaxDomains) continue;
          while (!cores[number].can_issue(ReqRdShared, lines[index][position])) begin
            if (cores[number].pick_line(MesiE, addr)) void'(cores[number].drop(addr));
            if (cores[number].pick_line(MesiS, addr)) void'(cores[number].drop(addr));
            tick(1);
          end
          void'(cores[number].issue(ReqRdShared, lines[index][position]));
        end
      end
    join_none
  end
  wait fork;
  wait_idle(40000);
  foreach (cores[core]) errors -= cores[core].errors_seen;
  tb_info($sformatf("read-back: %0d grants checked by the model in %0d cycles",
                    model.grants_checked - grants, tb_cycle - start));
  expect_true(errors == 0, "no read-back request answered with ERROR");
  expect_true(model.grants_checked - grants >= total, $sformatf(
              "every written line read back (%0d grants for %0d lines)",
              model.grants_checked - grants, total));
endtask

// Four domains whose working sets change phase while the driver resizes them
task automatic test_hv_resize();
  longint unsigned ready;
  snap_t snaps[HvMaxDomains];
  int unsigned accesses[HvMaxDomains][5];
  int unsigned misses[HvMaxDomains][5];
  cmd_status_e status;
  int unsigned sizes[$];
  int unsigned interval;
  int unsigned intervals;
  int unsigned logged;
  int unsigned windows;
  int unsigned committed;
  int unsigned shortest;
  int donor;
  int chunk;
  int column;
  bit ok;

  watchdog_limit = 3000000;
  reset_dut(16);
  wait_ready(ready);
  apb.back_to_back = 1'b1;
  hv_init();
  hv_rng = new(seed * 131 + 7);
  interval = 20000;
  hv_gap = 12;

  // Five LLC blocks each: densities 1/2, 1, 2 and 4 logical chunks a column
  for (int unsigned index = 0; index < HvMaxDomains; index++) begin
    int unsigned base;
    int unsigned sf_blocks[$];
    int unsigned sf_chunks[$];
    base = 4 * index;
    hv_static_filter(index, sf_blocks, sf_chunks);
    hv_add_domain(index + 1, index, '{base * NumColumns, base * NumColumns + 1,
                                      (base + 1) * NumColumns, (base + 2) * NumColumns,
                                      (base + 3) * NumColumns},
                  '{base, base + 1, base + 2, base + 2, base + 3, base + 3, base + 3, base + 3},
                  sf_blocks, sf_chunks);
    write_budget(index + 1, 24);
  end

  // Domains 3 and 4 also hold a spare block, which goes first by an owner write
  hv_region = '{4 * HvMaxDomains + 2, 2 * HvMaxDomains};
  for (int unsigned index = 2; index < HvMaxDomains; index++) begin
    table_write_ok(TblLlcOwner, 0, 4 * HvMaxDomains + index - 2, 0, owner_value(1'b0, index + 1),
                   "spare LLC block");
    hv_owner[0][4*HvMaxDomains+index-2][0] = index + 1;
  end
  hv_check_tables(0, "setup");
  for (int unsigned core = 0; core < 2 * HvMaxDomains; core++) begin
    cores[core].domain = domain_id_t'(core % HvMaxDomains + 1);
    cores[core].keep_log = 1'b0;
  end

  // Phase A: domains 1 and 2 reuse large working sets, 3 and 4 small ones
  hv_tags = '{8, 8, 1, 1};
  hv_traffic_on = 1'b1;
  for (int unsigned core = 0; core < 2 * HvMaxDomains; core++) begin
    fork
      automatic int unsigned number = core;
      hv_traffic(number);
    join_none
  end
  prof_start(interval);

  for (int unsigned step = 1; step <= 6; step++) begin
    if (step == 4) begin
      hv_tags = '{1, 1, 8, 8};
      tb_info("phase B: domains 3 and 4 now reuse large working sets, 1 and 2 small ones");
    end
    prof_wait(2 * interval, intervals);
    for (int unsigned index = 0; index < hv_count; index++)
    read_snapshot(hv_id[index], snaps[index]);
    prof_clear();
    hv_step();
    expect_true(tb_cycle - irq_rises[$] < interval, "the step ended within its interval");
    hv_llc_counts(snaps, accesses, misses);
    hv_check_step(0, accesses, misses);
    hv_check_budgets();
    sizes.delete();
    for (int unsigned index = 0; index < hv_count; index++) sizes.push_back(hv_blocks(0, index));
    tb_info($sformatf("step %0d sizes %p, %0d commands and %0d owner writes so far", step, sizes,
                      hv_commands, hv_owner_writes));
    if (step == 3) begin
      expect_true(sizes[2] == HvMinPartition && sizes[3] == HvMinPartition,
                  "phase A shrinks domains 3 and 4 to the minimum");
      expect_true(sizes[0] > 5 && sizes[1] > 5, "phase A grows domains 1 and 2");
    end
  end
  expect_true(sizes[0] < sizes[2] && sizes[1] < sizes[3],
              "phase B moves blocks back to domains 3 and 4");

  // Force a donation that needs a MIGRATE from a domain whose budget is zero
  donor = -1;
  for (int index = hv_count - 1; index >= 0; index--)
  if (hv_donor_cost(0, index) > 0 && hv_blocks(0, index) > 1) donor = index;
  expect_true(donor >= 0, "a domain can donate by MIGRATE");
  err_clear(ErrRegister);
  write_budget(hv_id[donor], 0);
  hv_budget[donor] = 0;
  hv_spent[donor] = 0;
  hv_ignore_budget = 1'b1;
  sizes.delete();
  for (int unsigned index = 0; index < hv_count; index++) sizes.push_back(hv_blocks(0, index));
  hv_moves.delete();
  hv_donate(0, donor, (donor + 1) % hv_count, chunk, column, ok);
  hv_ignore_budget = 1'b0;
  expect_true(!ok && hv_rejects == 1, $sformatf("donation by domain %0d with budget 0 rejected",
                                                hv_id[donor]));

  // Leave the set and way of a budget rejection to cmd_log_fields
  check_cmd_log(hv_id[donor], chunk, column, 1, 1'b1, 1'b0);
  hv_check_tables(0, "after the rejected donation");
  for (int unsigned index = 0; index < hv_count; index++)
  expect_true(hv_blocks(0, index) == sizes[index], $sformatf("domain %0d still holds %0d blocks",
                                                          hv_id[index], sizes[index]));

  // Every committed MIGRATE held its blocks for exactly one window
  windows = 0;
  shortest = SpecLlcWindow;
  foreach (mesh.llc_windows[index]) begin
    windows++;
    if (mesh.llc_windows[index] < shortest) shortest = mesh.llc_windows[index];
    if (mesh.llc_windows[index] != SpecLlcWindow)
      tb_error($sformatf("window %0d held its blocks %0d cycles, expected %0d", index,
                         mesh.llc_windows[index], SpecLlcWindow));
  end
  committed = 0;
  for (int unsigned index = 0; index < hv_count; index++) committed += hv_committed[0][index];
  tb_info($sformatf("%0d LLC windows for %0d committed MIGRATEs", windows, committed));
  expect_true(windows == committed, "one LLC window for each committed MIGRATE");
  $display("MEASURE hv_resize_window_shortest %0d %0d", shortest, SpecLlcWindow);

  // Drain and read every line back
  hv_traffic_on = 1'b0;
  reg_write(RegProfCtrl, 32'h0, ok);
  tick(200);
  wait_idle(40000);
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  empty_caches();
  tb_info($sformatf("driver: %0d steps, %0d commands, %0d owner writes, %0d spare blocks",
                    hv_steps, hv_commands, hv_owner_writes, hv_spares));
  tb_info($sformatf("APB: %0d accesses, %0d started back to back, longest wait %0d cycles",
                    apb.accesses, apb.chained, apb.max_wait));
  expect_true(apb.chained > 0, "register accesses ran back to back");
  hv_readback();
  wait_idle(5000);
endtask

// Filter layout of a domain whose filter partition stays as it is: every column
// of two chunks, four logical chunks on each
function automatic void hv_static_filter(int unsigned index, output int unsigned blocks[$],
                                         output int unsigned chunks[$]);
  blocks.delete();
  chunks.delete();
  for (int unsigned chunk = 2 * index; chunk < 2 * index + 2; chunk++)
  for (int unsigned column = 0; column < NumColumns; column++)
  blocks.push_back(chunk * NumColumns + column);
  for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++)
  chunks.push_back(2 * index + lchunk / (HvLchunks / 2));
endfunction

// Five blocks a domain from chunk 4 * index on, with 1/2, 1, 2 and 4 logical chunks a column
function automatic void hv_graded_layout(int unsigned index, output int unsigned blocks[$],
                                         output int unsigned chunks[$]);
  int unsigned base;
  base = 4 * index;
  blocks = '{base * NumColumns, base * NumColumns + 1, (base + 1) * NumColumns,
             (base + 2) * NumColumns, (base + 3) * NumColumns};
  chunks = '{base, base + 1, base + 2, base + 2, base + 3, base + 3, base + 3, base + 3};
endfunction

// Start the held-lines traffic of every core, two cores a domain
task automatic hv_start_hold_traffic();
  for (int unsigned core = 0; core < 2 * HvMaxDomains; core++) begin
    cores[core].domain = domain_id_t'(core % HvMaxDomains + 1);
    cores[core].keep_log = 1'b0;
  end
  hv_traffic_on = 1'b1;
  for (int unsigned core = 0; core < 2 * HvMaxDomains; core++) begin
    fork
      automatic int unsigned number = core;
      hv_hold_traffic(number);
    join_none
  end
endtask

// Take every line that a core holds with RD_UNIQUE (or UPGRADE) from the other
// core of its domain, then check that the first core lost its copy. A holder
// that the filter dropped without a BACK_INV keeps its copy, and the model
// also reports the grant.
task automatic hv_check_holders();
  int unsigned taken;
  int unsigned kept;
  int unsigned grants;

  taken = 0;
  kept = 0;
  grants = model.grants_checked;
  for (int unsigned core = 0; core < 2 * HvMaxDomains; core++) begin
    rl_tb_core other;
    line_addr_t lines[$];
    other = cores[(core + HvMaxDomains) % (2 * HvMaxDomains)];
    other.capacity = 4096;
    foreach (cores[core].cache[line]) lines.push_back(line);
    foreach (lines[position]) begin
      req_op_e op;
      if (other.state_of(lines[position]) == MesiE || other.state_of(lines[position]) == MesiM)
        continue;
      op = other.state_of(lines[position]) == MesiS ? ReqUpgrade : ReqRdUnique;
      while (!other.can_issue(op, lines[position])) tick(1);
      void'(other.issue(op, lines[position]));
      taken++;
    end
    wait_idle(40000);
    foreach (lines[position]) if (cores[core].holds(lines[position]) != MesiI) kept++;
  end
  tb_info($sformatf("holder sweep: %0d lines taken, %0d grants checked, %0d copies left behind",
                    taken, model.grants_checked - grants, kept));
  expect_true(kept == 0, $sformatf("every holder gave up its line (%0d kept)", kept));
  expect_true(model.grants_checked - grants >= taken, "every taken line granted and checked");
endtask

// Every committed MIGRATE of one array held its blocks for exactly one window
task automatic hv_check_windows(bit sf);
  int unsigned lengths[$];
  int unsigned committed;
  int unsigned expected;
  lengths = sf ? mesh.sf_windows : mesh.llc_windows;
  expected = sf ? SpecSfWindow : SpecLlcWindow;
  foreach (lengths[index])
  if (lengths[index] != expected)
    tb_error($sformatf("%s window %0d held its blocks %0d cycles, expected %0d", hv_array(sf),
                       index, lengths[index], expected));
  committed = 0;
  for (int unsigned index = 0; index < hv_count; index++) committed += hv_committed[sf][index];
  tb_info($sformatf("%0d %s windows for %0d committed MIGRATEs", lengths.size(), hv_array(sf),
                    committed));
  expect_true(lengths.size() == committed, $sformatf("one %s window for each committed MIGRATE",
                                                     hv_array(sf)));
endtask

// Stop the traffic, let it drain and read every written line back
task automatic hv_finish(bit holders);
  bit error;
  hv_traffic_on = 1'b0;
  reg_write(RegProfCtrl, 32'h0, error);
  tick(200);
  wait_idle(40000);
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  tb_info($sformatf("driver: %0d steps, %0d commands, %0d owner writes, %0d spare blocks",
                    hv_steps, hv_commands, hv_owner_writes, hv_spares));
  if (holders) hv_check_holders();
  empty_caches();
  hv_readback();
  wait_idle(5000);
endtask

// Four domains whose cores hold many or few lines, swapping after the third of six
// intervals, while the driver resizes both arrays
task automatic test_hv_resize_filter();
  longint unsigned ready;
  snap_t snaps[HvMaxDomains];
  int unsigned accesses[HvMaxDomains][5];
  int unsigned misses[HvMaxDomains][5];
  int unsigned sizes[$];
  int unsigned first[$];
  int unsigned middle[$];
  int unsigned interval;
  int unsigned intervals;
  int unsigned moved;
  int donor;
  int chunk;
  int column;
  bit ok;

  watchdog_limit = 4000000;
  reset_dut(16);
  wait_ready(ready);
  apb.back_to_back = 1'b1;
  hv_init();
  check_init();
  hv_managed = '{1'b1, 1'b1};
  hv_rng = new(seed * 137 + 11);
  interval = 40000;
  hv_gap = 12;

  // Set up the same graded layout in both arrays
  for (int unsigned index = 0; index < HvMaxDomains; index++) begin
    int unsigned blocks[$];
    int unsigned chunks[$];
    hv_graded_layout(index, blocks, chunks);
    hv_add_domain(index + 1, index, blocks, chunks, blocks, chunks);
    write_budget(index + 1, 48);
  end
  hv_region = '{4 * HvMaxDomains, 4 * HvMaxDomains};
  hv_check_tables(0, "setup");
  hv_check_tables(1, "setup");
  for (int unsigned index = 0; index < hv_count; index++) first.push_back(hv_blocks(1, index));

  // Phase A: domains 1 and 2 hold many lines of large working sets, 3 and 4 few
  hv_tags = '{8, 8, 1, 1};
  hv_spread = '{HvLchunks, HvLchunks, HvLchunks, HvLchunks};
  hv_hold = '{48, 48, 4, 4};
  hv_start_hold_traffic();

  // Warm up for one interval, so that cold misses do not drive the first step
  prof_start(interval);
  prof_wait(2 * interval, intervals);
  prof_clear();
  hv_mark_counts();
  tb_info("warm-up interval over, the driver starts");

  moved = 0;
  for (int unsigned step = 1; step <= 6; step++) begin
    if (step == 4) begin
      hv_tags = '{1, 1, 8, 8};
      hv_hold = '{4, 4, 48, 48};
      tb_info("phase B: cores of domains 3 and 4 now hold many lines, 1 and 2 few");
    end
    prof_wait(2 * interval, intervals);
    for (int unsigned index = 0; index < hv_count; index++)
    read_snapshot(hv_id[index], snaps[index]);
    prof_clear();
    hv_step();
    expect_true(tb_cycle - irq_rises[$] < interval, "the step ended within its interval");

    // Check both arrays' decisions and the shared budgets
    hv_llc_counts(snaps, accesses, misses);
    hv_check_step(0, accesses, misses);
    hv_sf_counts(accesses, misses);
    hv_check_step(1, accesses, misses);
    hv_check_budgets();
    sizes.delete();
    for (int unsigned index = 0; index < hv_count; index++) begin
      sizes.push_back(hv_blocks(1, index));
      if (hv_done_delta[1][index] > 0) moved += hv_done_delta[1][index];
    end
    tb_info($sformatf("step %0d filter sizes %p, %0d commands so far", step, sizes,
                      hv_commands));
    if (step == 3) begin
      middle = sizes;
      expect_true(sizes[2] < first[2] && sizes[3] < first[3],
                  "phase A shrinks the filters of domains 3 and 4");
      expect_true(sizes[0] + sizes[1] > first[0] + first[1],
                  "phase A grows the filters of domains 1 and 2 together");
    end
  end
  expect_true(sizes[2] > middle[2] && sizes[3] > middle[3] &&
              sizes[0] + sizes[1] < middle[0] + middle[1],
              "phase B moves filter blocks back to domains 3 and 4");
  $display("MEASURE hv_resize_filter_blocks_moved %0d", moved);

  // Force a filter donation that needs a MIGRATE from a domain whose budget is zero
  donor = -1;
  for (int index = hv_count - 1; index >= 0; index--)
  if (hv_donor_cost(1, index) > 0 && hv_blocks(1, index) > 1) donor = index;
  expect_true(donor >= 0, "a domain can donate a filter block by MIGRATE");
  if (donor >= 0) begin
    err_clear(ErrRegister);
    write_budget(hv_id[donor], 0);
    hv_budget[donor] = 0;
    hv_spent[donor] = 0;
    hv_ignore_budget = 1'b1;
    sizes.delete();
    for (int unsigned index = 0; index < hv_count; index++) sizes.push_back(hv_blocks(1, index));
    hv_moves.delete();
    hv_rejects = 0;
    hv_donate(1, donor, (donor + 1) % hv_count, chunk, column, ok);
    hv_ignore_budget = 1'b0;
    expect_true(!ok && hv_rejects == 1, $sformatf(
                "filter donation by domain %0d with budget 0 rejected", hv_id[donor]));
    check_cmd_log(hv_id[donor], chunk, column, 1);
    hv_check_tables(1, "after the rejected filter donation");
    for (int unsigned index = 0; index < hv_count; index++)
    expect_true(hv_blocks(1, index) == sizes[index], $sformatf(
                "domain %0d still holds %0d filter blocks", hv_id[index], sizes[index]));
  end

  hv_check_windows(0);
  hv_check_windows(1);
  hv_finish(1'b1);
endtask

// Two domains that stay insensitive enter passive profiling and shrink to
// HvPassivePartition; one of them leaves the mode when its misses jump
task automatic test_hv_passive();
  longint unsigned ready;
  snap_t snaps[HvMaxDomains];
  int unsigned accesses[HvMaxDomains][5];
  int unsigned misses[HvMaxDomains][5];
  int unsigned sizes[$];
  int unsigned grown;
  int unsigned interval;
  int unsigned intervals;

  watchdog_limit = 4000000;
  grown = 0;
  reset_dut(16);
  wait_ready(ready);
  apb.back_to_back = 1'b1;
  hv_init();
  check_init();
  hv_passive_mode = 1'b1;
  hv_rng = new(seed * 149 + 5);
  interval = 20000;
  hv_gap = 12;

  // Graded LLC layouts, static filters
  for (int unsigned index = 0; index < HvMaxDomains; index++) begin
    int unsigned blocks[$];
    int unsigned chunks[$];
    int unsigned sf_blocks[$];
    int unsigned sf_chunks[$];
    hv_graded_layout(index, blocks, chunks);
    hv_static_filter(index, sf_blocks, sf_chunks);
    hv_add_domain(index + 1, index, blocks, chunks, sf_blocks, sf_chunks);
    write_budget(index + 1, 48);
  end
  hv_region = '{4 * HvMaxDomains, 2 * HvMaxDomains};
  hv_check_tables(0, "setup");

  // Domains 3 and 4 read 64 lines, which fit in one block
  hv_tags = '{8, 8, 1, 1};
  hv_spread = '{HvLchunks, HvLchunks, 4, 4};
  hv_hold = '{48, 48, 8, 8};
  hv_start_hold_traffic();
  prof_start(interval);
  prof_wait(2 * interval, intervals);
  prof_clear();
  tb_info("warm-up interval over, the driver starts");

  for (int unsigned step = 1; step <= 8; step++) begin
    if (step == 6) begin
      hv_tags[3] = 8;
      hv_spread[3] = HvLchunks;
      hv_hold[3] = 48;
      tb_info("domain 4 now reads a large working set");
    end
    prof_wait(2 * interval, intervals);
    for (int unsigned index = 0; index < hv_count; index++)
    read_snapshot(hv_id[index], snaps[index]);
    prof_clear();
    hv_step();
    expect_true(tb_cycle - irq_rises[$] < interval, "the step ended within its interval");
    hv_llc_counts(snaps, accesses, misses);
    hv_check_step(0, accesses, misses);
    hv_check_budgets();
    sizes.delete();
    for (int unsigned index = 0; index < hv_count; index++) sizes.push_back(hv_blocks(0, index));
    tb_info($sformatf("step %0d sizes %p, passive %p", step, sizes, hv_passive));

    // Entry after three insensitive steps, and exit on the jump
    if (step < HvPassivePeriods)
      expect_true(!hv_passive[2] && !hv_passive[3], $sformatf(
                  "step %0d: no domain is passive before %0d insensitive steps", step,
                  HvPassivePeriods));
    if (step >= HvPassivePeriods && step < 6)
      expect_true(hv_passive[2] && hv_passive[3], $sformatf(
                  "step %0d: domains 3 and 4 are passive", step));
    if (step >= HvPassivePeriods + 1 && step < 6)
      expect_true(sizes[2] == HvPassivePartition && sizes[3] == HvPassivePartition, $sformatf(
                  "step %0d: passive domains 3 and 4 hold %0d block", step, HvPassivePartition));
    if (step == 6) begin
      grown = sizes[3];
      expect_true(hv_passive[2] && !hv_passive[3], "step 6: domain 4 leaves passive profiling");
      expect_true(hv_sensitive[0][3] && hv_done_delta[0][3] > 0,
                  "step 6: domain 4 is sensitive again and grows");
    end
    if (step > 6)
      expect_true(hv_passive[2] && sizes[2] == HvPassivePartition,
                  $sformatf("step %0d: domain 3 stays passive at %0d block", step,
                            HvPassivePartition));
  end
  // The driver can shrink domain 4 again after it grows, as its later curves decide
  expect_true(grown > HvMinPartition, $sformatf("domain 4 grew to %0d blocks at step 6", grown));

  hv_check_windows(0);
  hv_finish(1'b0);
endtask

function automatic void resv_clear();
  resv_sent.delete();
  resv_issued.delete();
  resv_inflight.delete();
  resv_peak.delete();
  resv_wait_max.delete();
  resv_wait_sum.delete();
  resv_wait_count.delete();
endfunction

function automatic void resv_report(string what, int unsigned domain);
  if (!resv_wait_count.exists(domain)) begin
    tb_info($sformatf("%s: domain %0d issued nothing", what, domain));
    return;
  end
  tb_info($sformatf(
          "%s: domain %0d peak %0d trackers seen, queue wait mean %0d max %0d cycles over %0d requests",
          what,
          domain,
          resv_peak[domain],
          resv_wait_sum[domain] / resv_wait_count[domain],
          resv_wait_max[domain],
          resv_wait_count[domain]
          ));
endfunction

int unsigned resv_fresh;
bit resv_flood_on;

// Read misses of fresh lines of the core's domain from every flooding core, dropped once granted
task automatic resv_flood(int unsigned core);
  line_addr_t addr;
  while (resv_flood_on) begin
    if (cores[core].pick_line(MesiE, addr)) void'(cores[core].drop(addr));
    if (cores[core].pick_line(MesiS, addr)) void'(cores[core].drop(addr));
    addr = tb_addr(int'(cores[core].domain), resv_fresh % 4, (resv_fresh / 4) % TbCfg.BlockSets,
                   200 + resv_fresh / 64);
    if (cores[core].issue(ReqRdShared, addr) >= 0) resv_fresh++;
    tick(1);
  end
endtask

// Domain 1 sends a burst of read misses from its two cores and waits for them.
// A burst no larger than the reservation never needs the shared pool.
task automatic resv_burst(int unsigned round, int unsigned count);
  int uids[$];
  core_done_t done;
  for (int unsigned number = 0; number < count; number++) begin
    int uid;
    request(number % 2, ReqRdShared, tb_addr(1, number % 4, number / 4, 10 + round), uid);
    uids.push_back(uid);
  end
  foreach (uids[index]) begin
    longint unsigned start;
    start = tb_cycle;
    while (!cores[index % 2].done_log.exists(uids[index])) begin
      tick(1);
      if (tb_cycle - start > 20000) fail_now("domain 1 burst not completed within 20000 cycles");
    end
    done = cores[index % 2].done_log[uids[index]];
    expect_true(!done.error && done.with_data, "domain 1 read completes with data");
    void'(cores[index % 2].drop(done.addr));
  end
endtask

// Trackers that the flooding domains hold together, at most, while resv_pool_on is set
bit resv_pool_on;
int unsigned resv_pool_peak;

task automatic resv_pool_watch(int unsigned first, int unsigned last);
  resv_pool_peak = 0;
  while (resv_pool_on) begin
    int unsigned held;
    tick(1);
    held = 0;
    for (int unsigned domain = first; domain <= last; domain++)
      if (resv_inflight.exists(domain)) held += resv_inflight[domain];
    if (held > resv_pool_peak) resv_pool_peak = held;
  end
endtask

// A reservation keeps trackers for its domain while two others flood the pool. One domain issues
// at most one pass every other cycle, so its read misses alone cannot hold the pool, and the
// flood comes from domains 2 and 3 on alternate cores.
task automatic test_tracker_reservation();
  longint unsigned ready;
  logic [31:0] value;
  bit error;
  int unsigned reserve;
  int unsigned idle_wait;
  int unsigned open_wait;
  int unsigned open_peak;
  int unsigned held_wait;
  int unsigned held_peak;
  int unsigned logged;
  int unsigned trackers;

  watchdog_limit = 800000;
  reset_dut(16);
  wait_ready(ready);
  reserve = 8;
  trackers = TbCfg.NumTrackers;

  // Reservation registers: the sum may not pass the tracker count
  err_clear(ErrRegister);
  reg_read(reg_reserve(1), value, error);
  expect_true(!error && value == 0, $sformatf("RESERVE[1] resets to %0d", value));
  reg_write(reg_reserve(3), trackers - 8, error);
  expect_true(!error, "RESERVE[3] of 40 taken");
  reg_write(reg_reserve(4), 8, error);
  expect_true(!error, "RESERVE[4] of 8 taken, sum 48");
  reg_write(reg_reserve(5), 1, error);
  expect_true(error, "RESERVE[5] of 1 refused, sum would be 49");
  reg_read(reg_reserve(5), value, error);
  expect_true(value == 0, $sformatf("refused RESERVE[5] reads %0d", value));
  reg_write(reg_reserve(4), 9, error);
  expect_true(error, "RESERVE[4] raised to 9 refused");
  reg_read(reg_reserve(4), value, error);
  expect_true(value == 8, $sformatf("refused RESERVE[4] keeps %0d", value));
  reg_write(reg_reserve(3), 30, error);
  expect_true(!error, "RESERVE[3] lowered to 30");
  reg_write(reg_reserve(4), 18, error);
  expect_true(!error, "RESERVE[4] raised to 18 after the other was lowered");
  reg_write(reg_reserve(3), 0, error);
  reg_write(reg_reserve(4), 0, error);
  reg_write(reg_reserve(6), 32'hc1, error);
  expect_true(!error, "RESERVE[6] written with bits above the field");
  reg_read(reg_reserve(6), value, error);
  expect_true(value == 1, $sformatf("RESERVE keeps 6 bits (reads %0d)", value));
  reg_read(reg_reserve(NumDomains), value, error);
  expect_true(error, "RESERVE past the build's domains refused");
  err_count(ErrRegister, logged);
  expect_true(logged == 3, $sformatf("%0d ErrRegister events for 3 refusals", logged));
  check_error_log(ErrRegister, 0, line_addr_t'(RL_LLC_RESERVE_OFFSET(5)), 3);
  reg_write(reg_reserve(6), 0, error);

  // Domain 1 on two cores, domains 2 and 3 flood from all the others
  setup_domain(1, 0, 0, 4, 0, std_lchunks);
  setup_domain(2, 1, 4, 4, 0, std_lchunks);
  setup_domain(3, 2, 8, 4, 0, std_lchunks);
  foreach (cores[core]) begin
    cores[core].domain = domain_id_t'(core < 2 ? 1 : 2 + core % 2);
    if (core >= 2) begin
      cores[core].max_txns = 16;
      cores[core].keep_log = 1'b0;
    end
  end

  // Queue wait of domain 1 alone
  resv_clear();
  resv_watch = 1'b1;
  resv_burst(0, reserve);
  resv_report("domain 1 alone", 1);
  idle_wait = resv_wait_max[1];

  // Flood without a reservation
  resv_flood_on = 1'b1;
  for (int unsigned core = 2; core < NumCores; core++) begin
    fork
      automatic int unsigned number = core;
      resv_flood(number);
    join_none
  end
  tick(3000);
  resv_clear();
  resv_pool_on = 1'b1;
  fork
    resv_pool_watch(2, 3);
  join_none
  tick(1);
  resv_burst(1, reserve);
  tick(500);
  resv_pool_on = 1'b0;
  tick(2);
  resv_report("no reservation", 1);
  resv_report("no reservation", 2);
  resv_report("no reservation", 3);
  open_wait = resv_wait_max[1];
  open_peak = resv_pool_peak;

  // Flood with a reservation of 8 for domain 1
  reg_write(reg_reserve(1), reserve, error);
  expect_true(!error, "RESERVE[1] of 8 taken");
  tick(3000);
  resv_clear();
  resv_pool_on = 1'b1;
  fork
    resv_pool_watch(2, 3);
  join_none
  tick(1);
  resv_burst(2, reserve);
  tick(500);
  resv_pool_on = 1'b0;
  tick(2);
  resv_report("reservation of 8", 1);
  resv_report("reservation of 8", 2);
  resv_report("reservation of 8", 3);
  held_wait = resv_wait_max[1];
  held_peak = resv_pool_peak;
  resv_flood_on = 1'b0;
  wait_idle(40000);
  resv_watch = 1'b0;

  tb_info($sformatf("the flood of domains 2 and 3 held at most %0d trackers without the reservation and %0d with it",
                    open_peak, held_peak));
  $display("MEASURE reserved_queue_wait_max %0d %0d", held_wait, open_wait);
  $display("MEASURE flood_peak_open %0d %0d", open_peak, trackers - reserve + 1);
  expect_true(open_peak > trackers - reserve, $sformatf(
              "the flood alone took %0d trackers, more than %0d", open_peak, trackers - reserve));
  expect_true(held_peak <= trackers - reserve, $sformatf(
              "with the reservation the flood held at most %0d trackers (%0d seen)",
              trackers - reserve, held_peak));
  expect_true(held_wait < open_wait, $sformatf(
              "the reservation cut domain 1's longest queue wait from %0d to %0d cycles",
              open_wait, held_wait));
  expect_true(held_wait <= idle_wait + 64, $sformatf(
              "with the reservation domain 1 waits at most %0d cycles, %0d alone", held_wait,
              idle_wait));
  foreach (cores[core]) cores[core].keep_log = 1'b1;
endtask

task automatic run_hypervisor_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "budget_reject": test_budget_reject();
    "cmd_log_fields": test_cmd_log_fields();
    "owner_write_rules": test_owner_write_rules();
    "map_save_restore": test_map_save_restore();
    "prof_counts": test_prof_counts();
    "prof_interval": test_prof_interval();
    "hv_resize": test_hv_resize();
    "hv_resize_filter": test_hv_resize_filter();
    "hv_passive": test_hv_passive();
    "tracker_reservation": test_tracker_reservation();
    default: found = 1'b0;
  endcase
endtask
