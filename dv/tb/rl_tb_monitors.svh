// Testbench monitors

// Interval interrupts
longint unsigned irq_rises[$];
bit irq_seen;

always @(posedge clk_i) begin
  if (irq_o && !irq_seen) irq_rises.push_back(tb_cycle);
  irq_seen <= irq_o;
end

// Issues of core requests on the observation port, by core and txn
bit mig_issue_watch;
longint unsigned mig_first_issue[int unsigned];
longint unsigned mig_fill_issue[int unsigned];

// BACK_INV snoops by core and line, and AXI write addresses by line
int unsigned mig_binv_seen[logic [LineAddrWidth+MaxCoreWidth-1:0]];
int unsigned mig_mem_writes[line_addr_t];
longint unsigned mig_write_cycle[line_addr_t];

// AXI writes paired with their data, in address order: writes that carry a
// newer version than the line's previous write, and writes that repeat it
line_addr_t mig_aw_q[$];
line_t mig_w_q[$];
beat_t mig_w_beat0;
bit mig_w_half;
int unsigned mig_newer_writes[line_addr_t];
int unsigned mig_repeat_writes[line_addr_t];
int unsigned mig_written_version[line_addr_t];
longint unsigned mig_llc_opens[$];
longint unsigned mig_sf_opens[$];

// Read hits of domains other than the migrating one, issued during a window
bit mig_hit_watch;
domain_id_t mig_hit_skip;
longint unsigned mig_hit_issue[int unsigned];
bit mig_hit_windowed[int unsigned];
int unsigned mig_window_hits;
int unsigned mig_window_hit_min;
int unsigned mig_window_hit_max;

// Sample at the falling edge, so that a value seen here is the one the
// mesh model takes at the next rising edge (cycle tb_cycle + 1). The
// observation port is registered and shows cycle tb_cycle here.
always @(negedge clk_i) begin
  if (env_ready && rst_ni && !finished) begin
    int unsigned key;
    key = int'(obs_o.issue_core) * 256 + int'(obs_o.issue_txn);
    if (mig_issue_watch && obs_o.issue_valid && obs_o.issue_first) begin
      if (!mig_first_issue.exists(key)) mig_first_issue[key] = tb_cycle;
    end
    if (mig_issue_watch && obs_o.issue_valid && obs_o.issue_kind == PopFill &&
        !mig_fill_issue.exists(key))
      mig_fill_issue[key] = tb_cycle;
    if (snp_valid_o && snp_flit_o.op == SnpBackInv)
      mig_binv_seen[{snp_flit_o.core, snp_flit_o.addr}]++;
    if (axi_req_o.aw_valid && axi_rsp_i.aw_ready) begin
      mig_mem_writes[axi_req_o.aw.addr[PaWidth-1:LineOffsetWidth]]++;
      mig_write_cycle[axi_req_o.aw.addr[PaWidth-1:LineOffsetWidth]] = tb_cycle + 1;
      mig_aw_q.push_back(axi_req_o.aw.addr[PaWidth-1:LineOffsetWidth]);
    end
    if (axi_req_o.w_valid && axi_rsp_i.w_ready) begin
      if (!mig_w_half) mig_w_beat0 = axi_req_o.w.data;
      else mig_w_q.push_back({axi_req_o.w.data, mig_w_beat0});
      mig_w_half = !mig_w_half;
    end
    mig_pair_writes();
    if (mig_hit_watch) mig_watch_hits();
    mig_note_windows();
  end
end

// Report each window edge as it happens
bit mig_llc_seen;
bit mig_sf_seen;
function automatic void mig_note_windows();
  if (obs_o.llc_blocks_closed != mig_llc_seen) begin
    tb_info($sformatf("LLC window %s", obs_o.llc_blocks_closed ? "opens" : "ends"));
    if (obs_o.llc_blocks_closed) mig_llc_opens.push_back(tb_cycle);
  end
  if (obs_o.sf_blocks_closed != mig_sf_seen) begin
    tb_info($sformatf("filter window %s", obs_o.sf_blocks_closed ? "opens" : "ends"));
    if (obs_o.sf_blocks_closed) mig_sf_opens.push_back(tb_cycle);
  end
  mig_llc_seen = obs_o.llc_blocks_closed;
  mig_sf_seen  = obs_o.sf_blocks_closed;
