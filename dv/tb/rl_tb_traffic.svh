// Traffic generators for the random and throughput tests

localparam int unsigned MixRandom = 0;
localparam int unsigned MixAllHit = 1;
localparam int unsigned MixMiss = 2;
localparam int unsigned MixReadOnly = 3;
localparam int unsigned MixMixed = 4;

rl_tb_rng traffic_rng;
bit read_only_done[line_addr_t];
bit traffic_skip[int unsigned];
int unsigned all_hit_lines = 4;

// Chunks of each array that setup_partitions gives each domain
int unsigned partition_chunks = 2;

function automatic int unsigned domain_index(int unsigned core);
  return core % traffic_domains;
endfunction

function automatic void traffic_step();
  foreach (cores[core]) begin
    if (traffic_issued >= traffic_limit) return;
    if (traffic_skip.exists(core) || !traffic_rng.chance(traffic_percent)) continue;
    case (traffic_mix)
      MixAllHit: traffic_all_hit(core);
      MixMiss: traffic_miss(core);
      MixReadOnly: traffic_read_only(core);
      MixMixed: begin
        if (core % 2 == 0) traffic_all_hit(core);
        else traffic_miss(core);
      end
      default: traffic_random(core);
    endcase
  end
endfunction

// Reads, upgrades, write-backs, silent drops and stores on a shared pool
function automatic void traffic_random(int unsigned core);
  rl_tb_core   l2;
  line_addr_t  addr;
  int unsigned pick;
  int unsigned index;

  l2 = cores[core];
  index = domain_index(core);
  pick = traffic_rng.below(100);
  if (pick < 45) begin
    addr = traffic_pool[index][traffic_rng.below(traffic_pool[index].size())];
    if (l2.issue(traffic_rng.chance(60) ? ReqRdShared : ReqRdUnique, addr) >= 0) traffic_issued++;
  end else if (pick < 58) begin
    if (l2.pick_line(MesiS, addr) && l2.issue(ReqUpgrade, addr) >= 0) traffic_issued++;
  end else if (pick < 76) begin
    if (l2.pick_line(MesiM, addr) && l2.issue(ReqWriteback, addr) >= 0) traffic_issued++;
  end else if (pick < 90) begin
    if (l2.pick_line(MesiS, addr)) void'(l2.drop(addr));
    else if (l2.pick_line(MesiE, addr)) void'(l2.drop(addr));
  end else begin
    if (l2.pick_line(MesiE, addr)) void'(l2.store(addr));
  end
endfunction

// Each core works on its own lines, which stay in the LLC: it reads a line
// that it does not hold, or writes back one that it holds modified
function automatic void traffic_all_hit(int unsigned core);
  rl_tb_core  l2;
  line_addr_t addr;

  l2 = cores[core];
  if (l2.pick_line(MesiE, addr)) void'(l2.store(addr));
  if (l2.pick_line(MesiM, addr)) begin
    if (l2.issue(ReqWriteback, addr) >= 0) traffic_issued++;
    return;
  end
  for (int unsigned index = 0; index < all_hit_lines; index++) begin
    addr = own_line(core, index);
    if (l2.can_issue(ReqRdUnique, addr)) begin
      void'(l2.issue(traffic_rng.chance(50) ? ReqRdShared : ReqRdUnique, addr));
      traffic_issued++;
      return;
    end
  end
endfunction

// Reads of the core's own lines, dropped again at once
function automatic void traffic_read_only(int unsigned core);
  rl_tb_core   l2;
  line_addr_t  addr;
  int unsigned count;

  l2 = cores[core];
  count = all_hit_lines;
  for (int unsigned index = 0; index < count; index++) begin
    addr = own_line(core, index);
    if (read_only_done.exists(addr)) continue;
    if (l2.can_issue(ReqRdShared, addr)) begin
      void'(l2.issue(ReqRdShared, addr));
      read_only_done[addr] = 1'b1;
      traffic_issued++;
      return;
    end
  end
endfunction

// The core's own lines: one set each, so no two lines of a domain meet in a set
function automatic line_addr_t own_line(int unsigned core, int unsigned index);
  int unsigned rank;
  int unsigned set;
  rank = core / traffic_domains;
  set  = rank * all_hit_lines + index;
  return tb_addr(domain_index(core) + 1, (set / TbCfg.BlockSets) % partition_chunks,
                 set % TbCfg.BlockSets, 1);
endfunction

// Clean reads of lines never read before, dropped once granted
function automatic void traffic_miss(int unsigned core);
  rl_tb_core  l2;
  line_addr_t addr;

  l2 = cores[core];
  if (l2.pick_line(MesiE, addr)) void'(l2.drop(addr));
  if (l2.pick_line(MesiS, addr)) void'(l2.drop(addr));
  addr = tb_addr(
      domain_index(
          core
      ) + 1,
      traffic_fresh % 4,
      (traffic_fresh / 4) % TbCfg.BlockSets,
      100 + traffic_fresh / 64
  );
  if (l2.issue(ReqRdShared, addr) >= 0) begin
    traffic_fresh++;
    traffic_issued++;
  end
endfunction

// Fill each domain's pool with lines that meet in few sets
function automatic void make_pool(int unsigned domains, int unsigned lines);
  traffic_domains = domains;
  for (int unsigned index = 0; index < domains; index++) begin
    traffic_pool[index].delete();
    for (int unsigned line = 0; line < lines; line++) begin
      traffic_pool[index].push_back(tb_addr(index + 1, line % 4, (line / 4) % 8, line / 32));
    end
  end
endfunction
