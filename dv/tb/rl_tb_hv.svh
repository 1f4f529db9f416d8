// Hypervisor driver: register accesses and static partitions

int unsigned apb_last_waits;

task automatic apb_access(bit write, logic [ApbAddrWidth-1:0] addr, logic [31:0] data,
                          output logic [31:0] rdata, output bit error);
  int unsigned ticket;
  apb_result_t result;
  apb.push(write, addr, data);
  ticket = apb.next_ticket;
  while (!apb.finished(ticket)) begin
    tick(1);
    if (apb.hung())
      fail_now($sformatf("APB %s 0x%0h never completed", write ? "write" : "read", addr));
  end
  result = apb.take(ticket);
  rdata  = result.rdata;
  error  = result.slverr;
  apb_last_waits = result.waits;
endtask

// Queue several writes at once, so that a back-to-back requester starts each
// access in the cycle after the previous one ends
task automatic reg_write_burst(logic [ApbAddrWidth-1:0] addrs[$], logic [31:0] datas[$],
                               output bit error);
  int unsigned first;
  apb_result_t result;
  first = apb.next_ticket + 1;
  foreach (addrs[index]) apb.push(1'b1, addrs[index], datas[index]);
  error = 1'b0;
  foreach (addrs[index]) begin
    while (!apb.finished(first + index)) begin
      tick(1);
      if (apb.hung()) fail_now($sformatf("APB write 0x%0h never completed", addrs[index]));
    end
    result = apb.take(first + index);
    error |= result.slverr;
    apb_last_waits = result.waits;
  end
endtask

task automatic reg_write(logic [ApbAddrWidth-1:0] addr, logic [31:0] data, output bit error);
  logic [31:0] unused;
  apb_access(1'b1, addr, data, unused, error);
endtask

task automatic reg_read(logic [ApbAddrWidth-1:0] addr, output logic [31:0] data, output bit error);
  apb_access(1'b0, addr, '0, data, error);
endtask

task automatic table_write(tbl_sel_e sel, int unsigned slot, int unsigned index,
                           int unsigned column, logic [31:0] data, output bit error);
  bit first_error;
  reg_write(RegTblIndex, tbl_index_value(sel, slot, index, column), first_error);
  reg_write(RegTblData, data, error);
  error |= first_error;
endtask

task automatic table_read(tbl_sel_e sel, int unsigned slot, int unsigned index, int unsigned column,
                          output logic [31:0] data);
  bit error;
  reg_write(RegTblIndex, tbl_index_value(sel, slot, index, column), error);
  expect_true(!error, "table read accepted");
  reg_read(RegTblData, data, error);
endtask

// Write a table entry that the test expects to be accepted
task automatic table_write_ok(tbl_sel_e sel, int unsigned slot, int unsigned index,
                              int unsigned column, logic [31:0] data, string what);
  bit error;
  table_write(sel, slot, index, column, data, error);
  expect_true(!error, $sformatf("register write accepted: %s", what));
endtask

// Give a domain one column of a few chunks in both arrays, map the listed
// logical chunks onto them and make the domain resident in its slot
task automatic setup_domain(int unsigned domain, int unsigned slot, int unsigned first_chunk,
                            int unsigned chunk_count, int unsigned column, int unsigned lchunks[$]);
  tb_info($sformatf(
          "partition: domain %0d in slot %0d owns column %0d of chunks %0d..%0d",
          domain,
          slot,
          column,
          first_chunk,
          first_chunk + chunk_count - 1
          ));
  for (int unsigned chunk = first_chunk; chunk < first_chunk + chunk_count; chunk++) begin
    table_write_ok(TblLlcOwner, 0, chunk, column, owner_value(1'b0, domain), "LLC owner");
    table_write_ok(TblSfOwner, 0, chunk, column, owner_value(1'b0, domain), "filter owner");
  end
  foreach (lchunks[index]) begin
    int unsigned pchunk;
    pchunk = first_chunk + lchunks[index] % chunk_count;
    table_write_ok(TblLlcMap, slot, lchunks[index], 0, map_value(pchunk, 0, 1'b1, domain),
                   "LLC map entry");
    table_write_ok(TblSfMap, slot, lchunks[index], 0, map_value(pchunk, 0, 1'b1, domain),
                   "filter map entry");
  end
  table_write_ok(TblCam, slot, 0, 0, cam_value(1'b1, domain), "CAM entry");
endtask

// Profiling: interval interrupts and snapshots

typedef int unsigned snap_t[RL_LLC_SNAP_COUNTERS];

task automatic read_snapshot(int unsigned domain, output snap_t counts);
  logic [31:0] value;
  bit error;
  for (int unsigned counter = 0; counter < RL_LLC_SNAP_COUNTERS; counter++) begin
    reg_read(reg_snap(domain, counter), value, error);
    expect_true(!error, $sformatf("SNAP[%0d][%0d] read", domain, counter));
    counts[counter] = value;
  end
endtask

task automatic prof_start(int unsigned cycles);
  bit error;
  reg_write(RegProfInterval, cycles, error);
  expect_true(!error, $sformatf("PROF_INTERVAL set to %0d", cycles));
  reg_write(RegIrqStatus, RL_LLC_IRQ_PROF_INTERVAL_MASK, error);
  reg_write(RegIrqEnable, RL_LLC_IRQ_PROF_INTERVAL_MASK, error);
  reg_write(RegProfCtrl, RL_LLC_PROF_CTRL_ENABLE_MASK, error);
  expect_true(!error, "profiling enabled");
endtask

// Wait for the interval interrupt, clear it and return the interval count
task automatic prof_wait(longint unsigned limit, output int unsigned intervals);
  logic [31:0] value;
  longint unsigned start;
  bit error;
  start = tb_cycle;
  while (!irq_o) begin
    tick(1);
    if (tb_cycle - start > limit) fail_now($sformatf("no interval interrupt within %0d cycles",
                                                     limit));
  end
  reg_read(RegIrqStatus, value, error);
  expect_true(reg_field(value, RL_LLC_IRQ_PROF_INTERVAL_MASK, RL_LLC_IRQ_PROF_INTERVAL_SHIFT) == 1,
              $sformatf("IRQ_STATUS 0x%0h has PROF_INTERVAL", value));
  reg_read(RegProfStatus, value, error);
  intervals = reg_field(value, RL_LLC_PROF_STATUS_INTERVALS_MASK,
                        RL_LLC_PROF_STATUS_INTERVALS_SHIFT);
endtask

task automatic prof_clear();
  bit error;
  reg_write(RegIrqStatus, RL_LLC_IRQ_PROF_INTERVAL_MASK, error);
endtask

// Resize driver
//
// The driver manages up to HvMaxDomains resident domains. It resizes their LLC
// partitions and, when hv_managed[1] is set, their filter partitions too, each
// array with its own constants. Each domain spreads its working set over
// HvLchunks logical chunks. The profile group of a map entry is the class of
// that logical chunk's share of ways, so the group counts sample the miss curve
// at four sizes. The block counts LLC lookups only, so the filter's counts come
// from the cores' own event counters: reads, and as misses the lines that a
// BACK_INV took while the core held them.

localparam int unsigned HvMaxDomains = 4;
localparam int unsigned HvLchunks = 8;
localparam int unsigned HvChunks = LlcChunks > SfChunks ? LlcChunks : SfChunks;

// LLC constants
localparam int unsigned HvMinPartition = 2;
localparam int unsigned HvMaxLoss = 2;
localparam int unsigned HvFewMisses = 64;
localparam real HvFlatShare = 0.1;

// Filter constants
localparam int unsigned HvSfMinPartition = 2;
localparam int unsigned HvSfMaxLoss = 1;
localparam int unsigned HvSfFewMisses = 32;
localparam real HvSfFlatShare = 0.1;

// Passive profiling of LLC partitions
localparam int unsigned HvPassivePeriods = 3;
localparam int unsigned HvPassivePartition = 1;
localparam int unsigned HvPassiveJump = 4;

int unsigned hv_count;
int unsigned hv_id[HvMaxDomains];
int unsigned hv_slot[HvMaxDomains];
bit hv_managed[2];
bit hv_passive_mode;
int hv_owner[2][HvChunks][NumColumns];
int unsigned hv_chunk[2][HvMaxDomains][HvLchunks];
int unsigned hv_group[2][HvMaxDomains][HvLchunks];
bit hv_ignore_budget;

// Inputs and decisions of the last step, kept for the test's own check
snap_t hv_snap[HvMaxDomains];
int unsigned hv_accesses[2][HvMaxDomains][5];
int unsigned hv_misses[2][HvMaxDomains][5];
int unsigned hv_sf_reads[HvMaxDomains][HvLchunks];
int unsigned hv_sf_lost[HvMaxDomains][HvLchunks];
real hv_point_x[2][HvMaxDomains][4];
real hv_point_y[2][HvMaxDomains][4];
bit hv_point_valid[2][HvMaxDomains][4];
real hv_k[2][HvMaxDomains];
real hv_b[2][HvMaxDomains];
bit hv_sensitive[2][HvMaxDomains];
int unsigned hv_quiet_steps[HvMaxDomains];
bit hv_passive[HvMaxDomains];
int unsigned hv_passive_misses[HvMaxDomains];
int unsigned hv_size[2][HvMaxDomains];
int unsigned hv_target[2][HvMaxDomains];
int hv_delta[2][HvMaxDomains];
int hv_done_delta[2][HvMaxDomains];
int unsigned hv_budget[HvMaxDomains];
int unsigned hv_spent[HvMaxDomains];
int unsigned hv_committed[2][HvMaxDomains];
int unsigned hv_steps;
int unsigned hv_commands;
int unsigned hv_owner_writes;
int unsigned hv_spares;
int unsigned hv_rejects;

typedef struct {
  bit sf;
  int unsigned donor;
  int unsigned receiver;
  int unsigned chunk;
  int unsigned column;
  real density;
  real min_density;
  int unsigned donor_cost;
  bit moved_in;
  int unsigned from_chunk;
  real from_density;
  real max_density;
} hv_move_t;

hv_move_t hv_moves[$];

function automatic string hv_array(bit sf);
  return sf ? "filter" : "LLC";
endfunction

function automatic int unsigned hv_chunks(bit sf);
  return sf ? SfChunks : LlcChunks;
endfunction

function automatic int unsigned hv_min_partition(bit sf);
  return sf ? HvSfMinPartition : HvMinPartition;
endfunction

function automatic int unsigned hv_max_loss(bit sf);
  return sf ? HvSfMaxLoss : HvMaxLoss;
endfunction

function automatic int unsigned hv_few_misses(bit sf);
  return sf ? HvSfFewMisses : HvFewMisses;
endfunction

function automatic real hv_flat_share(bit sf);
  return sf ? HvSfFlatShare : HvFlatShare;
endfunction

function automatic tbl_sel_e hv_owner_table(bit sf);
  return sf ? TblSfOwner : TblLlcOwner;
endfunction

function automatic tbl_sel_e hv_map_table(bit sf);
  return sf ? TblSfMap : TblLlcMap;
endfunction

function automatic int hv_index(int unsigned domain);
  for (int unsigned index = 0; index < hv_count; index++) if (hv_id[index] == domain) return index;
  return -1;
endfunction

function automatic int unsigned hv_columns(bit sf, int unsigned index, int unsigned chunk);
  int unsigned count;
  count = 0;
  for (int unsigned column = 0; column < NumColumns; column++)
  if (hv_owner[sf][chunk][column] == int'(hv_id[index])) count++;
  return count;
endfunction

function automatic int unsigned hv_mapped(bit sf, int unsigned index, int unsigned chunk);
  int unsigned count;
  count = 0;
  for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++)
  if (hv_chunk[sf][index][lchunk] == chunk) count++;
  return count;
endfunction

function automatic int unsigned hv_blocks(bit sf, int unsigned index);
  int unsigned count;
  count = 0;
  for (int unsigned chunk = 0; chunk < hv_chunks(sf); chunk++)
  count += hv_columns(sf, index, chunk);
  return count;
endfunction

function automatic real hv_density(bit sf, int unsigned index, int unsigned chunk);
  return real'(hv_mapped(sf, index, chunk)) / real'(hv_columns(sf, index, chunk));
endfunction

// Ways of one logical chunk, and the group of a share of ways
function automatic real hv_ways(bit sf, int unsigned index, int unsigned lchunk);
  int unsigned chunk;
  chunk = hv_chunk[sf][index][lchunk];
  return real'(TbCfg.ColumnWays * hv_columns(sf, index, chunk)) /
      real'(hv_mapped(sf, index, chunk));
endfunction

function automatic int unsigned hv_group_of(real ways);
  if (ways >= 8.0) return 0;
  if (ways >= 4.0) return 1;
  if (ways >= 2.0) return 2;
  return 3;
endfunction

function automatic int unsigned hv_lowest_column(bit sf, int unsigned index, int unsigned chunk);
  for (int unsigned column = 0; column < NumColumns; column++)
  if (hv_owner[sf][chunk][column] == int'(hv_id[index])) return column;
  return 0;
endfunction

function automatic int unsigned hv_highest_column(bit sf, int unsigned index, int unsigned chunk);
  for (int column = NumColumns - 1; column >= 0; column--)
  if (hv_owner[sf][chunk][column] == int'(hv_id[index])) return column;
  return 0;
endfunction

// Least dense chunk, ties to more columns and then the lower chunk
function automatic int hv_least_dense(bit sf, int unsigned index, int skip);
  int best;
  real best_density;
  best = -1;
  best_density = 0.0;
  for (int chunk = 0; chunk < hv_chunks(sf); chunk++) begin
    real density;
    if (chunk == skip || hv_columns(sf, index, chunk) == 0) continue;
    density = hv_density(sf, index, chunk);
    if (best < 0 || density < best_density || (density == best_density &&
        hv_columns(sf, index, chunk) > hv_columns(sf, index, best))) begin
      best = chunk;
      best_density = density;
    end
  end
  return best;
endfunction

// Densest chunk that a logical chunk can leave: one column and two or more mapped
function automatic int hv_densest_movable(bit sf, int unsigned index, int skip);
  int best;
  best = -1;
  for (int chunk = 0; chunk < hv_chunks(sf); chunk++) begin
    if (chunk == skip || hv_columns(sf, index, chunk) != 1 || hv_mapped(sf, index, chunk) < 2)
      continue;
    if (best < 0 || hv_density(sf, index, chunk) > hv_density(sf, index, best)) best = chunk;
  end
  return best;
endfunction

function automatic real hv_max_density(bit sf, int unsigned index);
  real best;
  best = 0.0;
  for (int unsigned chunk = 0; chunk < hv_chunks(sf); chunk++)
  if (hv_columns(sf, index, chunk) > 0 && hv_density(sf, index, chunk) > best)
    best = hv_density(sf, index, chunk);
  return best;
endfunction

// Commands the donor needs to give up one block of its least dense chunk
function automatic int unsigned hv_donor_cost(bit sf, int unsigned index);
  int chunk;
  chunk = hv_least_dense(sf, index, -1);
  if (chunk < 0) return 0;
  return hv_mapped(sf, index, chunk);
endfunction

// Set up a managed domain in both arrays: owners, maps with their groups, then
// the CAM entry. A block is numbered chunk * NumColumns + column, and entry l of
// a chunk list is the physical chunk of logical chunk l.
task automatic hv_add_domain(int unsigned domain, int unsigned slot, int unsigned llc_blocks[$],
                             int unsigned llc_chunks[$], int unsigned sf_blocks[$],
                             int unsigned sf_chunks[$]);
  int unsigned index;
  index = hv_count;
  hv_count++;
  hv_id[index] = domain;
  hv_slot[index] = slot;

  for (int sf = 0; sf < 2; sf++) begin
    int unsigned blocks[$];
    if (sf) blocks = sf_blocks;
    else blocks = llc_blocks;
    foreach (blocks[number]) begin
      int unsigned chunk;
      int unsigned column;
      chunk = blocks[number] / NumColumns;
      column = blocks[number] % NumColumns;
      table_write_ok(hv_owner_table(sf), 0, chunk, column, owner_value(1'b0, domain),
                     $sformatf("%s owner", hv_array(sf)));
      hv_owner[sf][chunk][column] = domain;
    end
    for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++)
    hv_chunk[sf][index][lchunk] = sf ? sf_chunks[lchunk] : llc_chunks[lchunk];
    for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++) begin
      hv_group[sf][index][lchunk] = hv_group_of(hv_ways(sf, index, lchunk));
      table_write_ok(hv_map_table(sf), slot, lchunk, 0, map_value(
                     hv_chunk[sf][index][lchunk], hv_group[sf][index][lchunk], 1'b1, domain),
                     $sformatf("%s map", hv_array(sf)));
    end
  end

  table_write_ok(TblCam, slot, 0, 0, cam_value(1'b1, domain), "CAM");
  tb_info($sformatf("driver: domain %0d resident in slot %0d with %0d LLC and %0d filter blocks",
                    domain, slot, hv_blocks(0, index), hv_blocks(1, index)));
endtask

// Running totals of the cores' filter events, kept to take each interval's share
task automatic hv_core_events(int unsigned index, output int unsigned reads[HvLchunks],
                              output int unsigned lost[HvLchunks]);
  for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++) begin
    reads[lchunk] = 0;
    lost[lchunk] = 0;
  end
  foreach (cores[core]) begin
    if (int'(cores[core].domain) != int'(hv_id[index])) continue;
    for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++) begin
      if (cores[core].sf_reads.exists(lchunk)) reads[lchunk] += cores[core].sf_reads[lchunk];
      if (cores[core].sf_lost.exists(lchunk)) lost[lchunk] += cores[core].sf_lost[lchunk];
    end
  end
endtask

function automatic void hv_init();
  hv_count = 0;
  hv_steps = 0;
  hv_commands = 0;
  hv_owner_writes = 0;
  hv_spares = 0;
  hv_rejects = 0;
  hv_ignore_budget = 1'b0;
  hv_managed = '{1'b1, 1'b0};
  hv_passive_mode = 1'b0;
  for (int sf = 0; sf < 2; sf++) begin
    for (int unsigned index = 0; index < HvMaxDomains; index++) hv_committed[sf][index] = 0;
    for (int unsigned chunk = 0; chunk < HvChunks; chunk++)
    for (int unsigned column = 0; column < NumColumns; column++) hv_owner[sf][chunk][column] = -1;
  end
  for (int unsigned index = 0; index < HvMaxDomains; index++) begin
    hv_quiet_steps[index] = 0;
    hv_passive[index] = 1'b0;
    hv_passive_misses[index] = 0;
  end
endfunction

// Issue one MIGRATE and wait for its result
task automatic hv_migrate(bit sf, int unsigned index, int unsigned lchunk, int unsigned src_chunk,
                          int unsigned src_column, int unsigned dst_chunk,
                          int unsigned dst_column, int unsigned group, bit release_src,
                          int unsigned new_owner, output cmd_status_e status);
  logic [31:0] result;
  bit error;
  reg_write_burst('{RegCmdSrc, RegCmdDst, RegCmdCtrl}, '{
                  cmd_block_value(src_chunk, src_column, lchunk),
                  cmd_block_value(dst_chunk, dst_column, 0),
                  cmd_ctrl_value(release_src ? CmdMigrateRelease : CmdMigrate, sf, 1'b0,
                                 hv_id[index], new_owner, group)}, error);
  expect_true(!error, "driver: MIGRATE pushed");
  result = '0;
  while (!result[31]) reg_read(RegCmdResult, result, error);
  status = cmd_status_e'(reg_field(
      result, RL_LLC_CMD_RESULT_STATUS_MASK, RL_LLC_CMD_RESULT_STATUS_SHIFT
  ));
  hv_commands++;
  tb_info($sformatf(
          "driver: domain %0d %s MIGRATE%s lchunk %0d %0d.%0d -> %0d.%0d group %0d: status %0d",
          hv_id[index],
          hv_array(sf),
          release_src ? $sformatf(" release to %0d", new_owner) : "",
          lchunk,
          src_chunk,
          src_column,
          dst_chunk,
          dst_column,
          group,
          status
          ));
  if (status == CmdOk) begin
    hv_spent[index]++;
    hv_committed[sf][index]++;
    hv_chunk[sf][index][lchunk] = dst_chunk;
    hv_group[sf][index][lchunk] = group;
    if (release_src) hv_owner[sf][src_chunk][src_column] = int'(new_owner);
  end
endtask

// Give one block of the donor's least dense chunk to the receiver
task automatic hv_donate(bit sf, int unsigned donor, int unsigned receiver, output int chunk_out,
                         output int column_out, output bit ok);
  cmd_status_e status;
  int chunk;
  int unsigned release_column;
  int unsigned keep_column;
  int unsigned lchunks[$];
  hv_move_t move;
  bit error;

  ok = 1'b0;
  chunk = hv_least_dense(sf, donor, -1);
  chunk_out = chunk;
  column_out = -1;
  if (chunk < 0) return;
  move.sf = sf;
  move.donor = hv_id[donor];
  move.receiver = hv_id[receiver];
  move.chunk = chunk;
  move.density = hv_density(sf, donor, chunk);
  move.min_density = move.density;
  for (int unsigned other = 0; other < hv_chunks(sf); other++)
  if (hv_columns(sf, donor, other) > 0 && hv_density(sf, donor, other) < move.min_density)
    move.min_density = hv_density(sf, donor, other);
  move.donor_cost = hv_mapped(sf, donor, chunk);
  for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++)
  if (hv_chunk[sf][donor][lchunk] == chunk) lchunks.push_back(lchunk);
  release_column = hv_highest_column(sf, donor, chunk);
  column_out = release_column;
  move.column = release_column;

  if (lchunks.size() == 0) begin
    // A spare block never held a line, so an owner write moves it
    table_write(hv_owner_table(sf), 0, chunk, release_column, owner_value(1'b0, hv_id[receiver]),
                error);
    hv_owner_writes++;
    tb_info($sformatf("driver: spare %s block %0d.%0d of domain %0d given to %0d by an owner write%s",
                      hv_array(sf), chunk, release_column, hv_id[donor], hv_id[receiver],
                      error ? " (refused)" : ""));
    expect_true(!error, "driver: owner write of a spare block taken");
    if (!error) hv_owner[sf][chunk][release_column] = int'(hv_id[receiver]);
    ok = !error;
  end else if (hv_columns(sf, donor, chunk) > 1) begin
    // Gather into the lowest column and release the highest
    keep_column = hv_lowest_column(sf, donor, chunk);
    foreach (lchunks[number]) begin
      int unsigned group;
      group = hv_group_of(real'(TbCfg.ColumnWays * (hv_columns(sf, donor, chunk) - 1)) /
                          real'(lchunks.size()));
      hv_migrate(sf, donor, lchunks[number], chunk, release_column, chunk, keep_column, group,
                 number == lchunks.size() - 1, hv_id[receiver], status);
      if (status != CmdOk) begin
        if (status == CmdErrBudget) hv_rejects++;
        hv_moves.push_back(move);
        return;
      end
    end
    ok = 1'b1;
  end else begin
    // Move each logical chunk to the donor's least dense other chunk
    foreach (lchunks[number]) begin
      int destination;
      int unsigned group;
      destination = hv_least_dense(sf, donor, chunk);
      if (destination < 0) return;
      group = hv_group_of(real'(TbCfg.ColumnWays * hv_columns(sf, donor, destination)) /
                          real'(hv_mapped(sf, donor, destination) + 1));
      hv_migrate(sf, donor, lchunks[number], chunk, release_column, destination,
                 hv_lowest_column(sf, donor, destination), group, number == lchunks.size() - 1,
                 hv_id[receiver], status);
      if (status != CmdOk) begin
        if (status == CmdErrBudget) hv_rejects++;
        hv_moves.push_back(move);
        return;
      end
    end
    ok = 1'b1;
  end

  // The receiver relieves its densest chunk that can give up a logical chunk
  if (ok) begin
    move.moved_in = 1'b0;
    move.max_density = hv_max_density(sf, receiver);
    if (hv_columns(sf, receiver, chunk) == 1) begin
      int source;
      source = hv_densest_movable(sf, receiver, chunk);
      if (source >= 0 && (hv_ignore_budget || hv_budget[receiver] > hv_spent[receiver])) begin
        int unsigned lchunk;
        for (int unsigned candidate = HvLchunks; candidate > 0; candidate--)
        if (hv_chunk[sf][receiver][candidate-1] == source) lchunk = candidate - 1;
        move.from_chunk = source;
        move.from_density = hv_density(sf, receiver, source);
        hv_migrate(sf, receiver, lchunk, source, hv_lowest_column(sf, receiver, source), chunk,
                   release_column, hv_group_of(real'(TbCfg.ColumnWays)), 1'b0, 0, status);
        move.moved_in = status == CmdOk;
        expect_true(status == CmdOk, $sformatf("driver: receiving MIGRATE status %0d", status));
      end else begin
        hv_spares++;
        tb_info($sformatf("driver: %s block %0d.%0d kept spare by domain %0d", hv_array(sf),
                          chunk, release_column, hv_id[receiver]));
      end
    end
  end
  hv_moves.push_back(move);
endtask

// Read the interval's counts: SNAP for the LLC, the cores' event counters for the filter
task automatic hv_read_counts();
  logic [31:0] value;
  bit error;
  for (int unsigned index = 0; index < hv_count; index++) begin
    int unsigned reads[HvLchunks];
    int unsigned lost[HvLchunks];

    read_snapshot(hv_id[index], hv_snap[index]);
    reg_read(reg_budget(hv_id[index]), value, error);
    hv_budget[index] = reg_field(value, RL_LLC_BUDGET_UNITS_MASK, RL_LLC_BUDGET_UNITS_SHIFT);
    hv_spent[index] = 0;
    hv_accesses[0][index][0] = hv_snap[index][RL_LLC_SNAP_ALL_ACCESSES];
    hv_misses[0][index][0] = hv_snap[index][RL_LLC_SNAP_ALL_MISSES];
    for (int unsigned group = 0; group < 4; group++) begin
      hv_accesses[0][index][group+1] = hv_snap[index][RL_LLC_SNAP_GROUP_ACCESSES(group)];
      hv_misses[0][index][group+1] = hv_snap[index][RL_LLC_SNAP_GROUP_MISSES(group)];
    end

    // Take the filter's counts by the groups that the map holds now
    hv_core_events(index, reads, lost);
    for (int unsigned slot = 0; slot < 5; slot++) begin
      hv_accesses[1][index][slot] = 0;
      hv_misses[1][index][slot] = 0;
    end
    for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++) begin
      int unsigned group;
      int unsigned new_reads;
      int unsigned new_lost;
      group = hv_group[1][index][lchunk];
      new_reads = reads[lchunk] - hv_sf_reads[index][lchunk];
      new_lost = lost[lchunk] - hv_sf_lost[index][lchunk];
      hv_accesses[1][index][0] += new_reads;
      hv_misses[1][index][0] += new_lost;
      hv_accesses[1][index][group+1] += new_reads;
      hv_misses[1][index][group+1] += new_lost;
      hv_sf_reads[index][lchunk] = reads[lchunk];
      hv_sf_lost[index][lchunk] = lost[lchunk];
    end
  end
endtask

// Start the filter's counts from now, so that the first interval counts only itself
task automatic hv_mark_counts();
  for (int unsigned index = 0; index < hv_count; index++)
  hv_core_events(index, hv_sf_reads[index], hv_sf_lost[index]);
endtask

// Fit misses = k / size + b to the group counts of one domain
function automatic void hv_fit(bit sf, int unsigned index);
  real sum_u;
  real sum_y;
  real sum_uu;
  real sum_uy;
  real count;
  real mean_x;
  real mean_y;

  sum_u = 0.0;
  sum_y = 0.0;
  sum_uu = 0.0;
  sum_uy = 0.0;
  count = 0.0;
  for (int unsigned group = 0; group < 4; group++) begin
    int unsigned members;
    real ways;
    members = 0;
    ways = 0.0;
    for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++) begin
      if (hv_group[sf][index][lchunk] != group) continue;
      members++;
      ways += hv_ways(sf, index, lchunk);
    end
    hv_point_valid[sf][index][group] = members > 0 && hv_accesses[sf][index][group+1] > 0;
    if (!hv_point_valid[sf][index][group]) continue;

    // Size in blocks if every logical chunk had this share, and misses scaled to the domain
    hv_point_x[sf][index][group] = ways / real'(members) * real'(HvLchunks) /
        real'(TbCfg.ColumnWays);
    hv_point_y[sf][index][group] = real'(hv_misses[sf][index][group+1]) * real'(HvLchunks) /
        real'(members);
    sum_u += 1.0 / hv_point_x[sf][index][group];
    sum_y += hv_point_y[sf][index][group];
    sum_uu += 1.0 / (hv_point_x[sf][index][group] * hv_point_x[sf][index][group]);
    sum_uy += hv_point_y[sf][index][group] / hv_point_x[sf][index][group];
    count += 1.0;
  end

  if (count >= 2.0 && count * sum_uu - sum_u * sum_u > 1.0e-9) begin
    hv_k[sf][index] = (count * sum_uy - sum_u * sum_y) / (count * sum_uu - sum_u * sum_u);
    hv_b[sf][index] = (sum_y - hv_k[sf][index] * sum_u) / count;
  end else if (count > 0.0) begin
    // One size only: take every miss as a capacity miss
    mean_x = count / sum_u;
    mean_y = sum_y / count;
    hv_k[sf][index] = mean_y * mean_x;
    hv_b[sf][index] = 0.0;
  end else begin
    hv_k[sf][index] = 0.0;
    hv_b[sf][index] = 0.0;
  end
endfunction

// Misses, floored at HvFewMisses, that rose or fell by HvPassiveJump times
function automatic bit hv_sharp_change(int unsigned misses, int unsigned reference);
  int unsigned now;
  int unsigned earlier;
  now = misses > HvFewMisses ? misses : HvFewMisses;
  earlier = reference > HvFewMisses ? reference : HvFewMisses;
  return now >= HvPassiveJump * earlier || earlier >= HvPassiveJump * now;
endfunction

// Decide one array's new sizes from the counts of the interval that ended
function automatic void hv_plan(bit sf);
  int unsigned total;
  int unsigned space;
  int unsigned given;
  real weight_sum;
  real share[HvMaxDomains];
  int unsigned misses;
  bit passive[HvMaxDomains];

  total = 0;
  for (int unsigned index = 0; index < hv_count; index++) begin
    hv_size[sf][index] = hv_blocks(sf, index);
    total += hv_size[sf][index];
    misses = hv_misses[sf][index][0];

    // A passive partition is profiled at its own size only, by its total misses
    if (!sf && hv_passive[index] && hv_sharp_change(misses, hv_passive_misses[index])) begin
      tb_info($sformatf("driver: domain %0d leaves passive profiling, %0d misses after %0d",
                        hv_id[index], misses, hv_passive_misses[index]));
      hv_passive[index] = 1'b0;
      hv_quiet_steps[index] = 0;
    end
    if (!sf && hv_passive[index]) begin
      hv_passive_misses[index] = misses;
      hv_k[sf][index] = 0.0;
      hv_b[sf][index] = 0.0;
      hv_sensitive[sf][index] = 1'b0;
      for (int unsigned group = 0; group < 4; group++) hv_point_valid[sf][index][group] = 1'b0;
      passive[index] = 1'b1;
      continue;
    end

    hv_fit(sf, index);
    hv_sensitive[sf][index] = misses >= hv_few_misses(sf) && hv_k[sf][index] > 0.0 &&
        hv_k[sf][index] / real'(hv_size[sf][index]) >= hv_flat_share(sf) * real'(misses);
    passive[index] = 1'b0;
    if (!sf && hv_passive_mode) begin
      hv_quiet_steps[index] = hv_sensitive[sf][index] ? 0 : hv_quiet_steps[index] + 1;
      if (hv_quiet_steps[index] >= HvPassivePeriods) begin
        tb_info($sformatf("driver: domain %0d enters passive profiling after %0d insensitive steps",
                          hv_id[index], hv_quiet_steps[index]));
        hv_passive[index] = 1'b1;
        hv_passive_misses[index] = misses;
        passive[index] = 1'b1;
      end
    end
  end

  // Insensitive domains get the minimum, the rest is shared by square-root weight
  space = total;
  weight_sum = 0.0;
  for (int unsigned index = 0; index < hv_count; index++) begin
    if (hv_sensitive[sf][index]) weight_sum += $sqrt(hv_k[sf][index]);
    else space -= passive[index] ? HvPassivePartition : hv_min_partition(sf);
  end
  given = 0;
  for (int unsigned index = 0; index < hv_count; index++) begin
    if (!hv_sensitive[sf][index]) begin
      hv_target[sf][index] = passive[index] ? HvPassivePartition : hv_min_partition(sf);
      continue;
    end
    share[index] = real'(space) * $sqrt(hv_k[sf][index]) / weight_sum;
    hv_target[sf][index] = int'($floor(share[index]));
    given += hv_target[sf][index];
  end

  // Hand out the blocks left by rounding to the largest remainders
  while (weight_sum > 0.0 && given < space) begin
    int best;
    best = -1;
    for (int unsigned index = 0; index < hv_count; index++) begin
      if (!hv_sensitive[sf][index]) continue;
      if (best < 0 || share[index] - real'(hv_target[sf][index]) >
          share[best] - real'(hv_target[sf][best]) + 1.0e-9)
        best = index;
    end
    hv_target[sf][best]++;
    share[best] -= 1.0;
    given++;
  end

  // Raise domains other than passive ones to the minimum at the cost of the largest
  for (int unsigned index = 0; index < hv_count; index++) begin
    if (passive[index]) continue;
    while (hv_target[sf][index] < hv_min_partition(sf)) begin
      int largest;
      largest = -1;
      for (int unsigned other = 0; other < hv_count; other++)
      if (largest < 0 || hv_target[sf][other] > hv_target[sf][largest]) largest = other;
      hv_target[sf][largest]--;
      hv_target[sf][index]++;
    end
  end

  // Limit the loss of one step
  for (int unsigned index = 0; index < hv_count; index++) begin
    hv_delta[sf][index] = int'(hv_target[sf][index]) - int'(hv_size[sf][index]);
    if (hv_delta[sf][index] < -int'(hv_max_loss(sf))) hv_delta[sf][index] = -int'(hv_max_loss(sf));
  end
endfunction

// Move one array's blocks, pairing the largest remaining loss with the largest remaining gain
task automatic hv_move_blocks(bit sf);
  int loss[HvMaxDomains];
  int gain[HvMaxDomains];

  for (int unsigned index = 0; index < hv_count; index++) begin
    tb_info($sformatf(
            "driver step %0d: domain %0d %s accesses %0d misses %0d, k %0.1f b %0.1f, %s, size %0d target %0d delta %0d budget %0d",
            hv_steps,
            hv_id[index],
            hv_array(sf),
            hv_accesses[sf][index][0],
            hv_misses[sf][index][0],
            hv_k[sf][index],
            hv_b[sf][index],
            !sf && hv_passive[index] ? "passive" :
                hv_sensitive[sf][index] ? "sensitive" : "insensitive",
            hv_size[sf][index],
            hv_target[sf][index],
            hv_delta[sf][index],
            hv_budget[index] - hv_spent[index]
            ));
    loss[index] = hv_delta[sf][index] < 0 ? -hv_delta[sf][index] : 0;
    gain[index] = hv_delta[sf][index] > 0 ? hv_delta[sf][index] : 0;
    hv_done_delta[sf][index] = 0;
  end

  forever begin
    int donor;
    int receiver;
    int chunk;
    int column;
    bit ok;
    donor = -1;
    receiver = -1;
    for (int unsigned index = 0; index < hv_count; index++) begin
      if (loss[index] > 0 && (hv_ignore_budget ||
          hv_budget[index] - hv_spent[index] >= hv_donor_cost(sf, index)) &&
          (donor < 0 || loss[index] > loss[donor]))
        donor = index;
      if (gain[index] > 0 && (receiver < 0 || gain[index] > gain[receiver])) receiver = index;
    end
    if (donor < 0 || receiver < 0) break;
    hv_donate(sf, donor, receiver, chunk, column, ok);
    if (!ok) begin
      loss[donor] = 0;
      continue;
    end
    loss[donor]--;
    gain[receiver]--;
    hv_done_delta[sf][donor]--;
    hv_done_delta[sf][receiver]++;
  end
endtask

// One resize step: read the counts, then plan and move each managed array within the budgets
task automatic hv_step();
  hv_steps++;
  hv_moves.delete();
  hv_read_counts();
  for (int sf = 0; sf < 2; sf++) begin
    if (!hv_managed[sf]) continue;
    hv_plan(sf);
    hv_move_blocks(sf);
  end
endtask
