// Reference model of per-domain logical caches and their holders

typedef class rl_tb_core;
typedef class rl_tb_model;

// The register port hook reaches the model through this handle
rl_tb_model tb_model;

typedef struct {
  bit          valid;
  int unsigned group;
  int unsigned chunk;
} model_map_t;

typedef struct {
  cmd_kind_e   kind;
  bit          sf;
  bit          free_src;
  int unsigned domain;
  int unsigned new_owner;
  int unsigned group;
  int unsigned src_chunk;
  int unsigned src_column;
  int unsigned lchunk;
  int unsigned dst_chunk;
  int unsigned dst_column;
} model_cmd_t;

// Replacement accounting of one domain in one physical LLC set
typedef struct {
  int unsigned free_ways;
  int unsigned placements;
  int unsigned victims;
} model_set_t;

// Lines seen resident without a placement between two hits
typedef struct {
  longint unsigned from;
  longint unsigned to;
} model_stay_t;

// A memory fill or RD_SHARED snoop data that its tracker's pass has yet to place
typedef struct {
  line_addr_t      addr;
  int unsigned     domain;
  bit              fill;
  bit              ready;
  bit              keep;
  bit              passed;
  int unsigned     epoch;
  longint unsigned shown;
} model_landing_t;

// What the model learns about a request between its issue and completion
typedef struct {
  int unsigned     domain;
  line_addr_t      addr;
  int unsigned     group;
  bit              grouped;
  bit              refused;
  longint unsigned first_issue;
  bit              mem_read;
  bit              snooped;
  bit              hit;
} model_txn_t;

