// Reference model of per-domain lines and their holders

typedef class rl_tb_core;

class rl_tb_model;
  rl_tb_core cores[$];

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
  endfunction

  function void mark_lost(line_addr_t addr);
    lost[addr] = 1'b1;
  endfunction

  function void note_snoop(line_addr_t addr);
    last_snoop[addr] = tb_cycle;
    snoops_seen++;
  endfunction

  function void note_mem_read(line_addr_t addr);
    last_mem_read[addr] = tb_cycle;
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

    what = $sformatf("core %0d %s %s", core, req_str(op), addr_str(addr));
    grants_checked++;

    if (poison) tb_error($sformatf("%s: poisoned data without an injected error", what));

    if (!line_decode(data, got_addr, got_version)) begin
      tb_error($sformatf("%s: data matches no line value", what));
    end else if (got_addr != addr) begin
      tb_error($sformatf("%s: data of line %s returned", what, addr_str(got_addr)));
    end else if (!lost.exists(addr) && got_version != latest_of(addr)) begin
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
  function void check_holders(int unsigned core, line_addr_t addr, mesi_e state, string what);
    mesi_e held;
    foreach (cores[index]) begin
      if (index == core) continue;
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
  endfunction
endclass
