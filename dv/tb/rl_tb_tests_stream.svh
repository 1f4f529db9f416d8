// Misses of one domain beside all-hit traffic

localparam int unsigned StreamDomain = 1;
localparam int unsigned StreamOpen = 4;
localparam int unsigned StreamReserve = 8;
localparam int unsigned StreamPhaseCycles = 8000;
localparam int unsigned StreamStages = 11;
localparam int unsigned StreamLink = 2;
localparam int unsigned StreamLastBeat = 1;

typedef struct {
  int unsigned     core;
  int              uid;
  int unsigned     txn;
  req_op_e         op;
  line_addr_t      addr;
  int unsigned     phase;
  longint unsigned issued;
  longint unsigned sent;
  longint unsigned first_pass;
  longint unsigned last_pass;
  int unsigned     passes;
  bit              done;
  longint unsigned finished;
  bit              error;
  bit              with_data;
  mesi_e           state;
} stream_req_t;

stream_req_t stream_reqs[$];
int unsigned stream_open[int unsigned];
int unsigned stream_fresh;
int unsigned stream_phase;
bit stream_record_on;
bit stream_d1_on;

function automatic bit stream_is_d1(int unsigned core);
  return domain_index(core) + 1 == StreamDomain;
endfunction

function automatic int unsigned stream_d1_cores();
  int unsigned count;
  count = 0;
  foreach (cores[core]) if (stream_is_d1(core)) count++;
  return count;
endfunction

// Time from the request flit to the completion at the core that the interface specification
// allows, as the test plan derives it
function automatic int unsigned stream_bound(req_op_e op);
  int unsigned others;
  int unsigned queue;
  int unsigned pass;
  int unsigned room_pass;
  int unsigned first_pass;
  int unsigned memory_read;
  int unsigned completion;
  int unsigned pulled;
  int unsigned snoop_round;
  int unsigned buffer_wait;
  int unsigned line_wait;
  others = TbCfg.NumTrackers - 1;
  queue = TbCfg.ReqQueueDepth;
  pass = pass_issue_term() + StreamStages;
  room_pass = room_issue_term() + StreamStages;
  first_pass = booking_issue_term() + StreamStages;
  memory_read = others + memory.latency + 2 * TbCfg.NumTrackers;
  completion = others + 1;
  pulled = 2 * NumCores + SpecDinCredits;

  // A write-back can find its line held by the read that granted it, until that read's fill
  // pass has placed the line, and then by a back-invalidation entry from one of the domain's
  // own filter victims, until the entry has written the core's data
  snoop_round = (TbCfg.NumTrackers + TbCfg.BinvShared) * stream_d1_cores() +
                cores[0].snoop_delay_max + 4;
  buffer_wait = 2 * others + memory.write_latency + TbCfg.WbEntries;
  line_wait = room_pass + snoop_round + pass + buffer_wait;
  if (op == ReqWriteback)
    return queue + line_wait + completion + pulled + room_pass + completion + StreamLink;

  // The grant travels with the fill, which goes to the requester ahead of its fill pass
  return queue + first_pass + memory_read + fill_forward_time() + StreamLastBeat + StreamLink;
endfunction

function automatic int unsigned stream_drain_bound();
  int unsigned read_bound;
  int unsigned writeback_bound;
  read_bound = stream_bound(ReqRdShared);
  writeback_bound = stream_bound(ReqWriteback);
  return read_bound > writeback_bound ? read_bound : writeback_bound;
endfunction

function automatic int unsigned stream_key(int unsigned core, int unsigned txn);
  return core * 256 + txn;
endfunction