class rl_tb_model;
  rl_tb_core cores[$];

  // Tables as written through the register port and changed by commands
  int unsigned cam[int unsigned];
  model_map_t llc_map[int unsigned][int unsigned];
  model_map_t sf_map[int unsigned][int unsigned];
  int unsigned llc_owner[int unsigned][int unsigned];
  int unsigned sf_owner[int unsigned][int unsigned];
  logic [31:0] tbl_index;
  logic [31:0] cmd_src;
  logic [31:0] cmd_dst;
  model_cmd_t cmds[int unsigned];
  int unsigned cmd_tag;
  int unsigned cmd_open[int unsigned];
  longint unsigned cmd_done_at[int unsigned];
  longint unsigned table_changed[int unsigned];
  int unsigned commands_applied;

  // Logical cache of each domain: lines that may be in its LLC blocks, dirty
  // lines that must be there, and per physical set the replacement accounting
  bit maybe_llc[int unsigned][line_addr_t];
  int unsigned dirty_llc[int unsigned][line_addr_t];
  model_set_t sets[int unsigned][int unsigned];
  model_stay_t stays[int unsigned][line_addr_t];
  longint unsigned last_hit[int unsigned][line_addr_t];
  longint unsigned last_place[int unsigned][line_addr_t];

  // Fills that the LLC must keep, with the replacement epoch of their set when their pass
  // placed them. An epoch ends with each placing pass that could evict a valid line of the set.
  int unsigned kept_fill[int unsigned][line_addr_t];
  int unsigned set_epoch[int unsigned][int unsigned];

  // Lines on their way to the LLC, by the transaction that brought them, and the
  // last cycle in which the observation port showed an LLC block closed
  model_landing_t landings[int unsigned][$];
  longint unsigned llc_closed_at;
  bit mem_error[line_addr_t];

  // Domain of the filter entry through which each core got each line
  int unsigned listed[int unsigned][line_addr_t];

  // Requests in flight, by core and transaction ID
  model_txn_t txns[int unsigned];
  req_op_e txn_ops[int unsigned];

  // Profile counts since the last mark: accesses, sure misses, possible misses
  int unsigned prof_access[int unsigned][5];
  int unsigned prof_miss[int unsigned][5];
  int unsigned prof_maybe[int unsigned][5];

  // Requests of each line in arrival order, and grants whose CompAck is due
  int unsigned arrivals[line_addr_t][$];
  bit ack_open[line_addr_t];
  int unsigned orders_checked;

  // Quiet cycles, for the capacity check of dirty lines
  int unsigned quiet_cycles;
  bit quiet_checked;
  bit mem_busy;

  // Knobs: error injection makes some ways unusable, which the model cannot see
  bit check_capacity;
  bit check_victims;
  bit check_fills;
  longint unsigned command_grace;

  int unsigned hits_checked;
  int unsigned victims_checked;
  int unsigned snoops_checked;
  int unsigned capacity_checks;
  int unsigned fills_kept;
  int unsigned landings_placed;
  int unsigned passes_again;
  int unsigned fills_checked;

  // Line versions: the newest one written anywhere, and the one in memory
  int unsigned latest[line_addr_t];
  int unsigned mem_version[line_addr_t];

  // Lines whose newest value was dropped on purpose (error completions)
  bit lost[line_addr_t];

  // Last snoop and last memory read of each line, for the hit monitor
  longint unsigned last_snoop[line_addr_t];
  longint unsigned last_mem_read[line_addr_t];
  longint unsigned last_closed;

  int unsigned grants_checked;
  int unsigned mem_writes_checked;
  int unsigned snoops_seen;

  function new();
    tb_model = this;
    check_capacity = 1'b1;
    check_victims = 1'b1;
    check_fills = 1'b1;
    command_grace = 20000;
  endfunction

  function int unsigned latest_of(line_addr_t addr);
    return latest.exists(addr) ? latest[addr] : 0;
  endfunction

  function int unsigned mem_version_of(line_addr_t addr);
    return mem_version.exists(addr) ? mem_version[addr] : 0;
  endfunction

  function int unsigned new_version(line_addr_t addr);
    int unsigned version;
    version = latest_of(addr) + 1;
    latest[addr] = version;
    return version;
  endfunction

  // A reset drops every cached copy, so each line is again what memory holds
  function void after_reset(const ref line_t mem[line_addr_t]);
    line_addr_t  got_addr;
    int unsigned got_version;
    foreach (latest[addr]) begin
      if (mem.exists(addr) && line_decode(mem[addr], got_addr, got_version))
        latest[addr] = got_version;
      else latest[addr] = 0;
      mem_version[addr] = latest[addr];
    end
    last_snoop.delete();
    last_mem_read.delete();
    last_closed = 0;
    cam.delete();
    llc_map.delete();
    sf_map.delete();
    llc_owner.delete();
    sf_owner.delete();
    tbl_index = '0;
    cmd_src = '0;
    cmd_dst = '0;
    cmds.delete();
    cmd_tag = 0;
    cmd_open.delete();
    cmd_done_at.delete();
    table_changed.delete();
    maybe_llc.delete();
    dirty_llc.delete();
    sets.delete();
    stays.delete();
    last_hit.delete();
    last_place.delete();
    kept_fill.delete();
    landings.delete();
    llc_closed_at = 0;
    set_epoch.delete();
    mem_error.delete();
    listed.delete();
    txns.delete();
    txn_ops.delete();
    arrivals.delete();
    ack_open.delete();
    quiet_cycles = 0;
    quiet_checked = 1'b1;
  endfunction

  function void mark_lost(line_addr_t addr);
    lost[addr] = 1'b1;
  endfunction

  function void note_snoop(line_addr_t addr);
    last_snoop[addr] = tb_cycle;
    snoops_seen++;
  endfunction

  // A first pass is a plain hit if nothing else touched its line since issue
  function bit disturbed_since(line_addr_t addr, longint unsigned since);
    if (last_snoop.exists(addr) && last_snoop[addr] >= since) return 1'b1;
    if (last_mem_read.exists(addr) && last_mem_read[addr] >= since) return 1'b1;
    if (last_closed >= since && last_closed != 0) return 1'b1;
    return 1'b0;
  endfunction

  // Check the data, state and holders of a grant that carries a line
  function void check_grant(int unsigned core, req_op_e op, line_addr_t addr, line_t data,
                            mesi_e state, bit poison);
    line_addr_t got_addr;
    int unsigned got_version;
    string what;
    bit foreign;

    what = $sformatf("core %0d %s %s", core, req_str(op), addr_str(addr));
    grants_checked++;

    // A domain that reads another domain's line sees only its own partition
    // and memory, so any value that the line has had is correct for it
    foreign = addr[36+:6] != '0 && int'(addr[36+:6]) != int'(cores[core].domain);

    if (poison) tb_error($sformatf("%s: poisoned data without an injected error", what));

    if (!line_decode(data, got_addr, got_version)) begin
      tb_error($sformatf("%s: data matches no line value", what));
    end else if (got_addr != addr) begin
      tb_error($sformatf("%s: data of line %s returned", what, addr_str(got_addr)));
    end else if (foreign && got_version > latest_of(addr)) begin
      tb_error($sformatf("%s: version %0d was never written", what, got_version));
    end else if (!foreign && !lost.exists(addr) && got_version != latest_of(addr)) begin
      tb_error(
          $sformatf(
          "%s: stale data, version %0d where %0d is the latest", what, got_version, latest_of(addr)
          ));
    end

    case (op)
      ReqRdShared: begin
        if (state != MesiS && state != MesiE)
          tb_error($sformatf("%s: granted %s, expected S or E", what, mesi_str(state)));
      end
      default: begin
        if (state != MesiM)
          tb_error($sformatf("%s: granted %s, expected M", what, mesi_str(state)));
      end
    endcase

    check_holders(core, addr, state, what);
  endfunction

  // Single writer or many readers, across every private cache
  // Coherence is kept per domain, so holders through another domain's filter do not count
  function void check_holders(int unsigned core, line_addr_t addr, mesi_e state, string what);
    mesi_e held;
    int unsigned domain;
    domain = int'(cores[core].domain);
    foreach (cores[index]) begin
      if (index == core) continue;
      if (listed.exists(index) && listed[index].exists(addr) && listed[index][addr] != domain)
        continue;
      held = cores[index].holds(addr);
      if ((state == MesiE || state == MesiM) && held != MesiI)
        tb_error(
            $sformatf(
            "%s: granted %s while core %0d holds %s", what, mesi_str(state), index, mesi_str(held)
            ));
      else if (state == MesiS && (held == MesiE || held == MesiM))
        tb_error($sformatf("%s: granted S while core %0d holds %s", what, index, mesi_str(held)));
    end
  endfunction

  // A memory write may never take a line back to an older value
  function void check_mem_write(line_addr_t addr, line_t data);
    line_addr_t  got_addr;
    int unsigned got_version;
    mem_writes_checked++;
    if (!line_decode(data, got_addr, got_version)) begin
      tb_error($sformatf("memory write %s: data matches no line value", addr_str(addr)));
      return;
    end
    if (got_addr != addr) begin
      tb_error($sformatf("memory write %s: carries line %s", addr_str(addr), addr_str(got_addr)));
      return;
    end
    if (!lost.exists(addr) && got_version < mem_version_of(addr))
      tb_error($sformatf(
               "memory write %s: version %0d over newer %0d",
               addr_str(
                   addr
               ),
               got_version,
               mem_version_of(
                   addr
               )
               ));
    if (got_version > latest_of(addr))
      tb_error($sformatf(
               "memory write %s: version %0d was never written", addr_str(addr), got_version));
    mem_version[addr] = got_version;
    note_victim(addr, got_version);
  endfunction
  // Address fields of the LLC and the filter
  function int unsigned llc_lchunk(line_addr_t addr);
    return int'(addr[OffsetBits+:LlcChunkBits]);
  endfunction

  function int unsigned sf_lchunk(line_addr_t addr);
    return int'(addr[OffsetBits+:SfChunkBits]);
  endfunction

  function int unsigned set_offset(line_addr_t addr);
    return int'(addr[OffsetBits-1:0]);
  endfunction

  function int unsigned txn_key(int unsigned core, int unsigned txn);
    return core * 256 + txn;
  endfunction

  function bit slot_of(int unsigned domain, output int unsigned slot);
    foreach (cam[index]) begin
      if (cam[index] == domain) begin
        slot = index;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function int unsigned llc_columns(int unsigned domain, int unsigned chunk);
    int unsigned count;
    count = 0;
    for (int unsigned column = 0; column < NumColumns; column++)
      if (llc_owner.exists(chunk) && llc_owner[chunk].exists(column) &&
          llc_owner[chunk][column] == domain)
        count++;
    return count;
  endfunction

  function int unsigned sf_columns(int unsigned domain, int unsigned chunk);
    int unsigned count;
    count = 0;
    for (int unsigned column = 0; column < NumColumns; column++)
      if (sf_owner.exists(chunk) && sf_owner[chunk].exists(column) &&
          sf_owner[chunk][column] == domain)
        count++;
    return count;
  endfunction

  function model_map_t llc_entry(int unsigned slot, int unsigned lchunk);
    model_map_t entry;
    entry = '{valid: 1'b0, group: 0, chunk: 0};
    if (llc_map.exists(slot) && llc_map[slot].exists(lchunk)) entry = llc_map[slot][lchunk];
    return entry;
  endfunction

  function model_map_t sf_entry(int unsigned slot, int unsigned lchunk);
    model_map_t entry;
    entry = '{valid: 1'b0, group: 0, chunk: 0};
    if (sf_map.exists(slot) && sf_map[slot].exists(lchunk)) entry = sf_map[slot][lchunk];
    return entry;
  endfunction

  // Physical LLC set of a domain's line, if the domain is resident and mapped
  function bit llc_set_of(int unsigned domain, line_addr_t addr, output int unsigned set);
    int unsigned slot;
    model_map_t  entry;
    if (!slot_of(domain, slot)) return 1'b0;
    entry = llc_entry(slot, llc_lchunk(addr));
    if (!entry.valid) return 1'b0;
    set = entry.chunk * TbCfg.BlockSets + set_offset(addr);
    return 1'b1;
  endfunction

  function int unsigned set_ways(int unsigned domain, int unsigned set);
    return llc_columns(domain, set / TbCfg.BlockSets) * TbCfg.ColumnWays;
  endfunction

  // The partitioning errors, as the tables give them
  function bit refused_by_tables(int unsigned domain, line_addr_t addr, output string why);
    int unsigned slot;
    model_map_t  llc;
    model_map_t  sf;
    if (domain >= NumDomains || !slot_of(domain, slot)) begin
      why = "the domain has no resident slot";
      return 1'b1;
    end
    llc = llc_entry(slot, llc_lchunk(addr));
    sf  = sf_entry(slot, sf_lchunk(addr));
    if (!llc.valid || !sf.valid) begin
      why = "its map entry is invalid";
      return 1'b1;
    end
    if (llc_columns(domain, llc.chunk) == 0 || sf_columns(domain, sf.chunk) == 0) begin
      why = "it owns no column of the mapped chunk";
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Tables are settled for a domain when no command of it is open and no
  // table of it changed shortly before the request looked them up
  function bit settled(int unsigned domain, longint unsigned since);
    if (cmd_open.exists(domain) && cmd_open[domain] > 0) return 1'b0;
    if (table_changed.exists(domain) && table_changed[domain] + 16 >= since) return 1'b0;
    if (cmd_done_at.exists(domain) && cmd_done_at[domain] + 16 >= since) return 1'b0;
    return 1'b1;
  endfunction

  function bit command_near(int unsigned domain);
    if (cmd_open.exists(domain) && cmd_open[domain] > 0) return 1'b1;
    return cmd_done_at.exists(domain) && tb_cycle < cmd_done_at[domain] + command_grace;
  endfunction

  function void touch_domain(int unsigned domain);
    table_changed[domain] = tb_cycle;
    stays.delete(domain);
    last_hit.delete(domain);
    kept_fill.delete(domain);
    foreach (landings[key])
      for (int index = 0; index < landings[key].size(); index++)
        if (landings[key][index].domain == domain) landings[key][index].keep = 1'b0;
  endfunction

  function void add_free_ways(int unsigned domain, int unsigned chunk, int signed ways);
    for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++) begin
      int unsigned set;
      set = chunk * TbCfg.BlockSets + offset;
      if (!sets.exists(domain) || !sets[domain].exists(set))
        sets[domain][set] = '{free_ways: 0, placements: 0, victims: 0};
      if (ways < 0 && sets[domain][set].free_ways < -ways) sets[domain][set].free_ways = 0;
      else sets[domain][set].free_ways = int'(sets[domain][set].free_ways) + ways;
    end
  endfunction

  // A migration leaves the replacement state of both chunks unknown
  function void forget_chunk(int unsigned domain, int unsigned chunk);
    if (!sets.exists(domain)) return;
    for (int unsigned offset = 0; offset < TbCfg.BlockSets; offset++)
      sets[domain].delete(chunk * TbCfg.BlockSets + offset);
  endfunction

  // Register port hook: every completed access, with its response
  function void on_register(bit write, logic [ApbAddrWidth-1:0] addr, logic [31:0] wdata,
                            logic [31:0] rdata, bit slverr);
    if (slverr) begin
      if (write) on_refused_write(addr, wdata);
      return;
    end
    if (write) begin
      case (addr)
        RegTblIndex: tbl_index = wdata;
        RegTblData: apply_table(tbl_index, wdata);
        RegCmdSrc: cmd_src = wdata;
        RegCmdDst: cmd_dst = wdata;
        RegCmdCtrl: push_command(wdata);
        default: ;
      endcase
    end else if (addr == RegCmdResult && rdata[31]) begin
      take_result(rdata);
    end
  endfunction

  // A TBL_INDEX write whose read the table refused keeps the new index, while one with a SEL
  // past the tables changes nothing. An owner write that the table refused for an occupied
  // block still closed the block for a frame, so the owner's fills in flight may be dropped.
  function void on_refused_write(logic [ApbAddrWidth-1:0] addr, logic [31:0] wdata);
    int unsigned chunk;
    int unsigned column;
    if (addr == RegTblIndex && wdata[2:0] <= 3'(TblSfOwner)) tbl_index = wdata;
    if (addr != RegTblData) return;
    chunk  = int'(tbl_index[14:8]);
    column = int'(tbl_index[17:16]);
    case (tbl_sel_e'(tbl_index[2:0]))
      TblLlcOwner:
      if (llc_owner.exists(chunk) && llc_owner[chunk].exists(column))
        touch_domain(llc_owner[chunk][column]);
      TblSfOwner:
      if (sf_owner.exists(chunk) && sf_owner[chunk].exists(column))
        touch_domain(sf_owner[chunk][column]);
      default: ;
    endcase
  endfunction

  function void apply_table(logic [31:0] index, logic [31:0] data);
    int unsigned slot;
    int unsigned entry;
    int unsigned column;
    model_map_t  map_entry;

    slot = int'(index[7:4]);
    entry = int'(index[14:8]);
    column = int'(index[17:16]);
    map_entry = '{valid: data[9], group: int'(data[8:7]), chunk: int'(data[6:0])};
    case (tbl_sel_e'(index[2:0]))
      TblCam: begin
        if (cam.exists(slot)) touch_domain(cam[slot]);
        if (data[6]) begin
          cam[slot] = int'(data[5:0]);
          touch_domain(cam[slot]);
        end else cam.delete(slot);
      end
      TblLlcMap: begin
        llc_map[slot][entry] = map_entry;
        if (cam.exists(slot)) touch_domain(cam[slot]);
      end
      TblSfMap: begin
        sf_map[slot][entry] = map_entry;
        if (cam.exists(slot)) touch_domain(cam[slot]);
      end
      TblLlcOwner: begin
        set_llc_owner(entry, column, data[6], int'(data[5:0]), 1'b1);
      end
      TblSfOwner: begin
        if (sf_owner.exists(entry) && sf_owner[entry].exists(column))
          touch_domain(sf_owner[entry][column]);
        if (data[6]) sf_owner[entry].delete(column);
        else begin
          sf_owner[entry][column] = int'(data[5:0]);
          touch_domain(sf_owner[entry][column]);
        end
      end
      default: ;
    endcase
  endfunction

  // An owner change hands over an empty block, so its ways are known to be free
  function void set_llc_owner(int unsigned chunk, int unsigned column, bit free, int unsigned domain,
                              bit empty);
    if (llc_owner.exists(chunk) && llc_owner[chunk].exists(column)) begin
      touch_domain(llc_owner[chunk][column]);
      add_free_ways(llc_owner[chunk][column], chunk, -int'(TbCfg.ColumnWays));
    end
    if (free) llc_owner[chunk].delete(column);
    else begin
      llc_owner[chunk][column] = domain;
      touch_domain(domain);
      if (empty) add_free_ways(domain, chunk, int'(TbCfg.ColumnWays));
    end
  endfunction

  function void push_command(logic [31:0] ctrl);
    model_cmd_t command;
    command.kind = cmd_kind_e'(ctrl[1:0]);
    command.sf = ctrl[2];
    command.free_src = ctrl[3];
    command.domain = int'(ctrl[13:8]);
    command.new_owner = int'(ctrl[21:16]);
    command.group = int'(ctrl[25:24]);
    command.src_chunk = int'(cmd_src[6:0]);
    command.src_column = int'(cmd_src[9:8]);
    command.lchunk = int'(cmd_src[22:16]);
    command.dst_chunk = int'(cmd_dst[6:0]);
    command.dst_column = int'(cmd_dst[9:8]);
    cmds[cmd_tag] = command;
    cmd_open[command.domain] = cmd_open.exists(command.domain) ? cmd_open[command.domain] + 1 : 1;
    cmd_tag = (cmd_tag + 1) % 256;
  endfunction

  function void take_result(logic [31:0] result);
    int unsigned tag;
    model_cmd_t  command;
    tag = int'(result[23:16]);
    if (!cmds.exists(tag)) begin
      tb_error($sformatf("command result with tag %0d that no push gave", tag));
      return;
    end
    command = cmds[tag];
    cmds.delete(tag);
    if (int'(result[13:8]) != command.domain || int'(result[5:4]) != int'(command.kind))
      tb_error($sformatf(
               "command result tag %0d: kind %0d domain %0d, pushed kind %0d domain %0d",
               tag,
               result[5:4],
               result[13:8],
               command.kind,
               command.domain
               ));
    if (cmd_open[command.domain] > 0) cmd_open[command.domain]--;
    cmd_done_at[command.domain] = tb_cycle;
    if (result[2:0] == CmdOk) apply_command(command);
  endfunction

  // Commit of a command: owners, map entry, and what the domain may still hold
  function void apply_command(model_cmd_t command);
    int unsigned slot;
    int unsigned domain;
    domain = command.domain;
    commands_applied++;
    touch_domain(domain);
    if (command.kind == CmdFlushDomain) begin
      foreach (llc_owner[chunk]) begin
        for (int unsigned column = 0; column < NumColumns; column++)
          if (llc_owner[chunk].exists(column) && llc_owner[chunk][column] == domain)
            llc_owner[chunk].delete(column);
      end
      foreach (sf_owner[chunk]) begin
        for (int unsigned column = 0; column < NumColumns; column++)
          if (sf_owner[chunk].exists(column) && sf_owner[chunk][column] == domain)
            sf_owner[chunk].delete(column);
      end
      if (slot_of(domain, slot)) cam.delete(slot);
      maybe_llc.delete(domain);
      dirty_llc.delete(domain);
      sets.delete(domain);
      return;
    end

    if (command.sf) begin
      if (command.kind == CmdMigrateRelease) begin
        sf_owner[command.src_chunk].delete(command.src_column);
        if (!command.free_src) sf_owner[command.src_chunk][command.src_column] = command.new_owner;
      end
      if (slot_of(domain, slot))
        sf_map[slot][command.lchunk] = '{valid: 1'b1, group: command.group,
                                          chunk: command.dst_chunk};
      return;
    end

    forget_chunk(domain, command.src_chunk);
    forget_chunk(domain, command.dst_chunk);
    if (command.kind == CmdMigrateRelease) begin
      llc_owner[command.src_chunk].delete(command.src_column);
      if (!command.free_src) begin
        llc_owner[command.src_chunk][command.src_column] = command.new_owner;
        touch_domain(command.new_owner);
        add_free_ways(command.new_owner, command.src_chunk, int'(TbCfg.ColumnWays));
      end
    end
    if (slot_of(domain, slot))
      llc_map[slot][command.lchunk] = '{valid: 1'b1, group: command.group,
                                         chunk: command.dst_chunk};
  endfunction

  // A line that a domain's operation may place in its LLC blocks
  function void expect_line(int unsigned domain, line_addr_t addr);
    maybe_llc[domain][addr] = 1'b1;
    last_place[domain][addr] = tb_cycle;
  endfunction

  // Count a placing pass in its physical set and return the set's epoch after it
  function int unsigned count_placement(int unsigned domain, line_addr_t addr);
    int unsigned set;
    if (!llc_set_of(domain, addr, set)) return 0;
    if (!sets.exists(domain) || !sets[domain].exists(set))
      sets[domain][set] = '{free_ways: 0, placements: 0, victims: 0};
    sets[domain][set].placements++;

    // Only a placement beyond the known free ways can evict a line
    if (!set_epoch.exists(domain) || !set_epoch[domain].exists(set)) set_epoch[domain][set] = 0;
    if (sets[domain][set].placements > sets[domain][set].free_ways) set_epoch[domain][set]++;
    return set_epoch[domain][set];
  endfunction

  // A write-back places its data in the pass that the observation port shows as its issue
  function void place(int unsigned domain, line_addr_t addr);
    expect_line(domain, addr);
    void'(count_placement(domain, addr));
  endfunction

  // Await the pass of a memory fill or of RD_SHARED snoop data
  function void await_landing(int unsigned key, int unsigned domain, line_addr_t addr, bit fill);
    expect_line(domain, addr);
    drop_landed(key);
    if (landings.exists(key))
      foreach (landings[key][index])
        if (landings[key][index].addr == addr && landings[key][index].fill == fill &&
            !landings[key][index].passed)
          return;

    // Snoop data is in hand, and a fill waits for its memory data
    landings[key].push_back('{addr: addr, domain: domain, fill: fill, ready: !fill, keep: 1'b0,
                              passed: 1'b0, epoch: 0, shown: 0});
  endfunction

  // Memory data of a line: only now can a fill pass of the line issue
  function void fill_ready(line_addr_t addr);
    foreach (landings[key])
      foreach (landings[key][index])
        if (landings[key][index].fill && landings[key][index].addr == addr)
          landings[key][index].ready = 1'b1;
  endfunction

  // Only a closed block turns a placing pass back. Drop the landings whose last pass
  // issued with every LLC block open and none closed since, well after the pass left
  // the pipeline.
  function void drop_landed(int unsigned key);
    if (!landings.exists(key)) return;
    for (int index = landings[key].size() - 1; index >= 0; index--)
      if (landings[key][index].passed && llc_closed_at < landings[key][index].shown &&
          tb_cycle > landings[key][index].shown + 16)
        landings[key].delete(index);
    if (landings[key].size() == 0) landings.delete(key);
  endfunction

  // A tracker holds its line until its fill or snoop data is placed, so the
  // next request of the line to issue shows that every landing of it is over
  function void end_landings(line_addr_t addr);
    int unsigned keys[$];
    foreach (landings[key]) keys.push_back(key);
    foreach (keys[position]) begin
      int unsigned key;
      key = keys[position];
      for (int index = landings[key].size() - 1; index >= 0; index--)
        if (landings[key][index].addr == addr) landings[key].delete(index);
      if (landings[key].size() == 0) landings.delete(key);
    end
  endfunction

  // Observation port, every cycle: closed blocks, and a fill or RD_SHARED snoop-data
  // pass entering the pipeline. The port shows no line, so a pass is matched to a landing
  // of its transaction ID whose data is in hand and which has not passed yet, that of the
  // request open under the ID first and then the oldest. Each landing counts one
  // placement, at its first pass.
  function void note_pass(obs_t obs);
    int unsigned key;
    int unsigned epoch;
    int          pick;
    bit          fill;
    if (obs.llc_any_closed) llc_closed_at = tb_cycle;
    if (!obs.issue_valid) return;
    if (obs.issue_kind == PopFill) fill = 1'b1;
    else if (obs.issue_kind == PopSnoopData && obs.issue_req == ReqRdShared) fill = 1'b0;
    else return;
    key = txn_key(int'(obs.issue_core), int'(obs.issue_txn));
    drop_landed(key);
    if (!landings.exists(key)) return;

    // Find the landing of this pass
    pick = -1;
    foreach (landings[key][index])
      if (landings[key][index].fill == fill && landings[key][index].ready &&
          !landings[key][index].passed) begin
        if (pick < 0) pick = index;
        if (txns.exists(key) && txns[key].addr == landings[key][index].addr) begin
          pick = index;
          break;
        end
      end

    // A pass that a closed block turned back is shown again when the block reopens. The
    // landing was counted at its first pass, so the repeat places nothing new and only
    // keeps the landing until its last pass is known to have placed.
    if (pick < 0) begin
      passes_again++;
      foreach (landings[key][index])
        if (landings[key][index].fill == fill && landings[key][index].passed &&
            llc_closed_at >= landings[key][index].shown)
          landings[key][index].shown = tb_cycle;
      return;
    end

    // Count the placement and date a kept fill
    landings_placed++;
    epoch = count_placement(landings[key][pick].domain, landings[key][pick].addr);
    landings[key][pick].shown  = tb_cycle;
    landings[key][pick].passed = 1'b1;
    landings[key][pick].epoch  = epoch;
    if (landings[key][pick].keep)
      kept_fill[landings[key][pick].domain][landings[key][pick].addr] = epoch;
  endfunction

  // Whether a memory fill of the request is still to issue its pass
  function bit fill_ahead(int unsigned core, int unsigned txn, line_addr_t addr);
    int unsigned key;
    key = txn_key(core, txn);
    if (!landings.exists(key)) return 1'b0;
    for (int index = 0; index < landings[key].size(); index++)
      if (landings[key][index].fill && landings[key][index].addr == addr &&
          !landings[key][index].passed)
        return 1'b1;
    return 1'b0;
  endfunction

  // A memory fill is kept unless its block was closed, its domain flushed or its read failed.
  // It then stays until a later placement in its set could have evicted it.
  function void note_fill_kept(int unsigned key);
    int unsigned domain;
    int unsigned set;
    line_addr_t  addr;
    domain = txns[key].domain;
    addr = txns[key].addr;
    if (!txns[key].mem_read || txns[key].snooped || txns[key].refused) return;
    if (txn_ops[key] == ReqWriteback || command_near(domain)) return;
    if (!settled(domain, txns[key].first_issue)) return;
    if (mem_error.exists(addr) && mem_error[addr]) return;
    if (!llc_set_of(domain, addr, set) || !landings.exists(key)) return;

    // The fill pass can come before or after the grant
    for (int index = 0; index < landings[key].size(); index++) begin
      if (!landings[key][index].fill || landings[key][index].addr != addr) continue;
      if (landings[key][index].keep) continue;
      landings[key][index].keep = 1'b1;
      fills_kept++;
      if (landings[key][index].passed) kept_fill[domain][addr] = landings[key][index].epoch;
    end
  endfunction

  function void note_mem_result(line_addr_t addr, bit error);
    mem_error[addr] = error;
    fill_ready(addr);
  endfunction

  // A memory read of a kept fill shows that the LLC dropped it
  function void check_fill_kept(int unsigned domain, line_addr_t addr);
    int unsigned set;
    if (!check_fills || !kept_fill.exists(domain) || !kept_fill[domain].exists(addr)) return;
    if (!llc_set_of(domain, addr, set) || command_near(domain)) return;
    fills_checked++;
    if (kept_fill[domain][addr] == set_epoch[domain][set])
      tb_error($sformatf(
               "domain %0d reads %s from memory again, but its fill was kept and no placement in physical set %0d could have evicted it since",
               domain, addr_str(addr), set));
    kept_fill[domain].delete(addr);
  endfunction

  // Core side: a request is open from its send to its completion
  function void open_txn(int unsigned core, int unsigned txn, req_op_e op, line_addr_t addr,
                         int unsigned domain);
    txns[txn_key(core, txn)] = '{
        domain: domain,
        addr: addr,
        group: 0,
        grouped: 1'b0,
        refused: 1'b0,
        first_issue: 0,
        mem_read: 1'b0,
        snooped: 1'b0,
        hit: 1'b0
    };
    txn_ops[txn_key(core, txn)] = op;
  endfunction

  // Observation port: a first pass of a core request enters the pipeline
  function void note_issue(obs_t obs);
    int unsigned key;
    int unsigned slot;
    model_map_t  entry;
    string       why;

    key = txn_key(int'(obs.issue_core), int'(obs.issue_txn));
    if (!txns.exists(key)) begin
      tb_error($sformatf(
               "issue of core %0d txn %0d, which has no request outstanding",
               obs.issue_core,
               obs.issue_txn
               ));
      return;
    end
    if (txns[key].domain < NumDomains && int'(obs.issue_domain) != txns[key].domain)
      tb_error($sformatf(
               "core %0d txn %0d issued for domain %0d, sent by domain %0d",
               obs.issue_core,
               obs.issue_txn,
               obs.issue_domain,
               txns[key].domain
               ));
    if (txns[key].first_issue == 0) txns[key].first_issue = tb_cycle;
    end_landings(txns[key].addr);
    txns[key].refused = refused_by_tables(txns[key].domain, txns[key].addr, why);
    if (!txns[key].grouped && slot_of(txns[key].domain, slot)) begin
      entry = llc_entry(slot, llc_lchunk(txns[key].addr));
      if (entry.valid) begin
        txns[key].group   = entry.group;
        txns[key].grouped = 1'b1;
      end
    end
    if (txn_ops[key] == ReqWriteback && !txns[key].refused)
      place(txns[key].domain, txns[key].addr);
  endfunction

  // A plain read hit: only a line that the domain itself placed can hit, and
  // the lines seen resident at one time never exceed the domain's ways
  function void note_hit(int unsigned core, int unsigned txn, line_addr_t addr,
                         longint unsigned issued);
    int unsigned key;
    int unsigned domain;
    int unsigned set;
    string       what;

    key = txn_key(core, txn);
    if (!txns.exists(key)) return;
    domain = txns[key].domain;
    txns[key].hit = 1'b1;
    hits_checked++;
    what = $sformatf("core %0d domain %0d read hit %s", core, domain, addr_str(addr));

    if (!maybe_llc.exists(domain) || !maybe_llc[domain].exists(addr)) begin
      string others;
      others = "";
      foreach (maybe_llc[other])
        if (maybe_llc[other].exists(addr)) others = {others, $sformatf(" %0d", other)};
      tb_error($sformatf("%s: the domain never placed the line (placed by domains:%s)", what,
                         others));
      return;
    end

    if (last_hit.exists(domain) && last_hit[domain].exists(addr) &&
        !(last_place[domain][addr] >= last_hit[domain][addr]))
      stays[domain][addr] = '{from: last_hit[domain][addr], to: issued};
    else stays[domain][addr] = '{from: issued, to: issued};
    last_hit[domain][addr] = issued;

    if (check_capacity && llc_set_of(domain, addr, set)) check_stays(domain, set, what);
  endfunction

  // Lines resident together in one set, from overlapping stays
  function void check_stays(int unsigned domain, int unsigned set, string what);
    model_stay_t all[line_addr_t];
    model_stay_t here[$];
    line_addr_t  lines[$];
    int unsigned other;
    int unsigned ways;

    all = stays[domain];
    foreach (all[line]) begin
      if (llc_set_of(domain, line, other) && other == set) begin
        here.push_back(all[line]);
        lines.push_back(line);
      end
    end
    ways = set_ways(domain, set);
    capacity_checks++;
    foreach (here[point]) begin
      int unsigned count;
      string names;
      count = 0;
      names = "";
      foreach (here[index]) begin
        if (here[index].from <= here[point].from && here[point].from <= here[index].to) begin
          count++;
          names = {names, " ", addr_str(lines[index])};
        end
      end
      if (count > ways) begin
        tb_error($sformatf(
                 "%s: %0d lines resident in physical set %0d at cycle %0d, the domain owns %0d ways there:%s",
                 what,
                 count,
                 set,
                 here[point].from,
                 ways,
                 names
                 ));
        return;
      end
    end
  endfunction

  // Memory read: only a read request that misses may cause one
  function void note_mem_read(line_addr_t addr);
    bit readers[int unsigned];
    int unsigned domain;
    last_mem_read[addr] = tb_cycle;
    foreach (txns[key]) begin
      if (txns[key].addr != addr || txn_ops[key] == ReqWriteback) continue;
      txns[key].mem_read = 1'b1;
      readers[txns[key].domain] = 1'b1;
    end
    if (readers.num() == 0)
      tb_error($sformatf("memory read of %s, which no request is reading", addr_str(addr)));

    // Only a read that one domain alone has open tells whose fill the LLC dropped
    if (readers.num() == 1 && readers.first(domain)) check_fill_kept(domain, addr);
    foreach (txns[key])
      if (txns[key].addr == addr && txn_ops[key] != ReqWriteback)
        await_landing(key, txns[key].domain, addr, 1'b1);
  endfunction

  // Snoops go only to cores that got the line through the same domain
  function void note_snoop_to(int unsigned core, snp_op_e op, line_addr_t addr);
    int unsigned domain;
    bit found;
    string seen;

    note_snoop(addr);
    snoops_checked++;
    foreach (txns[key]) begin
      if (txns[key].addr == addr && key / 256 != core && txn_ops[key] != ReqWriteback)
        txns[key].snooped = 1'b1;
    end
    if (!listed.exists(core) || !listed[core].exists(addr)) begin
      tb_error($sformatf("core %0d got %s %s for a line it was never granted", core, snp_str(op),
                         addr_str(addr)));
      return;
    end
    if (op == SnpBackInv) return;

    domain = listed[core][addr];
    found = 1'b0;
    seen = "";
    foreach (txns[key]) begin
      if (txns[key].addr != addr || key / 256 == core || txn_ops[key] == ReqWriteback) continue;
      seen = {seen, $sformatf(" core %0d domain %0d", key / 256, txns[key].domain)};
      if (txns[key].domain == domain) found = 1'b1;
    end
    if (!found)
      tb_error($sformatf(
               "core %0d got %s %s, granted to it in domain %0d, with no request of that domain open (open:%s)",
               core,
               snp_str(op),
               addr_str(addr),
               domain,
               seen
               ));
  endfunction

  // Dirty data that a core returns to a snoop
  function void note_snoop_data(int unsigned core, snp_op_e op, line_addr_t addr,
                                int unsigned version);
    if (op == SnpShared) begin
      // The data goes to the LLC partition of the domain whose filter listed the core
      if (!listed.exists(core) || !listed[core].exists(addr)) return;
      foreach (txns[key]) begin
        int unsigned domain;
        if (txns[key].addr != addr || key / 256 == core || txn_ops[key] == ReqWriteback) continue;
        domain = txns[key].domain;
        if (domain != listed[core][addr]) continue;
        await_landing(key, domain, addr, 1'b0);

        // Take the new version even while a command of the domain is near. The
        // snoop-data pass can wait out windows that write an older dirty copy of
        // the line to memory, and that write must not drop the line.
        dirty_llc[domain][addr] = version;
      end
    end else if (op == SnpBackInv && listed.exists(core) && listed[core].exists(addr)) begin
      // The LLC takes back-invalidation data only if it holds the line
      if (dirty_llc.exists(listed[core][addr])) dirty_llc[listed[core][addr]].delete(addr);
    end
  endfunction

  // A grant lists the core in the filter of the requesting domain
  function void note_grant(int unsigned core, int unsigned txn, mesi_e state);
    int unsigned key;
    key = txn_key(core, txn);
    if (!txns.exists(key)) return;
    listed[core][txns[key].addr] = txns[key].domain;
    note_fill_kept(key);

    // Whether the LLC keeps its copy under a modified grant is not specified
    if (state == MesiM && dirty_llc.exists(txns[key].domain))
      dirty_llc[txns[key].domain].delete(txns[key].addr);
  endfunction

  // The owner's write-back data is written into the LLC as dirty
  function void note_wb_done(int unsigned core, int unsigned txn, bit snooped,
                             int unsigned version);
    int unsigned key;
    key = txn_key(core, txn);
    if (!txns.exists(key) || snooped || txns[key].refused) return;

    // Take the version even while a command is near. A write-back that a window
    // turned back is placed after the commit, and the window may meanwhile write
    // an older dirty copy of the line to memory.
    dirty_llc[txns[key].domain][txns[key].addr] = version;
  endfunction

  // Completion: profile counts, and no service where the tables refuse
  function void note_complete(int unsigned core, int unsigned txn, bit error, bit with_data);
    int unsigned key;
    model_txn_t  record;
    string       why;
    key = txn_key(core, txn);
    if (!txns.exists(key)) return;
    record = txns[key];
    txns.delete(key);

    if (!error && record.first_issue == 0)
      tb_error($sformatf("core %0d txn %0d %s served without an issue on the observation port",
                         core, txn, addr_str(record.addr)));
    if (!error && settled(record.domain, record.first_issue) &&
        refused_by_tables(record.domain, record.addr, why))
      tb_error($sformatf(
               "core %0d domain %0d %s %s served although %s", core, record.domain,
               req_str(txn_ops[key]), addr_str(record.addr), why));
    if (!error) count_access(record, txn_ops[key]);
    txn_ops.delete(key);
  endfunction

  function void count_access(model_txn_t record, req_op_e op);
    int unsigned domain;
    int unsigned slots[$];
    domain = record.domain;
    if (!prof_access.exists(domain)) begin
      for (int index = 0; index < 5; index++) begin
        prof_access[domain][index] = 0;
        prof_miss[domain][index]   = 0;
        prof_maybe[domain][index]  = 0;
      end
    end
    slots.push_back(0);
    if (record.grouped) slots.push_back(record.group + 1);
    foreach (slots[index]) begin
      prof_access[domain][slots[index]]++;
      if (record.hit) continue;
      if (op != ReqWriteback && record.mem_read && !record.snooped) prof_miss[domain][slots[index]]++;
      else prof_maybe[domain][slots[index]]++;
    end
  endfunction

  function void profile_mark();
    prof_access.delete();
    prof_miss.delete();
    prof_maybe.delete();
  endfunction

  // A dirty LLC line written to memory leaves only by the domain's own
  // replacement, its own command, or a back-invalidation
  function void note_victim(line_addr_t addr, int unsigned version);
    int unsigned domains[$];
    foreach (dirty_llc[domain]) begin
      if (dirty_llc[domain].exists(addr) && dirty_llc[domain][addr] == version)
        domains.push_back(domain);
    end
    foreach (domains[index]) begin
      int unsigned domain;
      int unsigned set;
      bit open;
      domain = domains[index];
      dirty_llc[domain].delete(addr);
      open = 1'b0;
      foreach (txns[key]) if (txns[key].addr == addr && txns[key].domain == domain) open = 1'b1;
      if (!open) maybe_llc[domain].delete(addr);
      if (command_near(domain) || !llc_set_of(domain, addr, set)) continue;
      victims_checked++;
      if (!sets.exists(domain) || !sets[domain].exists(set))
        sets[domain][set] = '{free_ways: 0, placements: 0, victims: 0};
      sets[domain][set].victims++;
      if (check_victims && sets[domain][set].victims + sets[domain][set].free_ways >
          sets[domain][set].placements)
        tb_error($sformatf(
                 "memory write of domain %0d's dirty line %s: %0d victims from physical set %0d, where %0d placements into %0d free ways can evict at most %0d",
                 domain,
                 addr_str(addr),
                 sets[domain][set].victims,
                 set,
                 sets[domain][set].placements,
                 sets[domain][set].free_ways,
                 sets[domain][set].placements > sets[domain][set].free_ways ?
                     sets[domain][set].placements - sets[domain][set].free_ways : 0
                 ));
    end
  endfunction

  // Once the block is quiet, dirty lines of a domain in one set fit its ways
  function void step(bit quiet);
    if (!quiet) begin
      quiet_cycles  = 0;
      quiet_checked = 1'b0;
      return;
    end
    quiet_cycles++;
    if (quiet_cycles < 300 || quiet_checked) return;
    quiet_checked = 1'b1;
    if (check_capacity) check_dirty_capacity();
  endfunction

  function void check_dirty_capacity();
    foreach (dirty_llc[domain]) begin
      int unsigned count[int unsigned];
      int unsigned lines[line_addr_t];
      if (command_near(domain)) continue;
      lines = dirty_llc[domain];
      foreach (lines[line]) begin
        int unsigned set;
        if (!llc_set_of(domain, line, set)) continue;
        count[set] = count.exists(set) ? count[set] + 1 : 1;
      end
      capacity_checks++;
      foreach (count[set]) begin
        if (count[set] > set_ways(domain, set))
          tb_error($sformatf(
                   "domain %0d holds %0d dirty lines in physical set %0d, which gives it %0d ways",
                   domain,
                   count[set],
                   set,
                   set_ways(
                       domain, set
                   )
                   ));
      end
    end
  endfunction
  // Per-address order: requests of one line are answered in arrival order,
  // each after the previous grant's CompAck
  function void note_arrival(mesh_req_t flit);
    arrivals[flit.addr].push_back(txn_key(int'(flit.core), int'(flit.txn)));
  endfunction

  function void note_ack(line_addr_t addr);
    ack_open.delete(addr);
  endfunction

  // A write-back is pulled only after the order check of its line
  function void note_pull(int unsigned core, int unsigned txn);
    int unsigned key;
    line_addr_t  addr;
    key = txn_key(core, txn);
    if (!txns.exists(key)) return;
    addr = txns[key].addr;
    orders_checked++;
    if (arrivals.exists(addr) && arrivals[addr].size() > 0 && arrivals[addr][0] != key)
      tb_error($sformatf(
               "core %0d txn %0d WB_PULL %s: sent before core %0d txn %0d, which arrived first on the line",
               core,
               txn,
               addr_str(addr),
               arrivals[addr][0] / 256,
               arrivals[addr][0] % 256
               ));
    if (ack_open.exists(addr))
      tb_error($sformatf(
               "core %0d txn %0d WB_PULL %s: sent before the previous grant of the line had its CompAck",
               core,
               txn,
               addr_str(addr)
               ));
  endfunction

  function void note_response(int unsigned core, int unsigned txn, string kind, bit needs_ack);
    int unsigned key;
    line_addr_t  addr;
    string       what;

    key = txn_key(core, txn);
    if (!txns.exists(key)) return;
    addr = txns[key].addr;
    what = $sformatf("core %0d txn %0d %s %s", core, txn, kind, addr_str(addr));
    orders_checked++;
    if (!arrivals.exists(addr) || arrivals[addr].size() == 0) begin
      tb_error($sformatf("%s: answered before it arrived", what));
      return;
    end
    if (arrivals[addr][0] != key) begin
      tb_error($sformatf(
               "%s: answered before core %0d txn %0d, which arrived first on the line",
               what,
               arrivals[addr][0] / 256,
               arrivals[addr][0] % 256
               ));
      foreach (arrivals[addr][index]) begin
        if (arrivals[addr][index] == key) begin
          arrivals[addr].delete(index);
          break;
        end
      end
    end else begin
      void'(arrivals[addr].pop_front());
    end
    if (ack_open.exists(addr))
      tb_error($sformatf("%s: answered before the previous grant of the line had its CompAck",
                         what));
    if (needs_ack) ack_open[addr] = 1'b1;
  endfunction
endclass
