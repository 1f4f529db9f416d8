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
// The driver manages up to HvMaxDomains resident domains in the LLC. Each
// domain spreads its working set over HvLchunks logical chunks. The profile
// group of a map entry is the class of that logical chunk's share of ways,
// so the four group counters sample the miss curve at four sizes.

localparam int unsigned HvMaxDomains = 4;
localparam int unsigned HvLchunks = 8;
localparam int unsigned HvMinPartition = 2;
localparam int unsigned HvMaxLoss = 2;
localparam int unsigned HvFewMisses = 64;
localparam real HvFlatShare = 0.1;

int unsigned hv_count;
int unsigned hv_id[HvMaxDomains];
int unsigned hv_slot[HvMaxDomains];
int hv_owner[LlcChunks][NumColumns];
int unsigned hv_chunk[HvMaxDomains][HvLchunks];
int unsigned hv_group[HvMaxDomains][HvLchunks];
bit hv_ignore_budget;

// Inputs and decisions of the last step, kept for the test's own check
snap_t hv_snap[HvMaxDomains];
real hv_point_x[HvMaxDomains][4];
real hv_point_y[HvMaxDomains][4];
bit hv_point_valid[HvMaxDomains][4];
real hv_k[HvMaxDomains];
real hv_b[HvMaxDomains];
bit hv_sensitive[HvMaxDomains];
int unsigned hv_size[HvMaxDomains];
int unsigned hv_target[HvMaxDomains];
int hv_delta[HvMaxDomains];
int hv_done_delta[HvMaxDomains];
int unsigned hv_budget[HvMaxDomains];
int unsigned hv_spent[HvMaxDomains];
int unsigned hv_committed[HvMaxDomains];
int unsigned hv_steps;
int unsigned hv_commands;
int unsigned hv_owner_writes;
int unsigned hv_spares;
int unsigned hv_rejects;

