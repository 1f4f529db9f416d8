// AXI4 memory subordinate with per-ID order and random backpressure

localparam logic [1:0] AxiRespSlvErr = 2'b10;

typedef struct {
  axi_id_t         id;
  line_addr_t      addr;
  longint unsigned due;
  int unsigned     beats;
} axi_job_t;

class rl_tb_axi_mem;
  rl_tb_model model;
  rl_tb_rng rng;

  int unsigned latency;
  int unsigned write_latency;
  int unsigned ready_percent;
  int unsigned valid_percent;

  // Interleave read beats of different IDs, and answer the next access of
  // a listed line with SLVERR
  bit interleave;
  bit fail_read[line_addr_t];
  bit fail_write[line_addr_t];
  int unsigned read_errors;
  int unsigned write_errors;
  int unsigned interleaved;

  line_t mem[line_addr_t];

  axi_job_t rd_jobs[$];
  axi_job_t wr_jobs[$];
  axi_ax_t aw_q[$];
  beat_t w_data[$];
  int unsigned w_beat;
  int unsigned wr_open[line_addr_t];

  bit r_busy;
  int unsigned r_index;
  int unsigned r_beat;
  bit b_busy;
  int unsigned b_index;

  axi_req_t prev_req;
  axi_rsp_t prev_rsp;
  axi_rsp_t rsp;

  int unsigned reads;
  int unsigned writes;

  // Addresses read and lines written, in port order, for the isolation tests
  line_addr_t read_log[$];
  line_t write_log[$];
  bit keep_logs;

  // Lines of completed reads, each with the writes then awaiting their response
  line_addr_t read_done_log[$];
  int unsigned read_done_backlog[$];
  bit ready_low_seen;
  int unsigned steps;
  longint unsigned r_beats;

  function new(rl_tb_model model, int unsigned seed);
    this.model = model;
    rng = new(seed * 131 + 17);
    latency = 80;
    write_latency = 20;
    ready_percent = 100;
    valid_percent = 100;
    reset();
  endfunction

  function void reset();
    rd_jobs.delete();
    wr_jobs.delete();
    aw_q.delete();
    w_data.delete();
    wr_open.delete();
    w_beat = 0;
    steps = 0;
    r_busy = 1'b0;
    b_busy = 1'b0;
    prev_req = '0;
    prev_rsp = '0;
    rsp = '0;
  endfunction

  function void set_backpressure(int unsigned percent);
    ready_percent = percent;
    valid_percent = percent;
  endfunction

  function line_t read_line(line_addr_t addr);
    return mem.exists(addr) ? mem[addr] : line_value(addr, 0);
  endfunction

  function int unsigned writes_open();
    return aw_q.size() + wr_jobs.size();
  endfunction

  function bit idle();
    return rd_jobs.size() == 0 && wr_jobs.size() == 0 && aw_q.size() == 0 && w_data.size() == 0;
  endfunction

  function void check_ax(axi_ax_t ax, string channel);
    if (ax.len != AxiLenLine || ax.size != AxiSize32B || ax.burst != AxiBurstIncr)
      tb_error($sformatf(
               "%s 0x%0h: len %0d size %0d burst %0d, not one line of two beats",
               channel,
               ax.addr,
               ax.len,
               ax.size,
               ax.burst
               ));
    if (ax.lock != 1'b0 || ax.cache != 4'b0011 || ax.prot != 3'b010 || ax.qos != 4'h0)
      tb_error($sformatf(
               "%s 0x%0h: lock %0d cache %b prot %b qos %0d",
               channel,
               ax.addr,
               ax.lock,
               ax.cache,
               ax.prot,
               ax.qos
               ));
    if (ax.addr[LineOffsetWidth-1:0] != '0)
      tb_error($sformatf("%s 0x%0h: address not line aligned", channel, ax.addr));
  endfunction

  // Check that a stalled valid holds its payload
  function void check_stable(axi_req_t req);
    if (prev_req.ar_valid && !prev_rsp.ar_ready && (!req.ar_valid || req.ar != prev_req.ar))
      tb_error("AR dropped or changed while stalled");
    if (prev_req.aw_valid && !prev_rsp.aw_ready && (!req.aw_valid || req.aw != prev_req.aw))
      tb_error("AW dropped or changed while stalled");
    if (prev_req.w_valid && !prev_rsp.w_ready && (!req.w_valid || req.w != prev_req.w))
      tb_error("W dropped or changed while stalled");
  endfunction

  // The first job of its ID, so responses on one ID keep their order
  function bit first_of_id(axi_job_t jobs[$], int unsigned index);
    for (int earlier = 0; earlier < index; earlier++) begin
      if (jobs[earlier].id == jobs[index].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function int pick_job(axi_job_t jobs[$]);
    int candidates[$];
    foreach (jobs[index]) begin
      if (jobs[index].due <= tb_cycle && first_of_id(jobs, index)) candidates.push_back(index);
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.below(candidates.size())];
  endfunction

  function void step(axi_req_t req);
    line_addr_t addr;

    check_stable(req);
    // A registered ready rises in the first cycle after reset
    if (steps < 2) steps++;
    else if (!req.r_ready || !req.b_ready) begin
      if (!ready_low_seen) tb_error("RREADY or BREADY low outside reset");
      ready_low_seen = 1'b1;
    end

    // Read address
    if (req.ar_valid && rsp.ar_ready) begin
      check_ax(req.ar, "AR");
      addr = line_addr_t'(req.ar.addr >> LineOffsetWidth);
      if (wr_open.exists(addr) && wr_open[addr] > 0)
        tb_error($sformatf("AR %s while a write of the line awaits its response", addr_str(addr)));
      rd_jobs.push_back('{id: req.ar.id, addr: addr, due: tb_cycle + 64'(latency), beats: 0});
      model.note_mem_read(addr);
      if (keep_logs) read_log.push_back(addr);
      reads++;
    end

    // Write address and data
    if (req.aw_valid && rsp.aw_ready) begin
      check_ax(req.aw, "AW");
      addr = line_addr_t'(req.aw.addr >> LineOffsetWidth);
      if (wr_open.exists(addr) && wr_open[addr] > 0)
        tb_error($sformatf(
                 "AW %s while an earlier write of the line awaits its response", addr_str(addr)));
      wr_open[addr] = wr_open.exists(addr) ? wr_open[addr] + 1 : 1;
      aw_q.push_back(req.aw);
    end
    if (req.w_valid && rsp.w_ready) begin
      if (req.w.strb != '1) tb_error("W beat with a partial strobe");
      if (req.w.last != (w_beat == 1))
        tb_error($sformatf("WLAST %0d on beat %0d", req.w.last, w_beat));
      w_data.push_back(req.w.data);
      w_beat = (w_beat + 1) % 2;
    end
    while (aw_q.size() > 0 && w_data.size() >= 2) begin
      axi_ax_t aw;
      line_t   line;
      aw = aw_q.pop_front();
      line[BeatWidth-1:0] = w_data.pop_front();
      line[LineWidth-1:BeatWidth] = w_data.pop_front();
      addr = line_addr_t'(aw.addr >> LineOffsetWidth);
      model.check_mem_write(addr, line);
      if (keep_logs) write_log.push_back(line);
      mem[addr] = line;
      wr_jobs.push_back('{id: aw.id, addr: addr, due: tb_cycle + 64'(write_latency), beats: 0});
      writes++;
    end

    // Read data and write response handshakes
    if (rsp.r_valid && req.r_ready) begin
      r_beats++;
      foreach (rd_jobs[index]) if (index != r_index && rd_jobs[index].beats == 1) interleaved++;
      rd_jobs[r_index].beats++;
      if (rd_jobs[r_index].beats == 2) begin
        addr = rd_jobs[r_index].addr;
        model.note_mem_result(addr, rsp.r.resp != AxiRespOkay);
        if (keep_logs) begin
          read_done_log.push_back(addr);
          read_done_backlog.push_back(writes_open());
        end
        if (rsp.r.resp != AxiRespOkay) begin
          fail_read.delete(addr);
          read_errors++;
        end
        rd_jobs.delete(r_index);
        r_busy = 1'b0;
      end
      if (interleave) r_busy = 1'b0;
    end
    if (rsp.b_valid && req.b_ready) begin
      addr = wr_jobs[b_index].addr;
      if (rsp.b.resp != AxiRespOkay) begin
        fail_write.delete(addr);
        write_errors++;
      end
      wr_open[addr]--;
      wr_jobs.delete(b_index);
      b_busy = 1'b0;
    end

    prev_req = req;
    prev_rsp = rsp;
    model.mem_busy = !idle();

    // Next cycle: ready signals
    rsp.ar_ready = rng.chance(ready_percent);
    rsp.aw_ready = rng.chance(ready_percent);
    rsp.w_ready = rng.chance(ready_percent);

    // Next cycle: read data, held while stalled
    if (!(prev_rsp.r_valid && !req.r_ready)) begin
      rsp.r_valid = 1'b0;
      if (!r_busy) begin
        int pick;
        pick = pick_job(rd_jobs);
        if (pick >= 0) begin
          r_busy  = 1'b1;
          r_index = pick;
        end
      end
      if (r_busy && rng.chance(valid_percent)) begin
        line_t line;
        r_beat = rd_jobs[r_index].beats;
        line = read_line(rd_jobs[r_index].addr);
        rsp.r_valid = 1'b1;
        rsp.r.id = rd_jobs[r_index].id;
        rsp.r.data = line[r_beat*BeatWidth+:BeatWidth];
        rsp.r.resp = fail_read.exists(rd_jobs[r_index].addr) ? AxiRespSlvErr : AxiRespOkay;
        rsp.r.last = (r_beat == 1);
      end
    end

    // Next cycle: write response, held while stalled
    if (!(prev_rsp.b_valid && !req.b_ready)) begin
      rsp.b_valid = 1'b0;
      if (!b_busy) begin
        int pick;
        pick = pick_job(wr_jobs);
        if (pick >= 0) begin
          b_busy  = 1'b1;
          b_index = pick;
        end
      end
      if (b_busy && rng.chance(valid_percent)) begin
        rsp.b_valid = 1'b1;
        rsp.b.id = wr_jobs[b_index].id;
        rsp.b.resp = fail_write.exists(wr_jobs[b_index].addr) ? AxiRespSlvErr : AxiRespOkay;
      end
    end
  endfunction
endclass
