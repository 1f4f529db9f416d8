// Behavioural private L2 of one core

typedef struct {
  mesi_e       state;
  int unsigned version;
} cache_line_t;

typedef struct {
  int unsigned version;
  bit          snooped;
  bit          pulled;
  home_id_t    pull_id;
} wb_entry_t;

typedef struct {
  int unsigned     uid;
  req_op_e         op;
  line_addr_t      addr;
  bit              beat0;
  beat_t           data0;
  mesi_e           state0;
  longint unsigned start;
} core_txn_t;

typedef struct {
  int unsigned     uid;
  int unsigned     txn;
  req_op_e         op;
  line_addr_t      addr;
  bit              error;
  bit              with_data;
  mesi_e           state;
  longint unsigned start;
  longint unsigned cycle;
} core_done_t;

typedef struct {
  mesh_cmp_in_t flit;
  line_addr_t   addr;
  bit           is_ack;
} core_rsp_t;

typedef struct {
  home_id_t home_id;
  line_t    data;
} core_din_t;

typedef struct {
  mesh_snp_t       snoop;
  longint unsigned due;
} core_snoop_t;

class rl_tb_core;
  int unsigned id;
  domain_id_t domain;
  rl_tb_model model;
  rl_tb_rng rng;

  cache_line_t cache[line_addr_t];
  wb_entry_t wbuf[line_addr_t];
  core_txn_t txns[int unsigned];
  bit line_busy[line_addr_t];
  bit ack_pending[line_addr_t];

  // Outbound messages, taken by the mesh agent
  mesh_req_t req_q[$];
  core_rsp_t rsp_q[$];
  core_din_t din_q[$];

  // Snoops wait a random time before they are answered
  core_snoop_t snoop_q[$];
  mesh_snp_t held_q[$];

  // Limits and behaviour knobs
  int unsigned max_txns;
  int unsigned capacity;
  int unsigned wb_capacity;
  int unsigned snoop_delay_max;
  bit hold_back_inv;
  bit hold_snoops;
  int unsigned keep_percent;
  bit store_on_unique;
  bit ack_after_error;
  bit keep_log;

  // The UPGRADE row of the coherence table also takes an exclusive entry, so a core may send
  // UPGRADE from E
  bit upgrade_from_e;

  int unsigned next_txn;
  int unsigned next_uid;
  core_done_t done_log[int unsigned];
  int unsigned completed;
  int unsigned errors_seen;
  int unsigned stores;
  int unsigned pulls;
  int unsigned snoops_got[4];

  // Refused write-backs, and those whose data a BACK_INV had already taken from the buffer
  line_addr_t wb_refused[$];
  line_addr_t wb_refused_taken[$];

  // Event counts by filter logical chunk, as a core's own counters would give
  // them: reads sent, and lines lost to a BACK_INV while held
  int unsigned sf_reads[int unsigned];
  int unsigned sf_lost[int unsigned];

  function new(int unsigned id, domain_id_t domain, rl_tb_model model, int unsigned seed);
    this.id = id;
    this.domain = domain;
    this.model = model;
    rng = new(seed * 7919 + id);
    max_txns = 8;
    capacity = 64;
    wb_capacity = 4;
    snoop_delay_max = 3;
    hold_back_inv = 1'b0;
    hold_snoops = 1'b0;
    keep_percent = 100;
    store_on_unique = 1'b1;
    ack_after_error = 1'b0;
    keep_log = 1'b1;
  endfunction

  // Reset drops every copy, transaction and queued message
  function void reset();
    cache.delete();
    wbuf.delete();
    txns.delete();
    line_busy.delete();
    ack_pending.delete();
    req_q.delete();
    rsp_q.delete();
    din_q.delete();
    snoop_q.delete();
    held_q.delete();
    wb_refused.delete();
    wb_refused_taken.delete();
  endfunction

  function mesi_e holds(line_addr_t addr);
    if (wbuf.exists(addr) && !wbuf[addr].snooped) return MesiM;
    if (cache.exists(addr)) return cache[addr].state;
    return MesiI;
  endfunction

  function mesi_e state_of(line_addr_t addr);
    return cache.exists(addr) ? cache[addr].state : MesiI;
  endfunction

  function bit idle();
    return txns.num() == 0 && req_q.size() == 0 && rsp_q.size() == 0 && din_q.size() == 0 &&
        snoop_q.size() == 0 && held_q.size() == 0;
  endfunction

  function bit can_issue(req_op_e op, line_addr_t addr);
    if (txns.num() >= max_txns) return 1'b0;
    if (line_busy.exists(addr) || wbuf.exists(addr)) return 1'b0;
    case (op)
      ReqRdShared, ReqRdUnique: return !cache.exists(addr) && cache.num() < capacity;
      ReqUpgrade:
      return cache.exists(addr) &&
          (cache[addr].state == MesiS || (upgrade_from_e && cache[addr].state == MesiE));
      default: return cache.exists(addr) && cache[addr].state == MesiM && wbuf.num() < wb_capacity;
    endcase
  endfunction

  function int unsigned free_txn();
    for (int tries = 0; tries < 256; tries++) begin
      int unsigned candidate;
      candidate = (next_txn + tries) % 256;
      if (!txns.exists(candidate)) begin
        next_txn = candidate + 1;
        return candidate;
      end
    end
    return 0;
  endfunction

  // Send a request; returns its unique number, or -1 if the L2 cannot send it now
  function int issue(req_op_e op, line_addr_t addr);
    core_txn_t   txn;
    mesh_req_t   flit;
    int unsigned number;

    if (!can_issue(op, addr)) return -1;
    number = free_txn();

    if (op == ReqWriteback) begin
      wbuf[addr] = '{version: cache[addr].version, snooped: 1'b0, pulled: 1'b0, pull_id: '0};
      cache.delete(addr);
    end

    txn = '{
        uid: next_uid,
        op: op,
        addr: addr,
        beat0: 1'b0,
        data0: '0,
        state0: MesiI,
        start: tb_cycle
    };
    txns[number] = txn;
    line_busy[addr] = 1'b1;
    model.open_txn(id, number, op, addr, int'(domain));
    if (op == ReqRdShared || op == ReqRdUnique) count_event(sf_reads, addr);

    flit = '{op: op, addr: addr, domain: domain, core: core_id_t'(id), txn: txn_id_t'(number)};
    req_q.push_back(flit);
    tb_debug($sformatf("core %0d sends %s %s txn %0d", id, req_str(op), addr_str(addr), number));
    next_uid++;
    return int'(next_uid - 1);
  endfunction

  function void count_event(ref int unsigned counts[int unsigned], input line_addr_t addr);
    int unsigned lchunk;
    lchunk = int'(addr[OffsetBits+:SfChunkBits]);
    counts[lchunk] = counts.exists(lchunk) ? counts[lchunk] + 1 : 1;
  endfunction

  // Store to a line held E or M, which makes a new latest value
  function bit store(line_addr_t addr);
    if (!cache.exists(addr)) return 1'b0;
    if (cache[addr].state != MesiE && cache[addr].state != MesiM) return 1'b0;
    cache[addr].version = model.new_version(addr);
    cache[addr].state   = MesiM;
    stores++;
    return 1'b1;
  endfunction

  // Silent eviction of a clean line
  function bit drop(line_addr_t addr);
    if (!cache.exists(addr) || line_busy.exists(addr)) return 1'b0;
    if (cache[addr].state == MesiM) return 1'b0;
    cache.delete(addr);
    return 1'b1;
  endfunction

  function void finish(int unsigned number, bit error, bit with_data, mesi_e state);
    core_txn_t txn;
    txn = txns[number];
    if (keep_log)
      done_log[txn.uid] = '{
          uid: txn.uid,
          txn: number,
          op: txn.op,
          addr: txn.addr,
          error: error,
          with_data: with_data,
          state: state,
          start: txn.start,
          cycle: tb_cycle
      };
    model.note_complete(id, number, error, with_data);
    txns.delete(number);
    line_busy.delete(txn.addr);
    completed++;
  endfunction

  // Data for a home agent still waiting here to be sent
  function bit beats_queued(home_id_t home_id);
    foreach (din_q[index]) if (din_q[index].home_id == home_id) return 1'b1;
    return 1'b0;
  endfunction

  function void send_ack(line_addr_t addr, home_id_t home_id);
    core_rsp_t rsp;
    rsp.flit   = '{op: RspCompAck, core: core_id_t'(id), home_id: home_id, keep_shared: 1'b0};
    rsp.addr   = addr;
    rsp.is_ack = 1'b1;
    rsp_q.push_back(rsp);
    ack_pending[addr] = 1'b1;
  endfunction

  // The mesh agent calls this when a CompAck leaves on the link
  function void ack_sent(line_addr_t addr);
    ack_pending.delete(addr);
  endfunction

  // Completion link: dataless grant, write-back pull and done, error
  function void on_cmp(mesh_cmp_out_t flit);
    int unsigned number;
    core_txn_t txn;
    string what;

    number = int'(flit.txn);
    if (!txns.exists(number)) begin
      tb_error($sformatf(
               "core %0d: completion %0d for txn %0d that is not outstanding", id, flit.op, number
               ));
      return;
    end
    txn  = txns[number];
    what = $sformatf("core %0d %s %s txn %0d", id, req_str(txn.op), addr_str(txn.addr), number);

    case (flit.op)
      CmpGrant: begin
        if (txn.op != ReqUpgrade) begin
          tb_error($sformatf("%s: dataless grant", what));
          return;
        end
        if (state_of(txn.addr) != MesiS && !(upgrade_from_e && state_of(txn.addr) == MesiE)) begin
          tb_error($sformatf("%s: dataless grant to a core that holds no copy", what));
          return;
        end
        if (flit.state != MesiM)
          tb_error($sformatf("%s: upgrade granted %s", what, mesi_str(flit.state)));
        model.check_holders(id, txn.addr, MesiM, what);
        model.note_grant(id, number, MesiM);
        cache[txn.addr].state = MesiM;
        model.grants_checked++;
        send_ack(txn.addr, flit.home_id);
        finish(number, 1'b0, 1'b0, MesiM);
        if (store_on_unique) void'(store(txn.addr));
      end
      CmpWbPull: begin
        if (txn.op != ReqWriteback || !wbuf.exists(txn.addr) || wbuf[txn.addr].pulled) begin
          tb_error($sformatf("%s: unexpected write-back pull", what));
          return;
        end
        wbuf[txn.addr].pulled = 1'b1;
        wbuf[txn.addr].pull_id = flit.home_id;
        pulls++;
        din_q.push_back('{home_id: flit.home_id,
                        data: line_value(txn.addr, wbuf[txn.addr].version)});
      end
      CmpWbDone: begin
        if (txn.op != ReqWriteback) begin
          tb_error($sformatf("%s: write-back done", what));
          return;
        end
        if (!wbuf[txn.addr].pulled)
          tb_error($sformatf("%s: done before the data was pulled", what));
        else if (beats_queued(wbuf[txn.addr].pull_id))
          tb_error($sformatf("%s: done before the pulled beats were sent", what));
        model.note_wb_done(id, number, wbuf[txn.addr].snooped, wbuf[txn.addr].version);
        wbuf.delete(txn.addr);
        finish(number, 1'b0, 1'b0, MesiI);
      end
      default: begin
        errors_seen++;
        if (txn.op == ReqWriteback) begin
          // A refused write-back is pulled first and refused after both beats
          if (!wbuf[txn.addr].pulled)
            tb_error($sformatf("%s: write-back refused without WB_PULL", what));
          else if (beats_queued(wbuf[txn.addr].pull_id))
            tb_error($sformatf("%s: write-back refused before the pulled beats were sent", what));
          wb_refused.push_back(txn.addr);
          if (wbuf[txn.addr].snooped) wb_refused_taken.push_back(txn.addr);
          wbuf.delete(txn.addr);
          model.mark_lost(txn.addr);
        end
        if (ack_after_error) send_ack(txn.addr, flit.home_id);
        finish(number, 1'b1, 1'b0, MesiI);
      end
    endcase
  endfunction

  // Outbound data link: two beats of a read grant
  function void on_dout(mesh_dat_out_t flit);
    int unsigned number;
    core_txn_t txn;
    string what;
    line_t line;

    number = int'(flit.txn);
    if (!txns.exists(number)) begin
      tb_error($sformatf("core %0d: data beat for txn %0d that is not outstanding", id, number));
      return;
    end
    txn  = txns[number];
    what = $sformatf("core %0d %s %s txn %0d", id, req_str(txn.op), addr_str(txn.addr), number);

    if (txn.op == ReqWriteback) begin
      tb_error($sformatf("%s: read data for a write-back", what));
      return;
    end

    if (!txn.beat0) begin
      if (flit.beat != 1'b0) tb_error($sformatf("%s: beat 1 came first", what));
      txns[number].beat0  = 1'b1;
      txns[number].data0  = flit.data;
      txns[number].state0 = flit.state;
      if (flit.poison) tb_error($sformatf("%s: poisoned beat", what));
      return;
    end

    if (flit.beat != 1'b1) tb_error($sformatf("%s: beat 0 came twice", what));
    if (flit.state != txn.state0) tb_error($sformatf("%s: the beats carry different states", what));
    line = {flit.data, txn.data0};
    model.check_grant(id, txn.op, txn.addr, line, flit.state, flit.poison);

    begin
      line_addr_t  got_addr;
      int unsigned got_version;
      void'(line_decode(line, got_addr, got_version));
      cache[txn.addr] = '{state: flit.state, version: got_version};
    end
    model.note_grant(id, number, flit.state);
    send_ack(txn.addr, flit.home_id);
    finish(number, 1'b0, 1'b1, flit.state);
    if (flit.state == MesiM && store_on_unique) void'(store(txn.addr));
  endfunction

  function void on_snoop(mesh_snp_t flit);
    model.note_snoop_to(id, flit.op, flit.addr);
    snoops_got[flit.op]++;
    if (flit.op == SnpBackInv && holds(flit.addr) != MesiI) count_event(sf_lost, flit.addr);
    if (flit.op == SnpBackInv ? hold_back_inv : hold_snoops) held_q.push_back(flit);
    else snoop_q.push_back('{snoop: flit, due: tb_cycle + 64'(rng.below(snoop_delay_max + 1))});
  endfunction

  function void release_held();
    while (held_q.size() > 0) snoop_q.push_back('{snoop: held_q.pop_front(), due: tb_cycle});
  endfunction

  // Answer the held SNP_SHARED and SNP_INV snoops and keep holding BACK_INV
  function void release_snoops();
    mesh_snp_t kept[$];
    foreach (held_q[index]) begin
      if (held_q[index].op == SnpBackInv) kept.push_back(held_q[index]);
      else snoop_q.push_back('{snoop: held_q[index], due: tb_cycle});
    end
    held_q = kept;
  endfunction

  function void answer(mesh_snp_t flit);
    line_addr_t addr;
    core_rsp_t rsp;
    string what;

    addr = flit.addr;
    what = $sformatf("core %0d %s %s", id, snp_str(flit.op), addr_str(addr));

    // Order: a snoop may not pass a grant of the same line
    foreach (txns[number]) begin
      if (txns[number].addr == addr && txns[number].beat0)
        tb_error($sformatf("%s: arrived between the beats of a grant", what));
    end
    if (ack_pending.exists(addr))
      tb_error($sformatf("%s: arrived before the CompAck was sent", what));

    rsp.flit   = '{op: RspNoCopy, core: core_id_t'(id), home_id: flit.home_id, keep_shared: 1'b0};
    rsp.addr   = addr;
    rsp.is_ack = 1'b0;

    if (wbuf.exists(addr) && !wbuf[addr].snooped) begin
      rsp.flit.op = RspData;
      din_q.push_back('{home_id: flit.home_id, data: line_value(addr, wbuf[addr].version)});
      model.note_snoop_data(id, flit.op, addr, wbuf[addr].version);
      wbuf[addr].snooped = 1'b1;
    end else if (cache.exists(addr)) begin
      case (cache[addr].state)
        MesiM: begin
          rsp.flit.op = RspData;
          din_q.push_back('{home_id: flit.home_id, data: line_value(addr, cache[addr].version)});
          model.note_snoop_data(id, flit.op, addr, cache[addr].version);
          if (flit.op == SnpShared && rng.chance(keep_percent)) begin
            rsp.flit.keep_shared = 1'b1;
            cache[addr].state = MesiS;
          end else begin
            cache.delete(addr);
          end
        end
        default: begin
          if (flit.op == SnpShared && rng.chance(keep_percent)) begin
            rsp.flit.op = RspShared;
            rsp.flit.keep_shared = 1'b1;
            cache[addr].state = MesiS;
          end else begin
            cache.delete(addr);
          end
        end
      endcase
    end
    rsp_q.push_back(rsp);
  endfunction

  function void step();
    while (snoop_q.size() > 0 && snoop_q[0].due <= tb_cycle) answer(snoop_q.pop_front().snoop);
  endfunction

  // Pick a resident line at random, or return 0
  function bit pick_line(mesi_e want, output line_addr_t addr);
    line_addr_t candidates[$];
    foreach (cache[line]) begin
      if (line_busy.exists(line)) continue;
      if (want == MesiI || cache[line].state == want) candidates.push_back(line);
    end
    if (candidates.size() == 0) return 1'b0;
    addr = candidates[rng.below(candidates.size())];
    return 1'b1;
  endfunction
endclass
