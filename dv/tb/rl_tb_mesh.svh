// Mesh stop model: link credits, arbitration among cores and monitors

localparam int unsigned LinkSnp = 0;
localparam int unsigned LinkCmp = 1;
localparam int unsigned LinkDout = 2;

class rl_tb_mesh;
  rl_tb_core cores[$];
  rl_tb_model model;
  rl_tb_rng rng;

  // Credits that the block has handed to the testbench
  int unsigned req_credits;
  int unsigned rsp_credits;
  int unsigned din_credits;
  int unsigned credit_pulses[3];

  // Outbound links: credits the block holds, credits still owed to it, and
  // the flits waiting here to be taken
  int unsigned out_limit[3];
  int unsigned out_held[3];
  int unsigned out_owed[3];
  int unsigned out_take_percent[3];
  int unsigned out_credit_percent[3];

  // Owed credits that the mesh stop keeps back on each outbound link. With out_keep set to
  // out_limit - 1 the block holds at most one credit, and with out_limit it gets none back.
  int unsigned out_keep[3];
  mesh_snp_t snp_buf[$];
  mesh_cmp_out_t cmp_buf[$];
  mesh_dat_out_t dout_buf[$];

  // Chance to offer a flit on an inbound link in a cycle
  int unsigned send_percent;

  // Hold the completion-in or data-in link, which the specification allows because a DATA
  // response and its beats are not ordered, and count the cycles in which a waiting message
  // has no credit
  bit rsp_hold;
  bit din_hold;

  // Cores whose data-in lines wait while the others go
  bit din_hold_core[int unsigned];

  // Inbound credit pulses reach the mesh stop in_credit_delay cycles after the block sends them
  int unsigned in_credit_delay;
  longint unsigned rsp_credit_due[$];
  longint unsigned din_credit_due[$];
  longint unsigned rsp_starved;
  longint unsigned din_starved;

  // Next-cycle values of the testbench-driven link signals
  logic req_valid;
  mesh_req_t req_flit;
  logic rsp_valid;
  mesh_cmp_in_t rsp_flit;
  logic din_valid;
  mesh_dat_in_t din_flit;
  logic snp_credit;
  logic cmp_credit;
  logic dout_credit;

  // A returned data-in credit is used no sooner than din_credit_delay cycles after the cycle
  // in which the mesh stop sees it
  int unsigned din_credit_delay;
  longint unsigned din_credit_from[$];
  longint unsigned din_credit_beat[$];
  longint unsigned din_beats_open[$];
  int unsigned din_return_min;
  int unsigned din_return_max;
  int unsigned din_returns;
  int unsigned din_loop_min;
  int unsigned din_loops;

  int din_core;
  bit din_first_sent;
  int unsigned rr_req;
  int unsigned rr_rsp;
  int unsigned rr_din;

  // Read-hit monitor
  longint unsigned issue_at[int unsigned];
  longint unsigned beat1_due[int unsigned];
  int unsigned hits;
  int unsigned hit_latency_min;
  int unsigned hit_latency_max;
  int unsigned reads_disturbed;

  // Throughput counters, cleared by the test at the start of a measurement
  longint unsigned lookups;
  longint unsigned first_lookups;
  longint unsigned misses_done;
  longint unsigned grants_done;
  longint unsigned measure_start;
  longint unsigned req_waiting;
  longint unsigned req_starved;

  // Window monitor
  bit llc_closed_prev;
  bit sf_closed_prev;
  longint unsigned llc_closed_from;
  longint unsigned sf_closed_from;
  int unsigned llc_windows[$];
  int unsigned sf_windows[$];
  longint unsigned llc_any_closed_cycles;
  longint unsigned sf_any_closed_cycles;

  int unsigned flits_in[3];
  longint unsigned first_credit;
  int unsigned reqs_sent;

  function new(rl_tb_model model, int unsigned seed);
    this.model = model;
    rng = new(seed * 31 + 5);
    send_percent = 100;
    for (int link = 0; link < 3; link++) begin
      out_limit[link] = 8;
      out_take_percent[link] = 100;
      out_credit_percent[link] = 100;
      out_keep[link] = 0;
    end

    // Give the data-out link enough credits to cover its credit loop at one beat a cycle
    out_limit[LinkDout] = 12;
    reset();
  endfunction

  function void reset();
    req_credits  = 0;
    first_credit = 0;
    rsp_credits  = 0;
    din_credits  = 0;
    rsp_credit_due.delete();
    din_credit_due.delete();
    din_hold_core.delete();
    for (int link = 0; link < 3; link++) begin
      out_held[link] = 0;
      out_owed[link] = out_limit[link];
      credit_pulses[link] = 0;
    end
    snp_buf.delete();
    cmp_buf.delete();
    dout_buf.delete();
    req_valid = 1'b0;
    rsp_valid = 1'b0;
    din_valid = 1'b0;
    snp_credit = 1'b0;
    cmp_credit = 1'b0;
    dout_credit = 1'b0;
    req_flit = '0;
    rsp_flit = '0;
    din_flit = '0;
    din_core = -1;
    din_first_sent = 1'b0;
    din_credit_from.delete();
    din_credit_beat.delete();
    din_beats_open.delete();
    issue_at.delete();
    beat1_due.delete();
    llc_closed_prev = 1'b0;
    sf_closed_prev  = 1'b0;
    llc_any_closed_cycles = 0;
    sf_any_closed_cycles = 0;
  endfunction

  function void clear_measure();
    lookups = 0;
    first_lookups = 0;
    misses_done = 0;
    grants_done = 0;
    req_waiting = 0;
    req_starved = 0;
    measure_start = tb_cycle;
  endfunction

  // Backpressure on every link: the chance that a flit is taken, a credit is
  // handed back and a flit is offered in a cycle
  function void set_backpressure(int unsigned percent);
    send_percent = percent;
    for (int link = 0; link < 3; link++) begin
      out_take_percent[link]   = percent;
      out_credit_percent[link] = percent;
    end
  endfunction

  function bit in_credits_full();
    return req_credits == SpecReqCredits && rsp_credits == SpecRspCredits &&
        din_credits == SpecDinCredits;
  endfunction

  // Credit pulses and flits from the block, sampled before the clock edge
  function void sample (logic req_credit, logic snp_valid, mesh_snp_t snp, logic cmp_valid,
                        mesh_cmp_out_t cmp, logic rsp_credit, logic din_credit, logic dout_valid,
                        mesh_dat_out_t dout, obs_t obs);
    if ((req_credit || rsp_credit || din_credit) && first_credit == 0) first_credit = tb_cycle;
    if (req_credit) begin
      req_credits++;
      credit_pulses[0]++;
      if (req_credits > SpecReqCredits)
        tb_error($sformatf("request credits held by the mesh rose to %0d", req_credits));
    end
    if (rsp_credit) rsp_credit_due.push_back(tb_cycle + in_credit_delay);
    if (din_credit) din_credit_due.push_back(tb_cycle + in_credit_delay);

    // Take the inbound credits whose return path has run out
    while (rsp_credit_due.size() > 0 && rsp_credit_due[0] <= tb_cycle) begin
      void'(rsp_credit_due.pop_front());
      rsp_credits++;
      credit_pulses[1]++;
      if (rsp_credits > SpecRspCredits)
        tb_error($sformatf("completion-in credits held by the mesh rose to %0d", rsp_credits));
    end
    while (din_credit_due.size() > 0 && din_credit_due[0] <= tb_cycle) begin
      void'(din_credit_due.pop_front());
      note_din_credit();
      din_credits++;
      credit_pulses[2]++;
      if (din_credits > SpecDinCredits)
        tb_error($sformatf("data-in credits held by the mesh rose to %0d", din_credits));
    end

    if (snp_valid) begin
      take_credit(LinkSnp, "snoop");
      snp_buf.push_back(snp);
      flits_in[LinkSnp]++;
      if (int'(snp.core) >= cores.size())
        tb_error($sformatf("snoop to core %0d, which does not exist", snp.core));
      tb_debug($sformatf(
               "snoop %s %s to core %0d id %0d",
               snp_str(
                   snp.op
               ),
               addr_str(
                   snp.addr
               ),
               snp.core,
               snp.home_id
               ));
    end
    if (cmp_valid) begin
      take_credit(LinkCmp, "completion");
      cmp_buf.push_back(cmp);
      case (cmp.op)
        CmpGrant: model.note_response(int'(cmp.core), int'(cmp.txn), "GRANT", 1'b1);
        CmpWbPull: model.note_pull(int'(cmp.core), int'(cmp.txn));
        CmpWbDone: model.note_response(int'(cmp.core), int'(cmp.txn), "WB_DONE", 1'b0);
        CmpError: model.note_response(int'(cmp.core), int'(cmp.txn), "ERROR", 1'b0);
        default: ;
      endcase
      flits_in[LinkCmp]++;
      tb_debug($sformatf(
               "completion %0d to core %0d txn %0d id %0d", cmp.op, cmp.core, cmp.txn, cmp.home_id
               ));
    end
    if (dout_valid) begin
      take_credit(LinkDout, "data-out");
      dout_buf.push_back(dout);
      flits_in[LinkDout]++;
      if (dout.beat == 1'b0) model.note_response(int'(dout.core), int'(dout.txn), "data", 1'b1);
      watch_beat(dout);
    end
    watch_obs(obs);
  endfunction

  // Pair each data-in credit with the oldest beat still owed one. The credits handed out after
  // reset pair with none.
  function void note_din_credit();
    longint unsigned beat;
    int unsigned latency;
    beat = 0;
    if (din_beats_open.size() > 0) begin
      beat = din_beats_open.pop_front();
      latency = int'(tb_cycle - 1 - beat);
      if (din_returns == 0 || latency < din_return_min) din_return_min = latency;
      if (latency > din_return_max) din_return_max = latency;
      din_returns++;
    end
    din_credit_from.push_back(tb_cycle + din_credit_delay);
    din_credit_beat.push_back(beat);
  endfunction

  function bit din_credit_ready();
    return din_credit_from.size() > 0 && din_credit_from[0] <= tb_cycle;
  endfunction

  // A beat driven now is on the link in this cycle
  function void use_din_credit();
    longint unsigned freed_by;
    int unsigned loop_cycles;
    void'(din_credit_from.pop_front());
    freed_by = din_credit_beat.pop_front();
    if (freed_by != 0) begin
      loop_cycles = int'(tb_cycle - freed_by);
      if (din_loops == 0 || loop_cycles < din_loop_min) din_loop_min = loop_cycles;
      din_loops++;
    end
    din_beats_open.push_back(tb_cycle);
  endfunction

  function void clear_din_loop();
    din_return_min = 0;
    din_return_max = 0;
    din_returns = 0;
    din_loop_min = 0;
    din_loops = 0;
  endfunction

  function void take_credit(int unsigned link, string name);
    if (out_held[link] == 0) tb_error($sformatf("%s flit sent without a credit", name));
    else out_held[link]--;
  endfunction

  // The observation port is registered, so a sample shows the cycle before
  function void watch_obs(obs_t obs);
    int unsigned key;
    longint unsigned cycle;
    cycle = tb_cycle - 1;
    if (obs.issue_valid && cycle > measure_start) begin
      lookups++;
      if (obs.issue_first) first_lookups++;
    end
    model.note_pass(obs);
    if (obs.issue_valid && obs.issue_first) begin
      model.note_issue(obs);
      if (obs.issue_req != ReqWriteback) begin
        key = int'(obs.issue_core) * 256 + int'(obs.issue_txn);
        issue_at[key] = cycle;
      end
    end

    if (obs.llc_blocks_closed || obs.sf_blocks_closed) model.last_closed = cycle;
    if (obs.llc_blocks_closed && !llc_closed_prev) llc_closed_from = cycle;
    if (!obs.llc_blocks_closed && llc_closed_prev)
      llc_windows.push_back(int'(cycle - llc_closed_from));
    if (obs.sf_blocks_closed && !sf_closed_prev) sf_closed_from = cycle;
    if (!obs.sf_blocks_closed && sf_closed_prev)
      sf_windows.push_back(int'(cycle - sf_closed_from));
    llc_closed_prev = obs.llc_blocks_closed;
    sf_closed_prev  = obs.sf_blocks_closed;

    // Count cycles with any block closed, owner writes included
    if (obs.llc_any_closed) llc_any_closed_cycles++;
    if (obs.sf_any_closed) sf_any_closed_cycles++;
  endfunction

  // Latency of the first beat, measured where it crosses the port
  function void watch_beat(mesh_dat_out_t flit);
    int unsigned key;
    int unsigned latency;
    line_addr_t addr;
    string what;

    // Beat 1 of every line follows beat 0 in the next cycle
    key = int'(flit.core) * 256 + int'(flit.txn);
    if (flit.beat == 1'b1) begin
      if (!beat1_due.exists(key))
        tb_error($sformatf("core %0d txn %0d: beat 1 without beat 0", flit.core, flit.txn));
      else if (beat1_due[key] != tb_cycle)
        tb_error($sformatf(
                 "core %0d txn %0d: beat 1 %0d cycles after beat 0",
                 flit.core,
                 flit.txn,
                 tb_cycle - beat1_due[key] + 1
                 ));
      beat1_due.delete(key);
      return;
    end
    if (beat1_due.exists(key))
      tb_error($sformatf("core %0d txn %0d: beat 0 again before beat 1", flit.core, flit.txn));
    beat1_due[key] = tb_cycle + 1;

    if (int'(flit.core) >= cores.size() || !cores[flit.core].txns.exists(int'(flit.txn))) return;
    addr = cores[flit.core].txns[int'(flit.txn)].addr;
    what = $sformatf("core %0d txn %0d %s", flit.core, flit.txn, addr_str(addr));

    if (!issue_at.exists(key)) begin
      tb_error($sformatf("%s: data with no issue seen on the observation port", what));
      return;
    end
    latency = int'(tb_cycle - issue_at[key]);
    grants_done++;
    if (model.disturbed_since(addr, issue_at[key])) begin
      reads_disturbed++;
      if (model.last_mem_read.exists(addr) && model.last_mem_read[addr] >= issue_at[key])
        misses_done++;
      if (latency < SpecHitLatency)
        tb_error($sformatf("%s: data after %0d cycles, sooner than a hit", what, latency));
    end else begin
      hits++;
      model.note_hit(int'(flit.core), int'(flit.txn), addr, issue_at[key]);
      if (hits == 1 || latency < hit_latency_min) hit_latency_min = latency;
      if (latency > hit_latency_max) hit_latency_max = latency;
      if (latency != SpecHitLatency)
        tb_error($sformatf("%s: read hit returned its first beat after %0d cycles", what, latency));
    end
    issue_at.delete(key);
  endfunction

  // Hand the waiting flits to the cores and give credits back
  function void deliver();
    if (snp_buf.size() > 0 && rng.chance(out_take_percent[LinkSnp])) begin
      mesh_snp_t flit;
      flit = snp_buf.pop_front();
      if (int'(flit.core) < cores.size()) cores[flit.core].on_snoop(flit);
      out_owed[LinkSnp]++;
    end
    if (cmp_buf.size() > 0 && rng.chance(out_take_percent[LinkCmp])) begin
      mesh_cmp_out_t flit;
      flit = cmp_buf.pop_front();
      if (int'(flit.core) < cores.size()) cores[flit.core].on_cmp(flit);
      else tb_error($sformatf("completion to core %0d, which does not exist", flit.core));
      out_owed[LinkCmp]++;
    end
    if (dout_buf.size() > 0 && rng.chance(out_take_percent[LinkDout])) begin
      mesh_dat_out_t flit;
      flit = dout_buf.pop_front();
      if (int'(flit.core) < cores.size()) cores[flit.core].on_dout(flit);
      else tb_error($sformatf("data beat to core %0d, which does not exist", flit.core));
      out_owed[LinkDout]++;
    end
  endfunction

  function void drive();
    int unsigned count;
    count = cores.size();

    // Hand out owed credits on the outbound links
    snp_credit = 1'b0;
    cmp_credit = 1'b0;
    dout_credit = 1'b0;
    if (out_owed[LinkSnp] > out_keep[LinkSnp] &&
        rng.chance(out_credit_percent[LinkSnp])) begin
      snp_credit = 1'b1;
      out_owed[LinkSnp]--;
      out_held[LinkSnp]++;
    end
    if (out_owed[LinkCmp] > out_keep[LinkCmp] &&
        rng.chance(out_credit_percent[LinkCmp])) begin
      cmp_credit = 1'b1;
      out_owed[LinkCmp]--;
      out_held[LinkCmp]++;
    end
    if (out_owed[LinkDout] > out_keep[LinkDout] &&
        rng.chance(out_credit_percent[LinkDout])) begin
      dout_credit = 1'b1;
      out_owed[LinkDout]--;
      out_held[LinkDout]++;
    end

    // Request link, counting cycles in which a waiting request has no credit
    req_valid = 1'b0;
    foreach (cores[index]) begin
      if (cores[index].req_q.size() > 0) begin
        req_waiting++;
        if (req_credits == 0) req_starved++;
        break;
      end
    end
    if (req_credits > 0 && rng.chance(send_percent)) begin
      for (int step = 0; step < count; step++) begin
        int unsigned index;
        index = (rr_req + step) % count;
        if (cores[index].req_q.size() > 0) begin
          req_flit  = cores[index].req_q.pop_front();
          req_valid = 1'b1;
          model.note_arrival(req_flit);
          req_credits--;
          reqs_sent++;
          rr_req = index + 1;
          break;
        end
      end
    end

    // Completion-in link
    rsp_valid = 1'b0;
    foreach (cores[index]) begin
      if (cores[index].rsp_q.size() > 0) begin
        if (rsp_credits == 0) rsp_starved++;
        break;
      end
    end
    if (rsp_credits > 0 && !rsp_hold && rng.chance(send_percent)) begin
      for (int step = 0; step < count; step++) begin
        int unsigned index;
        index = (rr_rsp + step) % count;
        if (cores[index].rsp_q.size() > 0) begin
          core_rsp_t rsp;
          rsp = cores[index].rsp_q.pop_front();
          rsp_flit = rsp.flit;
          rsp_valid = 1'b1;
          rsp_credits--;
          if (rsp.is_ack) begin
            cores[index].ack_sent(rsp.addr);
            model.note_ack(rsp.addr);
          end
          rr_rsp = index + 1;
          break;
        end
      end
    end

    // Data-in link: the two beats of a line follow each other
    din_valid = 1'b0;
    foreach (cores[index]) begin
      if (cores[index].din_q.size() > 0) begin
        if (din_credits == 0) din_starved++;
        break;
      end
    end
    if (din_core < 0) begin
      for (int step = 0; step < count; step++) begin
        int unsigned index;
        index = (rr_din + step) % count;
        if (cores[index].din_q.size() > 0 && !din_hold_core.exists(index)) begin
          din_core = int'(index);
          rr_din   = index + 1;
          break;
        end
      end
    end
    if (din_core >= 0 && din_credit_ready() && !din_hold && rng.chance(send_percent)) begin
      core_din_t line;
      line = cores[din_core].din_q[0];
      din_flit.home_id = line.home_id;
      din_flit.core = core_id_t'(din_core);
      din_valid = 1'b1;
      din_credits--;
      use_din_credit();
      if (!din_first_sent) begin
        din_flit.beat  = 1'b0;
        din_flit.data  = line.data[BeatWidth-1:0];
        din_first_sent = 1'b1;
      end else begin
        din_flit.beat  = 1'b1;
        din_flit.data  = line.data[LineWidth-1:BeatWidth];
        din_first_sent = 1'b0;
        void'(cores[din_core].din_q.pop_front());
        din_core = -1;
      end
    end
  endfunction

  function void step();
    deliver();
    foreach (cores[index]) cores[index].step();
    drive();
    model.step(idle() && !model.mem_busy);
  endfunction

  function bit idle();
    foreach (cores[index]) if (!cores[index].idle()) return 1'b0;
    return snp_buf.size() == 0 && cmp_buf.size() == 0 && dout_buf.size() == 0;
  endfunction
endclass