endfunction

function automatic void mig_pair_writes();
  line_addr_t addr;
  line_addr_t got_addr;
  int unsigned got_version;
  int unsigned previous;
  while (mig_aw_q.size() > 0 && mig_w_q.size() > 0) begin
    addr = mig_aw_q.pop_front();
    void'(line_decode(mig_w_q.pop_front(), got_addr, got_version));
    previous = mig_written_version.exists(addr) ? mig_written_version[addr] : 0;
    if (got_version > previous) mig_newer_writes[addr]++;
    else mig_repeat_writes[addr]++;
    mig_written_version[addr] = got_version;
  end
endfunction

function automatic void mig_watch_hits();
  int unsigned key;
  int unsigned latency;
  longint unsigned issued;
  line_addr_t addr;

  if (obs_o.issue_valid && obs_o.issue_first && obs_o.issue_req != ReqWriteback &&
      obs_o.issue_domain != mig_hit_skip) begin
    key = int'(obs_o.issue_core) * 256 + int'(obs_o.issue_txn);
    mig_hit_issue[key] = tb_cycle;
    mig_hit_windowed[key] = obs_o.llc_blocks_closed || obs_o.sf_blocks_closed;
  end
  if (!dout_valid_o || dout_flit_o.beat != 1'b0) return;
  key = int'(dout_flit_o.core) * 256 + int'(dout_flit_o.txn);
  if (!mig_hit_issue.exists(key)) return;
  issued = mig_hit_issue[key];
  mig_hit_issue.delete(key);
  if (!mig_hit_windowed[key]) return;
  if (int'(dout_flit_o.core) >= cores.size()) return;
  if (!cores[dout_flit_o.core].txns.exists(int'(dout_flit_o.txn))) return;
  addr = cores[dout_flit_o.core].txns[int'(dout_flit_o.txn)].addr;

  // A read that no snoop and no memory read touched since its issue is a hit
  if (model.last_snoop.exists(addr) && model.last_snoop[addr] >= issued) return;
  if (model.last_mem_read.exists(addr) && model.last_mem_read[addr] >= issued) return;
  latency = int'(tb_cycle + 1 - issued);
  if (mig_window_hits == 0 || latency < mig_window_hit_min) mig_window_hit_min = latency;
  if (latency > mig_window_hit_max) mig_window_hit_max = latency;
  mig_window_hits++;
  if (latency != SpecHitLatency)
    tb_error($sformatf(
             "core %0d txn %0d %s: read hit during a window returned its first beat after %0d cycles",
             dout_flit_o.core,
             dout_flit_o.txn,
             addr_str(
                 addr
             ),
             latency
             ));
endfunction

// Tracker use by domain, seen at the ports: a request holds a tracker at least
// from its first issue until its grant, so these counts never exceed the truth
bit resv_watch;
longint unsigned resv_sent[int unsigned];
int unsigned resv_issued[int unsigned];
int unsigned resv_inflight[int unsigned];
int unsigned resv_peak[int unsigned];
int unsigned resv_wait_max[int unsigned];
longint unsigned resv_wait_sum[int unsigned];
int unsigned resv_wait_count[int unsigned];

always @(posedge clk_i) begin
  if (resv_watch) begin
    int unsigned key;
    int unsigned domain;
    int unsigned done[$];
    done.delete();
    if (req_valid_i) resv_sent[int'(req_flit_i.core)*256+int'(req_flit_i.txn)] = tb_cycle;
    if (obs_o.issue_valid && obs_o.issue_first) begin
      key = int'(obs_o.issue_core) * 256 + int'(obs_o.issue_txn);
      domain = int'(obs_o.issue_domain);
      if (resv_sent.exists(key) && !resv_issued.exists(key)) begin
        int unsigned wait_cycles;
        // The observation port is registered, so its issue was in the cycle before
        wait_cycles = int'(tb_cycle - 1 - resv_sent[key]);
        resv_issued[key] = domain;
        if (!resv_inflight.exists(domain)) begin
          resv_inflight[domain] = 0;
          resv_peak[domain] = 0;
          resv_wait_max[domain] = 0;
          resv_wait_sum[domain] = 0;
          resv_wait_count[domain] = 0;
        end
        resv_inflight[domain]++;
        if (resv_inflight[domain] > resv_peak[domain]) resv_peak[domain] = resv_inflight[domain];
        if (wait_cycles > resv_wait_max[domain]) resv_wait_max[domain] = wait_cycles;
        resv_wait_sum[domain] += wait_cycles;
        resv_wait_count[domain]++;
      end
    end
    foreach (resv_issued[number])
    if (!cores[number/256].txns.exists(number % 256)) done.push_back(number);
    foreach (done[index]) begin
      resv_inflight[resv_issued[done[index]]]--;
      resv_issued.delete(done[index]);
      resv_sent.delete(done[index]);
    end
  end
end

// Per-address order at the ports
typedef logic [LineAddrWidth+MaxCoreWidth-1:0] order_key_t;

// BACK_INV snoops still unanswered, by line and by core and home_id
int unsigned order_binv_open[line_addr_t];
line_addr_t order_binv_line[int unsigned];
longint unsigned order_binv_last[line_addr_t];

// Grants on their way, from the grant to its COMP_ACK, by core and line and by core and home_id
home_id_t order_grant_home[order_key_t];
line_addr_t order_grant_line[int unsigned];
longint unsigned order_grant_last[line_addr_t];
int unsigned order_grant_core[line_addr_t];

// Last request pass on the observation port, by core and txn
longint unsigned order_last_pass[int unsigned];
int unsigned order_violations;

// One request watched from its first pass until the test ends the watch. A BACK_INV of its
// line fails at once if it comes before the COMP_ACK, and a pass of the request that follows
// such a BACK_INV fails too, because the tracker was then still active.
bit order_watch;
int unsigned order_watch_core;
int unsigned order_watch_txn;
line_addr_t order_watch_line;
longint unsigned order_watch_passes[$];
pipe_kind_e order_watch_kinds[$];
bit order_watch_firsts[$];
longint unsigned order_watch_snoops[$];
longint unsigned order_watch_binvs[$];
int unsigned order_watch_binv_cores[$];
int unsigned order_watch_binv_open[$];
longint unsigned order_watch_grant;
home_id_t order_watch_home;
longint unsigned order_watch_ack;
bit order_watch_late;

function automatic void order_clear();
  order_binv_open.delete();
  order_binv_line.delete();
  order_binv_last.delete();
  order_grant_home.delete();
  order_grant_line.delete();
  order_grant_last.delete();
  order_grant_core.delete();
  order_last_pass.delete();
  order_watch = 1'b0;
endfunction

function automatic void order_error(string msg);
  order_violations++;
  tb_error($sformatf("order: %s", msg));
endfunction

function automatic bit order_txn_line(int unsigned core, int unsigned txn, output line_addr_t addr);
  if (core >= cores.size() || !cores[core].txns.exists(txn)) return 1'b0;
  addr = cores[core].txns[txn].addr;
  return 1'b1;
endfunction

function automatic void order_grant(int unsigned core, int unsigned txn, home_id_t home_id);
  line_addr_t addr;
  if (!order_txn_line(core, txn, addr)) return;
  if (order_binv_open.exists(addr) && order_binv_open[addr] > 0)
    order_error($sformatf("grant of %s to core %0d while %0d BACK_INV of the line are unanswered",
                          addr_str(addr), core, order_binv_open[addr]));
  order_grant_home[{core_id_t'(core), addr}] = home_id;
  order_grant_line[core*256+int'(home_id)] = addr;
  order_grant_last[addr] = tb_cycle;
  order_grant_core[addr] = core;
endfunction

function automatic void order_snoop(mesh_snp_t flit);
  int unsigned key;
  if (order_grant_home.exists({flit.core, flit.addr}))
    order_error($sformatf("%s %s to core %0d while a grant of the line to it is on its way",
                          snp_str(flit.op), addr_str(flit.addr), flit.core));
  if (flit.op != SnpBackInv) return;
  key = int'(flit.core) * 256 + int'(flit.home_id);
  if (!order_binv_open.exists(flit.addr)) order_binv_open[flit.addr] = 0;
  order_binv_open[flit.addr]++;
  order_binv_line[key] = flit.addr;
  order_binv_last[flit.addr] = tb_cycle;
endfunction

function automatic void order_answer(mesh_cmp_in_t flit);
  int unsigned key;
  line_addr_t addr;
  key = int'(flit.core) * 256 + int'(flit.home_id);
  if (flit.op == RspCompAck) begin
    if (!order_grant_line.exists(key)) return;
    addr = order_grant_line[key];
    order_grant_line.delete(key);
    order_grant_home.delete({flit.core, addr});
    return;
  end
  if (!order_binv_line.exists(key)) return;
  addr = order_binv_line[key];
  order_binv_line.delete(key);
  order_binv_open[addr]--;
  if (order_binv_open[addr] == 0) order_binv_open.delete(addr);
endfunction

// A WB_DONE or ERROR ends its tracker, which holds its line from the pass that decided it
function automatic void order_completion(int unsigned core, int unsigned txn, string what);
  line_addr_t addr;
  longint unsigned pass;
  int unsigned key;
  key = core * 256 + txn;
  if (!order_last_pass.exists(key)) return;
  pass = order_last_pass[key];
  order_last_pass.delete(key);
  if (!order_txn_line(core, txn, addr)) return;
  if (order_binv_last.exists(addr) && order_binv_last[addr] > pass)
    order_error($sformatf("BACK_INV of %s in cycle %0d, after the pass of core %0d txn %0d in cycle %0d and before its %s",
                          addr_str(addr), order_binv_last[addr], core, txn, pass, what));
  if (order_grant_last.exists(addr) && order_grant_last[addr] > pass &&
      order_grant_core[addr] != core)
    order_error($sformatf("grant of %s to core %0d in cycle %0d, after the pass of core %0d txn %0d in cycle %0d and before its %s",
                          addr_str(addr), order_grant_core[addr], order_grant_last[addr], core, txn,
                          pass, what));
endfunction

function automatic void order_pass(obs_t obs);
  if (!obs.issue_valid) return;
  if (obs.issue_kind == PopBinvData || obs.issue_kind == PopFlushData) return;
  order_last_pass[int'(obs.issue_core)*256+int'(obs.issue_txn)] = tb_cycle;
endfunction

function automatic void order_watch_start(int unsigned core, int unsigned txn, line_addr_t addr);
  order_watch = 1'b1;
  order_watch_core = core;
  order_watch_txn = txn;
  order_watch_line = addr;
  order_watch_passes.delete();
  order_watch_kinds.delete();
  order_watch_firsts.delete();
  order_watch_snoops.delete();
  order_watch_binvs.delete();
  order_watch_binv_cores.delete();
  order_watch_binv_open.delete();
  order_watch_grant = 0;
  order_watch_home = '0;
  order_watch_ack = 0;
  order_watch_late = 1'b0;
endfunction

function automatic bit order_watch_match(core_id_t core, txn_id_t txn);
  return int'(core) == order_watch_core && int'(txn) == order_watch_txn;
endfunction

function automatic void order_watch_step();
  if (!order_watch) return;

  // Passes of the request
  if (obs_o.issue_valid && order_watch_match(obs_o.issue_core, obs_o.issue_txn) &&
      obs_o.issue_kind != PopBinvData && obs_o.issue_kind != PopFlushData) begin
    if (order_watch_binvs.size() > 0 && !order_watch_late) begin
      order_watch_late = 1'b1;
      order_error($sformatf(
                  "BACK_INV of %s to core %0d in cycle %0d, after the first pass of core %0d txn %0d in cycle %0d and before its pass in cycle %0d",
                  addr_str(order_watch_line), order_watch_binv_cores[0], order_watch_binvs[0],
                  order_watch_core, order_watch_txn, order_watch_passes[0], tb_cycle));
    end
    order_watch_passes.push_back(tb_cycle);
    order_watch_kinds.push_back(obs_o.issue_kind);
    order_watch_firsts.push_back(obs_o.issue_first);
  end

  // Its grant
  if (order_watch_grant == 0) begin
    if (dout_valid_o && dout_flit_o.beat == 1'b0 &&
        order_watch_match(dout_flit_o.core, dout_flit_o.txn)) begin
      order_watch_grant = tb_cycle;
      order_watch_home  = dout_flit_o.home_id;
    end
    if (cmp_valid_o && cmp_flit_o.op == CmpGrant &&
        order_watch_match(cmp_flit_o.core, cmp_flit_o.txn)) begin
      order_watch_grant = tb_cycle;
      order_watch_home  = cmp_flit_o.home_id;
    end
  end

  // Snoops of the line after the first pass
  if (snp_valid_o && snp_flit_o.addr == order_watch_line && order_watch_passes.size() > 0) begin
    if (snp_flit_o.op != SnpBackInv) order_watch_snoops.push_back(tb_cycle);
    else begin
      order_watch_binvs.push_back(tb_cycle);
      order_watch_binv_cores.push_back(int'(snp_flit_o.core));
      // Other BACK_INV of the line still unanswered, without this one, which order_snoop counted
      order_watch_binv_open.push_back(order_binv_open[order_watch_line] - 1);
      if (order_watch_ack == 0)
        order_error($sformatf(
                    "BACK_INV of %s to core %0d in cycle %0d, after the first pass of core %0d txn %0d in cycle %0d and before its COMP_ACK",
                    addr_str(order_watch_line), snp_flit_o.core, tb_cycle, order_watch_core,
                    order_watch_txn, order_watch_passes[0]));
    end
  end

  // The COMP_ACK, which the block takes at the next edge
  if (order_watch_ack == 0 && rsp_valid_i && rsp_flit_i.op == RspCompAck &&
      order_watch_grant != 0 && int'(rsp_flit_i.core) == order_watch_core &&
      rsp_flit_i.home_id == order_watch_home)
    order_watch_ack = tb_cycle;
endfunction

// Check in the order of one cycle: passes, grants, snoops, completions, then the answers
// that the block takes at the next edge
always @(negedge clk_i) begin
  if (!rst_ni) order_clear();
  else if (env_ready && !finished) begin
    order_pass(obs_o);
    if (dout_valid_o && dout_flit_o.beat == 1'b0)
      order_grant(int'(dout_flit_o.core), int'(dout_flit_o.txn), dout_flit_o.home_id);
    if (cmp_valid_o && cmp_flit_o.op == CmpGrant)
      order_grant(int'(cmp_flit_o.core), int'(cmp_flit_o.txn), cmp_flit_o.home_id);
    if (snp_valid_o) order_snoop(snp_flit_o);
    if (cmp_valid_o && cmp_flit_o.op == CmpWbDone)
      order_completion(int'(cmp_flit_o.core), int'(cmp_flit_o.txn), "WB_DONE");
    if (cmp_valid_o && cmp_flit_o.op == CmpError)
      order_completion(int'(cmp_flit_o.core), int'(cmp_flit_o.txn), "ERROR");
    if (rsp_valid_i) order_answer(rsp_flit_i);
    order_watch_step();
  end
end

`include "rl_tb_cover.svh"