// Note the request flit and the passes of each request of the domain
task automatic stream_record();
  while (stream_record_on) begin
    tick(1);
    if (req_valid_i && req_flit_i.domain == domain_id_t'(StreamDomain)) begin
      int unsigned key;
      key = stream_key(int'(req_flit_i.core), int'(req_flit_i.txn));
      if (stream_open.exists(key) && stream_reqs[stream_open[key]].sent == 0)
        stream_reqs[stream_open[key]].sent = tb_cycle;
    end
    if (hold_is_pass(obs_o) && obs_o.issue_kind != PopBinvData &&
        obs_o.issue_domain == domain_id_t'(StreamDomain)) begin
      int unsigned key;
      key = stream_key(int'(obs_o.issue_core), int'(obs_o.issue_txn));
      if (stream_open.exists(key)) begin
        int unsigned index;
        index = stream_open[key];
        if (stream_reqs[index].passes == 0) stream_reqs[index].first_pass = tb_cycle;
        stream_reqs[index].last_pass = tb_cycle;
        stream_reqs[index].passes++;
      end
    end
  end
endtask

function automatic int unsigned stream_count_open();
  return stream_open.num();
endfunction

// Move finished requests of the domain out of the open set
function automatic void stream_collect();
  int unsigned keys[$];
  foreach (stream_open[key]) keys.push_back(key);
  foreach (keys[position]) begin
    int unsigned index;
    rl_tb_core l2;
    index = stream_open[keys[position]];
    l2 = cores[stream_reqs[index].core];
    if (!l2.done_log.exists(stream_reqs[index].uid)) continue;
    stream_reqs[index].done = 1'b1;
    stream_reqs[index].finished = l2.done_log[stream_reqs[index].uid].cycle;
    stream_reqs[index].error = l2.done_log[stream_reqs[index].uid].error;
    stream_reqs[index].with_data = l2.done_log[stream_reqs[index].uid].with_data;
    stream_reqs[index].state = l2.done_log[stream_reqs[index].uid].state;
    l2.done_log.delete(stream_reqs[index].uid);
    stream_open.delete(keys[position]);
  end
endfunction

function automatic void stream_send(int unsigned core, req_op_e op, line_addr_t addr);
  rl_tb_core l2;
  int uid;
  l2 = cores[core];
  uid = l2.issue(op, addr);
  if (uid < 0) return;
  stream_open[stream_key(core, (l2.next_txn - 1) % 256)] = stream_reqs.size();
  stream_reqs.push_back('{core: core, uid: uid, txn: (l2.next_txn - 1) % 256, op: op, addr: addr,
                          phase: stream_phase, issued: tb_cycle, sent: 0, first_pass: 0,
                          last_pass: 0, passes: 0, done: 1'b0, finished: 0, error: 1'b0,
                          with_data: 1'b0, state: MesiI});
endfunction

// Domain 1 keeps StreamOpen requests open: a write-back of a line that it holds modified, or a
// read of a line that it never read before
task automatic stream_run_d1();
  int unsigned next;
  next = 0;
  while (stream_d1_on) begin
    stream_collect();
    foreach (cores[core]) begin
      line_addr_t addr;
      if (!stream_is_d1(core)) continue;
      while (cores[core].pick_line(MesiS, addr)) void'(cores[core].drop(addr));
      while (cores[core].pick_line(MesiE, addr)) void'(cores[core].drop(addr));
      if (stream_count_open() < StreamOpen && cores[core].pick_line(MesiM, addr))
        stream_send(core, ReqWriteback, addr);
    end

    // Start fresh reads in turn from the domain's cores
    for (int unsigned step = 0; step < NumCores && stream_count_open() < StreamOpen; step++) begin
      int unsigned core;
      line_addr_t addr;
      int unsigned count_before;
      core = (next + step) % NumCores;
      if (!stream_is_d1(core)) continue;
      addr = tb_addr(StreamDomain, stream_fresh % 4, (stream_fresh / 4) % TbCfg.BlockSets,
                     100 + stream_fresh / 64);
      count_before = stream_reqs.size();
      stream_send(core, traffic_rng.chance(50) ? ReqRdShared : ReqRdUnique, addr);
      if (stream_reqs.size() > count_before) begin
        stream_fresh++;
        next = core + 1;
      end
    end
    tick(1);
  end
endtask

// Drop the clean own lines of the other domains, so that their reads go on hitting
function automatic void stream_drop_hits(bit exclusive_too);
  foreach (cores[core]) begin
    if (stream_is_d1(core)) continue;
    for (int unsigned index = 0; index < all_hit_lines; index++) begin
      line_addr_t addr;
      mesi_e state;
      addr = own_line(core, index);
      if (cores[core].line_busy.exists(addr)) continue;
      state = cores[core].state_of(addr);
      if (state == MesiS || (exclusive_too && state == MesiE)) void'(cores[core].drop(addr));
      if (cores[core].state_of(addr) == MesiI) read_only_done.delete(addr);
    end
  end
endfunction

task automatic test_miss_under_hit_stream();
  string phase_names[2];
  string short_names[3];
  req_op_e ops[3];
  core_done_t done;
  bit error;
  longint unsigned calm[3];
  int unsigned checked;
  int unsigned over;
  int unsigned wrong;
  int unsigned still_open;
  int unsigned credit_wait;
  int unsigned hit_grants;
  int unsigned hit_passes;

  phase_names = '{"reads", "mix"};
  short_names = '{"rds", "rdu", "wb"};
  ops = '{ReqRdShared, ReqRdUnique, ReqWriteback};
  watchdog_limit = 400000;
  start_block(4);
  traffic_domains = 4;
  all_hit_lines = NumCores > 8 ? 4 : 16;
  reg_write(reg_reserve(StreamDomain), StreamReserve, error);
  expect_true(!error, "reservation of domain 1 written");
  foreach (cores[core]) begin
    if (stream_is_d1(core)) traffic_skip[core] = 1'b1;
    else cores[core].keep_log = 1'b0;
  end
  tb_info($sformatf("%0d cores of other domains run hits, %0d cores of domain %0d send misses",
                    NumCores - stream_d1_cores(), stream_d1_cores(), StreamDomain));

  // Latency of each kind on the idle block
  stream_fresh = 0;
  begin
    line_addr_t addr;
    addr = tb_addr(StreamDomain, 3, 15, 90);
    do_request(0, ReqRdShared, addr, done);
    calm[0] = done.cycle - done.start;
    void'(cores[0].drop(addr));
    addr = tb_addr(StreamDomain, 3, 14, 90);
    do_request(0, ReqRdUnique, addr, done);
    calm[1] = done.cycle - done.start;
    do_request(0, ReqWriteback, addr, done);
    calm[2] = done.cycle - done.start;
  end
  tb_info($sformatf("idle block: RD_SHARED miss %0d cycles, RD_UNIQUE miss %0d, WRITEBACK %0d",
                    calm[0], calm[1], calm[2]));
  foreach (ops[kind])
  tb_info($sformatf("bound from the request flit to the completion: %s %0d cycles",
                    req_str(ops[kind]), stream_bound(ops[kind])));

  // Place the lines of the other domains
  traffic_mix = MixAllHit;
  traffic_percent = 100;
  traffic_issued = 0;
  traffic_limit = (NumCores - stream_d1_cores()) * all_hit_lines * 2;
  traffic_on = 1'b1;
  while (traffic_issued < traffic_limit) tick(10);
  traffic_on = 1'b0;
  wait_idle(20000);
  empty_caches();
  read_only_done.delete();
  tb_info("all-hit lines placed in the LLC");

  stream_reqs.delete();
  stream_open.delete();
  stream_record_on = 1'b1;
  fork
    stream_record();
  join_none

  // Phase 0: read hits only, phase 1: the all-hit mix
  hit_grants = mesh.grants_done;
  hit_passes = 0;
  stream_phase = 0;
  traffic_mix = MixReadOnly;
  traffic_issued = 0;
  traffic_limit = 1 << 30;
  traffic_on = 1'b1;
  stream_d1_on = 1'b1;
  fork
    stream_run_d1();
  join_none
  for (int unsigned phase = 0; phase < 2; phase++) begin
    longint unsigned phase_start;
    stream_phase = phase;
    if (phase == 1) begin
      stream_drop_hits(1'b1);
      traffic_mix = MixAllHit;
    end
    phase_start = tb_cycle;
    while (tb_cycle - phase_start < StreamPhaseCycles) begin
      if (phase == 0) stream_drop_hits(1'b1);
      else stream_drop_hits(1'b0);
      tick(1);
      if (hold_is_pass(obs_o) && obs_o.issue_domain != domain_id_t'(StreamDomain)) hit_passes++;
    end
    tb_info($sformatf("phase %s done: %0d requests of domain %0d sent so far, %0d open",
                      phase_names[phase], stream_reqs.size(), StreamDomain, stream_count_open()));
  end
  stream_d1_on = 1'b0;
  traffic_on = 1'b0;
  tb_info($sformatf("%0d passes of other domains in %0d cycles", hit_passes,
                    2 * StreamPhaseCycles));

  // Give the open requests their bound, then count what is left
  begin
    longint unsigned drain_start;
    drain_start = tb_cycle;
    while (stream_count_open() > 0 && tb_cycle - drain_start < stream_drain_bound()) begin
      tick(1);
      stream_collect();
    end
  end
  stream_collect();
  still_open = stream_count_open();
  foreach (stream_open[key]) begin
    stream_req_t request;
    request = stream_reqs[stream_open[key]];
    tb_info($sformatf(
            "still open: core %0d txn %0d %s %s, sent at %0d, %0d passes (first %0d, last %0d), now %0d",
            request.core, request.txn, req_str(request.op), addr_str(request.addr), request.sent,
            request.passes, request.first_pass, request.last_pass, tb_cycle));
  end
  wait_idle(20000);
  stream_record_on = 1'b0;
  tick(2);

  // Each request of the domain against its bound
  checked = 0;
  over = 0;
  wrong = 0;
  credit_wait = 0;
  for (int unsigned phase = 0; phase < 2; phase++) begin
    foreach (ops[kind]) begin
      int unsigned count;
      int unsigned longest;
      int unsigned longest_first;
      int unsigned longest_span;
      int unsigned bound;
      count = 0;
      longest = 0;
      longest_first = 0;
      longest_span = 0;
      bound = stream_bound(ops[kind]);
      foreach (stream_reqs[index]) begin
        stream_req_t request;
        int unsigned took;
        request = stream_reqs[index];
        if (request.phase != phase || request.op != ops[kind] || !request.done) continue;
        count++;
        checked++;
        if (request.sent == 0 || request.sent < request.issued) begin
          wrong++;
          tb_error($sformatf("core %0d txn %0d %s: request flit not seen", request.core,
                             request.txn, req_str(request.op)));
          continue;
        end
        if (request.sent - request.issued > credit_wait)
          credit_wait = request.sent - request.issued;
        took = request.finished - request.sent;
        if (took > longest) longest = took;
        if (request.passes > 0 && request.first_pass - request.sent > longest_first)
          longest_first = request.first_pass - request.sent;
        if (request.passes > 0 && request.last_pass - request.first_pass > longest_span)
          longest_span = request.last_pass - request.first_pass;

        // Completion as the coherence table gives it, for a line that no core holds
        if (request.error || (request.op == ReqWriteback ? request.with_data :
            !request.with_data || request.state != (request.op == ReqRdUnique ? MesiM : MesiE))) begin
          wrong++;
          tb_error($sformatf("core %0d txn %0d %s %s: completed with error %0b, data %0b, state %s",
                             request.core, request.txn, req_str(request.op),
                             addr_str(request.addr), request.error, request.with_data,
                             mesi_str(request.state)));
        end
        if (took > bound) begin
          if (over < 8)
            tb_info($sformatf(
                    "over the bound: phase %s core %0d txn %0d %s %s took %0d cycles (sent %0d, first pass +%0d, last pass +%0d, %0d passes)",
                    phase_names[phase], request.core, request.txn, req_str(request.op),
                    addr_str(request.addr), took, request.sent, request.first_pass - request.sent,
                    request.last_pass - request.sent, request.passes));
          over++;
        end
      end
      tb_info($sformatf(
              "phase %s %s: %0d done, longest %0d cycles (bound %0d), first pass at most %0d after the flit, last pass at most %0d after the first",
              phase_names[phase], req_str(ops[kind]), count, longest, bound, longest_first,
              longest_span));
      $display("MEASURE stream_%s_%s_longest %0d %0d", phase_names[phase], short_names[kind],
               longest, bound);
      expect_true(count >= 5, $sformatf("%0d %s requests of domain %0d done in phase %s", count,
                                        req_str(ops[kind]), StreamDomain, phase_names[phase]));
    end
  end
  tb_info($sformatf("%0d requests of domain %0d checked, %0d over their bound, %0d wrong, %0d still open; a request waited at most %0d cycles for its request credit",
                    checked, StreamDomain, over, wrong, still_open, credit_wait));
  $display("MEASURE stream_over_bound %0d 0", over);
  $display("MEASURE stream_still_open %0d 0", still_open);
  $display("MEASURE stream_credit_wait %0d -", credit_wait);
  $display("MEASURE stream_grants_per_cycle %0.3f -",
           real'(mesh.grants_done - hit_grants) / real'(2 * StreamPhaseCycles));
  expect_true(over == 0, $sformatf("%0d requests of domain %0d over their bound", over,
                                   StreamDomain));
  expect_true(still_open == 0, $sformatf("%0d requests of domain %0d still open at the end",
                                         still_open, StreamDomain));
  expect_true(checked + still_open == stream_reqs.size(), $sformatf(
              "%0d requests sent, %0d checked", stream_reqs.size(), checked));

  // Data of every line against the model
  foreach (cores[core]) cores[core].keep_log = 1'b1;
  traffic_skip.delete();
  empty_caches();
  final_check(4);
  wait_idle(5000);
endtask

task automatic run_stream_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "miss_under_hit_stream": test_miss_under_hit_stream();
    default: found = 1'b0;
  endcase
endtask