typedef struct {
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

function automatic int hv_index(int unsigned domain);
  for (int unsigned index = 0; index < hv_count; index++) if (hv_id[index] == domain) return index;
  return -1;
endfunction

function automatic int unsigned hv_columns(int unsigned index, int unsigned chunk);
  int unsigned count;
  count = 0;
  for (int unsigned column = 0; column < NumColumns; column++)
  if (hv_owner[chunk][column] == int'(hv_id[index])) count++;
  return count;
endfunction

function automatic int unsigned hv_mapped(int unsigned index, int unsigned chunk);
  int unsigned count;
  count = 0;
  for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++)
  if (hv_chunk[index][lchunk] == chunk) count++;
  return count;
endfunction

function automatic int unsigned hv_blocks(int unsigned index);
  int unsigned count;
  count = 0;
  for (int unsigned chunk = 0; chunk < LlcChunks; chunk++) count += hv_columns(index, chunk);
  return count;
endfunction

function automatic real hv_density(int unsigned index, int unsigned chunk);
  return real'(hv_mapped(index, chunk)) / real'(hv_columns(index, chunk));
endfunction

// Ways of one logical chunk, and the group of a share of ways
function automatic real hv_ways(int unsigned index, int unsigned lchunk);
  int unsigned chunk;
  chunk = hv_chunk[index][lchunk];
  return real'(TbCfg.ColumnWays * hv_columns(index, chunk)) / real'(hv_mapped(index, chunk));
endfunction

function automatic int unsigned hv_group_of(real ways);
  if (ways >= 8.0) return 0;
  if (ways >= 4.0) return 1;
  if (ways >= 2.0) return 2;
  return 3;
endfunction

function automatic int unsigned hv_lowest_column(int unsigned index, int unsigned chunk);
  for (int unsigned column = 0; column < NumColumns; column++)
  if (hv_owner[chunk][column] == int'(hv_id[index])) return column;
  return 0;
endfunction

function automatic int unsigned hv_highest_column(int unsigned index, int unsigned chunk);
  for (int column = NumColumns - 1; column >= 0; column--)
  if (hv_owner[chunk][column] == int'(hv_id[index])) return column;
  return 0;
endfunction

// Least dense chunk, ties to more columns and then the lower chunk
function automatic int hv_least_dense(int unsigned index, int skip);
  int best;
  real best_density;
  best = -1;
  best_density = 0.0;
  for (int chunk = 0; chunk < LlcChunks; chunk++) begin
    real density;
    if (chunk == skip || hv_columns(index, chunk) == 0) continue;
    density = hv_density(index, chunk);
    if (best < 0 || density < best_density || (density == best_density &&
        hv_columns(index, chunk) > hv_columns(index, best))) begin
      best = chunk;
      best_density = density;
    end
  end
  return best;
endfunction

// Densest chunk that a logical chunk can leave: one column and two or more mapped
function automatic int hv_densest_movable(int unsigned index, int skip);
  int best;
  best = -1;
  for (int chunk = 0; chunk < LlcChunks; chunk++) begin
    if (chunk == skip || hv_columns(index, chunk) != 1 || hv_mapped(index, chunk) < 2) continue;
    if (best < 0 || hv_density(index, chunk) > hv_density(index, best)) best = chunk;
  end
  return best;
endfunction

function automatic real hv_max_density(int unsigned index);
  real best;
  best = 0.0;
  for (int unsigned chunk = 0; chunk < LlcChunks; chunk++)
  if (hv_columns(index, chunk) > 0 && hv_density(index, chunk) > best)
    best = hv_density(index, chunk);
  return best;
endfunction

// Commands the donor needs to give up one block of its least dense chunk
function automatic int unsigned hv_donor_cost(int unsigned index);
  int chunk;
  chunk = hv_least_dense(index, -1);
  if (chunk < 0) return 0;
  return hv_mapped(index, chunk);
endfunction

// Set up a managed domain: owners, maps with their groups, then the CAM entry
task automatic hv_add_domain(int unsigned domain, int unsigned slot, int unsigned sf_chunk,
                             int unsigned blocks[$], int unsigned lchunk_chunks[$]);
  int unsigned index;
  index = hv_count;
  hv_count++;
  hv_id[index] = domain;
  hv_slot[index] = slot;
  foreach (blocks[number]) begin
    int unsigned chunk;
    int unsigned column;
    chunk = blocks[number] / NumColumns;
    column = blocks[number] % NumColumns;
    table_write_ok(TblLlcOwner, 0, chunk, column, owner_value(1'b0, domain), "LLC owner");
    hv_owner[chunk][column] = domain;
  end
  for (int unsigned column = 0; column < NumColumns; column++) begin
    table_write_ok(TblSfOwner, 0, sf_chunk, column, owner_value(1'b0, domain), "filter owner");
    table_write_ok(TblSfOwner, 0, sf_chunk + 1, column, owner_value(1'b0, domain),
                   "filter owner");
  end
  foreach (lchunk_chunks[lchunk]) hv_chunk[index][lchunk] = lchunk_chunks[lchunk];
  for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++) begin
    hv_group[index][lchunk] = hv_group_of(hv_ways(index, lchunk));
    table_write_ok(TblLlcMap, slot, lchunk, 0, map_value(
                   hv_chunk[index][lchunk], hv_group[index][lchunk], 1'b1, domain), "LLC map");
    table_write_ok(TblSfMap, slot, lchunk, 0, map_value(
                   sf_chunk + lchunk / (HvLchunks / 2), hv_group[index][lchunk], 1'b1, domain),
                   "filter map");
  end
  table_write_ok(TblCam, slot, 0, 0, cam_value(1'b1, domain), "CAM");
  tb_info($sformatf("driver: domain %0d resident in slot %0d with %0d LLC blocks", domain, slot,
                    hv_blocks(index)));
endtask

function automatic void hv_init();
  hv_count = 0;
  hv_steps = 0;
  hv_commands = 0;
  hv_owner_writes = 0;
  hv_spares = 0;
  hv_rejects = 0;
  hv_ignore_budget = 1'b0;
  foreach (hv_committed[index]) hv_committed[index] = 0;
  for (int unsigned chunk = 0; chunk < LlcChunks; chunk++)
  for (int unsigned column = 0; column < NumColumns; column++) hv_owner[chunk][column] = -1;
endfunction

// Issue one MIGRATE and wait for its result
task automatic hv_migrate(int unsigned index, int unsigned lchunk, int unsigned src_chunk,
                          int unsigned src_column, int unsigned dst_chunk,
                          int unsigned dst_column, int unsigned group, bit release_src,
                          int unsigned new_owner, output cmd_status_e status);
  logic [31:0] result;
  bit error;
  reg_write_burst('{RegCmdSrc, RegCmdDst, RegCmdCtrl}, '{
                  cmd_block_value(src_chunk, src_column, lchunk),
                  cmd_block_value(dst_chunk, dst_column, 0),
                  cmd_ctrl_value(release_src ? CmdMigrateRelease : CmdMigrate, 1'b0, 1'b0,
                                 hv_id[index], new_owner, group)}, error);
  expect_true(!error, "driver: MIGRATE pushed");
  result = '0;
  while (!result[31]) reg_read(RegCmdResult, result, error);
  status = cmd_status_e'(reg_field(
      result, RL_LLC_CMD_RESULT_STATUS_MASK, RL_LLC_CMD_RESULT_STATUS_SHIFT
  ));
  hv_commands++;
  tb_info($sformatf(
          "driver: domain %0d MIGRATE%s lchunk %0d %0d.%0d -> %0d.%0d group %0d: status %0d",
          hv_id[index],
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
    hv_committed[index]++;
    hv_chunk[index][lchunk] = dst_chunk;
    hv_group[index][lchunk] = group;
    if (release_src) hv_owner[src_chunk][src_column] = int'(new_owner);
  end
endtask

// Give one block of the donor's least dense chunk to the receiver
task automatic hv_donate(int unsigned donor, int unsigned receiver, output int chunk_out,
                         output int column_out, output bit ok);
  cmd_status_e status;
  int chunk;
  int unsigned release_column;
  int unsigned keep_column;
  int unsigned lchunks[$];
  hv_move_t move;
  bit error;

  ok = 1'b0;
  chunk = hv_least_dense(donor, -1);
  chunk_out = chunk;
  column_out = -1;
  if (chunk < 0) return;
  move.donor = hv_id[donor];
  move.receiver = hv_id[receiver];
  move.chunk = chunk;
  move.density = hv_density(donor, chunk);
  move.min_density = move.density;
  for (int unsigned other = 0; other < LlcChunks; other++)
  if (hv_columns(donor, other) > 0 && hv_density(donor, other) < move.min_density)
    move.min_density = hv_density(donor, other);
  move.donor_cost = hv_mapped(donor, chunk);
  for (int unsigned lchunk = 0; lchunk < HvLchunks; lchunk++)
  if (hv_chunk[donor][lchunk] == chunk) lchunks.push_back(lchunk);
  release_column = hv_highest_column(donor, chunk);
  column_out = release_column;
  move.column = release_column;

  if (lchunks.size() == 0) begin
    // A spare block never held a line, so an owner write moves it
    table_write(TblLlcOwner, 0, chunk, release_column, owner_value(1'b0, hv_id[receiver]), error);
    hv_owner_writes++;
    tb_info($sformatf("driver: spare block %0d.%0d of domain %0d given to %0d by an owner write%s",
                      chunk, release_column, hv_id[donor], hv_id[receiver],
                      error ? " (refused)" : ""));
    expect_true(!error, "driver: owner write of a spare block taken");
    if (!error) hv_owner[chunk][release_column] = int'(hv_id[receiver]);
    ok = !error;
  end else if (hv_columns(donor, chunk) > 1) begin
    // Gather into the lowest column and release the highest
    keep_column = hv_lowest_column(donor, chunk);
    foreach (lchunks[number]) begin
      int unsigned group;
      group = hv_group_of(real'(TbCfg.ColumnWays * (hv_columns(donor, chunk) - 1)) /
                          real'(lchunks.size()));
      hv_migrate(donor, lchunks[number], chunk, release_column, chunk, keep_column, group,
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
      destination = hv_least_dense(donor, chunk);
      if (destination < 0) return;
      group = hv_group_of(real'(TbCfg.ColumnWays * hv_columns(donor, destination)) /
                          real'(hv_mapped(donor, destination) + 1));
      hv_migrate(donor, lchunks[number], chunk, release_column, destination,
                 hv_lowest_column(donor, destination), group, number == lchunks.size() - 1,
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
    move.max_density = hv_max_density(receiver);
    if (hv_columns(receiver, chunk) == 1) begin
      int source;
      source = hv_densest_movable(receiver, chunk);
      if (source >= 0 && (hv_ignore_budget || hv_budget[receiver] > hv_spent[receiver])) begin
        int unsigned lchunk;
        for (int unsigned candidate = HvLchunks; candidate > 0; candidate--)
        if (hv_chunk[receiver][candidate-1] == source) lchunk = candidate - 1;
        move.from_chunk = source;
        move.from_density = hv_density(receiver, source);
        hv_migrate(receiver, lchunk, source, hv_lowest_column(receiver, source), chunk,
                   release_column, hv_group_of(real'(TbCfg.ColumnWays)), 1'b0, 0, status);
        move.moved_in = status == CmdOk;
        expect_true(status == CmdOk, $sformatf("driver: receiving MIGRATE status %0d", status));
      end else begin
        hv_spares++;
        tb_info($sformatf("driver: block %0d.%0d kept spare by domain %0d", chunk,
                          release_column, hv_id[receiver]));
      end
    end
  end
  hv_moves.push_back(move);
endtask

// Fit misses = k / size + b to the group counters of one domain
function automatic void hv_fit(int unsigned index);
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
      if (hv_group[index][lchunk] != group) continue;
      members++;
      ways += hv_ways(index, lchunk);
    end
    hv_point_valid[index][group] = members > 0 &&
        hv_snap[index][RL_LLC_SNAP_GROUP_ACCESSES(group)] > 0;
    if (!hv_point_valid[index][group]) continue;

    // Size in blocks if every logical chunk had this share, and misses scaled to the domain
    hv_point_x[index][group] = ways / real'(members) * real'(HvLchunks) / real'(TbCfg.ColumnWays);
    hv_point_y[index][group] = real'(hv_snap[index][RL_LLC_SNAP_GROUP_MISSES(group)]) *
        real'(HvLchunks) / real'(members);
    sum_u += 1.0 / hv_point_x[index][group];
    sum_y += hv_point_y[index][group];
    sum_uu += 1.0 / (hv_point_x[index][group] * hv_point_x[index][group]);
    sum_uy += hv_point_y[index][group] / hv_point_x[index][group];
    count += 1.0;
  end

  if (count >= 2.0 && count * sum_uu - sum_u * sum_u > 1.0e-9) begin
    hv_k[index] = (count * sum_uy - sum_u * sum_y) / (count * sum_uu - sum_u * sum_u);
    hv_b[index] = (sum_y - hv_k[index] * sum_u) / count;
  end else if (count > 0.0) begin
    // One size only: take every miss as a capacity miss
    mean_x = count / sum_u;
    mean_y = sum_y / count;
    hv_k[index] = mean_y * mean_x;
    hv_b[index] = 0.0;
  end else begin
    hv_k[index] = 0.0;
    hv_b[index] = 0.0;
  end
endfunction

// Decide the new sizes from the snapshots of the interval that ended
function automatic void hv_plan();
  int unsigned total;
  int unsigned space;
  int unsigned given;
  real weight_sum;
  real share[HvMaxDomains];
  int unsigned misses;

  total = 0;
  for (int unsigned index = 0; index < hv_count; index++) begin
    hv_size[index] = hv_blocks(index);
    total += hv_size[index];
    hv_fit(index);
    misses = hv_snap[index][RL_LLC_SNAP_ALL_MISSES];
    hv_sensitive[index] = misses >= HvFewMisses && hv_k[index] > 0.0 &&
        hv_k[index] / real'(hv_size[index]) >= HvFlatShare * real'(misses);
  end

  // Insensitive domains get the minimum, the rest is shared by square-root weight
  space = total;
  weight_sum = 0.0;
  for (int unsigned index = 0; index < hv_count; index++) begin
    if (hv_sensitive[index]) weight_sum += $sqrt(hv_k[index]);
    else space -= HvMinPartition;
  end
  given = 0;
  for (int unsigned index = 0; index < hv_count; index++) begin
    if (!hv_sensitive[index]) begin
      hv_target[index] = HvMinPartition;
      continue;
    end
    share[index] = real'(space) * $sqrt(hv_k[index]) / weight_sum;
    hv_target[index] = int'($floor(share[index]));
    given += hv_target[index];
  end

  // Hand out the blocks left by rounding to the largest remainders
  while (weight_sum > 0.0 && given < space) begin
    int best;
    best = -1;
    for (int unsigned index = 0; index < hv_count; index++) begin
      if (!hv_sensitive[index]) continue;
      if (best < 0 || share[index] - real'(hv_target[index]) >
          share[best] - real'(hv_target[best]) + 1.0e-9)
        best = index;
    end
    hv_target[best]++;
    share[best] -= 1.0;
    given++;
  end

  // Raise sensitive domains to the minimum at the cost of the largest
  for (int unsigned index = 0; index < hv_count; index++) begin
    while (hv_target[index] < HvMinPartition) begin
      int largest;
      largest = -1;
      for (int unsigned other = 0; other < hv_count; other++)
      if (largest < 0 || hv_target[other] > hv_target[largest]) largest = other;
      hv_target[largest]--;
      hv_target[index]++;
    end
  end

  // Limit the loss of one step
  for (int unsigned index = 0; index < hv_count; index++) begin
    hv_delta[index] = int'(hv_target[index]) - int'(hv_size[index]);
    if (hv_delta[index] < -int'(HvMaxLoss)) hv_delta[index] = -int'(HvMaxLoss);
  end
endfunction

// One resize step: read the snapshots, plan, and move blocks within the budgets
task automatic hv_step();
  int loss[HvMaxDomains];
  int gain[HvMaxDomains];
  logic [31:0] value;
  bit error;

  hv_steps++;
  hv_moves.delete();
  for (int unsigned index = 0; index < hv_count; index++) begin
    read_snapshot(hv_id[index], hv_snap[index]);
    reg_read(reg_budget(hv_id[index]), value, error);
    hv_budget[index] = reg_field(value, RL_LLC_BUDGET_UNITS_MASK, RL_LLC_BUDGET_UNITS_SHIFT);
    hv_spent[index] = 0;
  end
  hv_plan();
  for (int unsigned index = 0; index < hv_count; index++) begin
    tb_info($sformatf(
            "driver step %0d: domain %0d accesses %0d misses %0d, k %0.1f b %0.1f, %s, size %0d target %0d delta %0d budget %0d",
            hv_steps,
            hv_id[index],
            hv_snap[index][RL_LLC_SNAP_ALL_ACCESSES],
            hv_snap[index][RL_LLC_SNAP_ALL_MISSES],
            hv_k[index],
            hv_b[index],
            hv_sensitive[index] ? "sensitive" : "insensitive",
            hv_size[index],
            hv_target[index],
            hv_delta[index],
            hv_budget[index]
            ));
    loss[index] = hv_delta[index] < 0 ? -hv_delta[index] : 0;
    gain[index] = hv_delta[index] > 0 ? hv_delta[index] : 0;
    hv_done_delta[index] = 0;
  end

  // Pair the largest remaining loss with the largest remaining gain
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
          hv_budget[index] - hv_spent[index] >= hv_donor_cost(index)) &&
          (donor < 0 || loss[index] > loss[donor]))
        donor = index;
      if (gain[index] > 0 && (receiver < 0 || gain[index] > gain[receiver])) receiver = index;
    end
    if (donor < 0 || receiver < 0) break;
    hv_donate(donor, receiver, chunk, column, ok);
    if (!ok) begin
      loss[donor] = 0;
      continue;
    end
    loss[donor]--;
    gain[receiver]--;
    hv_done_delta[donor]--;
    hv_done_delta[receiver]++;
  end
endtask
