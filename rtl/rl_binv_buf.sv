// Back-invalidation buffer

module rl_binv_buf
  import rl_pkg::*;
  import rl_onehot_pkg::*;
#(
    parameter  rl_cfg_t     Cfg        = RlCfgLarge,
    localparam int unsigned Entries    = Cfg.BinvShared + Cfg.BinvReserve,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Shared field types are sized for the large build, and a pass result carries much that
    // this buffer does not need
    /* verilator lint_off UNUSEDSIGNAL */

    // Pushes
    input  logic                          push_valid_i,
    input  binv_push_t                    push_i,
    output logic       [MaxBinvWidth-1:0] push_id_o,
    output logic                          binv_avail_o,
    input  logic                          mig_push_valid_i,
    input  binv_push_t                    mig_push_i,
    output logic                          reserve_free_o,

    // Snoops and their answers
    output logic         snp_valid_o,
    input  logic         snp_ready_i,
    output mesh_snp_t    snp_o,
    input  logic         rsp_valid_i,
    output logic         rsp_ready_o,
    input  mesh_cmp_in_t rsp_i,
    input  logic         din_valid_i,
    input  mesh_dat_in_t din_i,

    // Dirty-data pass
    output logic         op_valid_o,
    input  logic         op_ready_i,
    output pipe_op_t     op_o,
    input  logic         lbuf_rd_en_i,
    input  home_id_t     lbuf_rd_id_i,
    output line_t        lbuf_rd_data_o,
    input  logic         result_valid_i,
    input  pipe_result_t result_i,
    input  logic         commit_i,

    // Memory write
    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output mem_wr_req_t wr_o,

    // Order and wakes
    input  line_addr_t query_addr_i,
    output logic       query_hit_o,
    output logic       freed_o,
    output line_addr_t tracker_query_addr_o,
    input  logic       tracker_query_hit_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Shared = Cfg.BinvShared;
  localparam int unsigned Cores = Cfg.NumCores;
  localparam int unsigned CoreWidth = core_width(Cfg);
  localparam int unsigned BeatCountWidth = 2;
  localparam logic [BeatCountWidth-1:0] LineBeats = 2'd2;

  typedef logic [Entries-1:0] entries_t;
  typedef logic [Cores-1:0] cores_t;
  typedef logic [IndexWidth-1:0] index_t;

  typedef enum logic [2:0] {
    StateFree    = 3'd0,
    StateSnoop   = 3'd1,
    StateIssue   = 3'd2,
    StateIssued  = 3'd3,
    StateClosed  = 3'd4,
    StateMemory  = 3'd5,
    StateWriting = 3'd6
  } state_e;

  typedef struct packed {
    logic     found;
    entries_t onehot;
    index_t   index;
  } pick_t;

  // Fields read through the one-hot selects
  typedef struct packed {
    cores_t     to_send;
    line_addr_t addr;
    logic       behind;
  } serve_fields_t;

  typedef struct packed {
    line_addr_t addr;
    domain_id_t domain;
  } line_fields_t;

  // Lowest requester after the last one served, else the lowest of all. The mask depends only on
  // the register of the last pick, so the pick itself is the register's next value.
  function automatic pick_t pick_round_robin(entries_t request, index_t last);
    entries_t above;
    entries_t masked;
    entries_t onehot;
    for (int entry = 0; entry < Entries; entry++) begin
      above[entry] = entry > int'(last);
    end
    masked = request & above;
    onehot = (masked != '0) ? rl_onehot#(Entries)::lowest(masked) :
        rl_onehot#(Entries)::lowest(request);
    return '{found: request != '0, onehot: onehot, index: rl_onehot#(Entries)::index(onehot)};
  endfunction

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  state_e                          state_q      [Entries];
  line_addr_t                      addr_q       [Entries];
  domain_id_t                      domain_q     [Entries];
  cores_t                          to_send_q    [Entries];
  cores_t                          pending_q    [Entries];
  logic                            dirty_q      [Entries];
  logic       [BeatCountWidth-1:0] beats_q      [Entries];
  logic                            commit_seen_q[Entries];
  entries_t                        behind_q;

  entries_t                        is_free;
  entries_t                        wants_snoop;
  entries_t                        wants_issue;
  entries_t                        wants_memory;
  entries_t                        answered;
  serve_fields_t [Entries-1:0]     serve_fields;
  line_fields_t  [Entries-1:0]     line_fields;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      is_free[entry] = (state_q[entry] == StateFree);
      wants_snoop[entry] = (state_q[entry] == StateSnoop) && (to_send_q[entry] != '0);
      wants_issue[entry] = (state_q[entry] == StateIssue);
      wants_memory[entry] = (state_q[entry] == StateMemory);
      answered[entry] = (state_q[entry] == StateSnoop) && (to_send_q[entry] == '0) &&
          (pending_q[entry] == '0) && (beats_q[entry] == (dirty_q[entry] ? LineBeats : '0));
    end
  end

  // Find the lowest free entry of each pool
  entries_t shared_pool;
  entries_t shared_onehot;
  entries_t reserve_onehot;
  logic     shared_found;
  index_t   shared_index;
  logic     reserve_found;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      shared_pool[entry] = entry < Shared;
    end
  end

  assign shared_onehot = rl_onehot#(Entries)::lowest(is_free & shared_pool);
  assign reserve_onehot = rl_onehot#(Entries)::lowest(is_free & ~shared_pool);
  assign shared_found = (is_free & shared_pool) != '0;
  assign reserve_found = (is_free & ~shared_pool) != '0;
  assign shared_index = rl_onehot#(Entries)::index(shared_onehot);

  logic [Shared-1:0] free_shared;

  assign free_shared = is_free[Shared-1:0];
  assign push_id_o = MaxBinvWidth'(shared_index);

  // Keep one entry for the push now at P5
  assign binv_avail_o = (free_shared != '0) &&
      (!push_valid_i || ((free_shared & (free_shared - 1'b1)) != '0));
  assign reserve_free_o = &is_free[Entries-1:Shared];

  // ---------------------------------------------------------------------------
  // Snoop issue
  // ---------------------------------------------------------------------------

  logic                      serve_valid_q;
  index_t                    serve_index_q;
  entries_t                  serve_onehot_q;
  index_t                    serve_last_q;
  serve_fields_t             serve_selected;
  cores_t                    serve_vector;
  line_addr_t                serve_addr;
  logic                      snp_valid_q;
  mesh_snp_t                 snp_q;
  logic                      send_now;
  logic                      serve_blocked;
  cores_t                    send_onehot;
  logic      [CoreWidth-1:0] send_core;
  pick_t                     serve_pick;

  // Read the served entry
  rl_onehot_mux #(
      .Count(Entries),
      .T    (serve_fields_t)
  ) u_serve_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(serve_onehot_q),
      .data_i  (serve_fields),
      .data_o  (serve_selected)
  );

  assign serve_vector = serve_selected.to_send;
  assign serve_addr = serve_selected.addr;

  // Find another busy entry of a line, and whether one of them has started its round
  entries_t push_same_line;
  entries_t mig_push_same_line;
  entries_t serve_same_line;
  logic     serve_behind;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      push_same_line[entry] = !is_free[entry] && (addr_q[entry] == push_i.addr);
      mig_push_same_line[entry] = !is_free[entry] && (addr_q[entry] == mig_push_i.addr);
      serve_same_line[entry] = !is_free[entry] && !behind_q[entry] &&
          !serve_onehot_q[entry] && (addr_q[entry] == serve_addr);
    end
  end

  // A second entry of a line waits until the first is free, so that no core has two BACK_INV
  // of the line outstanding. It takes its turn after its first send.
  assign serve_behind = serve_selected.behind && (serve_same_line != '0);

  // Serve one entry until its last snoop is out, then take the next one in turn
  assign tracker_query_addr_o = serve_addr;

  // Hold the snoops of a line while a tracker of it is active, because a BACK_INV could
  // overtake that tracker's grant on another link. The entry yields to the next one meanwhile.
  assign serve_blocked = serve_valid_q && (tracker_query_hit_i || serve_behind);
  assign send_now = serve_valid_q && !serve_blocked && (serve_vector != '0) &&
      (!snp_valid_q || snp_ready_i);
  assign serve_pick = pick_round_robin(wants_snoop, serve_last_q);
  assign send_onehot = rl_onehot#(Cores)::lowest(serve_vector);
  assign send_core = rl_onehot#(Cores)::index(send_onehot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serve_valid_q  <= 1'b0;
      serve_index_q  <= '0;
      serve_onehot_q <= '0;
      serve_last_q   <= index_t'(Entries - 1);
      snp_valid_q    <= 1'b0;
    end else begin
      if (!serve_valid_q || serve_blocked || (serve_vector == '0)) begin
        serve_valid_q  <= serve_pick.found;
        serve_index_q  <= serve_pick.index;
        serve_onehot_q <= serve_pick.onehot;
        if (serve_pick.found) begin
          serve_last_q <= serve_pick.index;
        end
      end
      if (send_now) begin
        snp_valid_q <= 1'b1;
      end else if (snp_ready_i) begin
        snp_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_now) begin
      snp_q <= '{
          op: SnpBackInv,
          addr: serve_addr,
          core: core_id_t'(send_core),
          home_id: {1'b1, (HomeIdWidth - 1)'(serve_index_q)}
      };
    end
  end

  assign snp_valid_o = snp_valid_q;
  assign snp_o = snp_q;

  // ---------------------------------------------------------------------------
  // Dirty-data pass
  // ---------------------------------------------------------------------------

  logic       op_valid_q;
  index_t     op_index_q;
  entries_t   op_onehot_q;
  index_t     issue_last_q;
  pick_t      issue_pick;
  logic         issue_load;
  line_fields_t op_line;

  assign issue_pick = pick_round_robin(wants_issue, issue_last_q);
  assign issue_load = !op_valid_q && issue_pick.found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q   <= 1'b0;
      op_index_q   <= '0;
      op_onehot_q  <= '0;
      issue_last_q <= index_t'(Entries - 1);
    end else if (issue_load) begin
      op_valid_q   <= 1'b1;
      op_index_q   <= issue_pick.index;
      op_onehot_q  <= issue_pick.onehot;
      issue_last_q <= issue_pick.index;
    end else if (op_ready_i) begin
      op_valid_q <= 1'b0;
    end
  end

  // Read the issued entry
  rl_onehot_mux #(
      .Count(Entries),
      .T    (line_fields_t)
  ) u_op_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(op_onehot_q),
      .data_i  (line_fields),
      .data_o  (op_line)
  );

  assign op_valid_o = op_valid_q;
  assign op_o = '{
          valid: op_valid_q,
          kind: PopBinvData,
          id: {1'b1, (HomeIdWidth - 1)'(op_index_q)},
          req: ReqWriteback,
          addr: op_line.addr,
          domain: op_line.domain,
          core: '0,
          txn: '0,
          first: 1'b0,
          recheck: 1'b0,
          books_data: 1'b0,
          books_room: 1'b0,
          dirty: 1'b1,
          data_src: DataSrcBinv,
          flags: '0
      };

  // Take the result of a pass
  logic   result_take;
  index_t result_index;

  assign result_take = result_valid_i && result_i.op.valid && (result_i.op.kind == PopBinvData) &&
      result_i.op.id[HomeIdBinvBit];
  assign result_index = result_i.op.id[IndexWidth-1:0];

  // ---------------------------------------------------------------------------
  // Line buffers and the memory write
  // ---------------------------------------------------------------------------

  logic                       lbuf_read;
  logic                       memory_read;
  logic                       memory_capture_q;
  logic                       wr_valid_q;
  index_t                     memory_index_q;
  entries_t                   memory_onehot_q;
  index_t                     memory_last_q;
  pick_t                      memory_pick;
  line_fields_t               memory_line;
  beat_t                      beat0_rdata;
  beat_t                      beat1_rdata;
  logic                       din_take;
  index_t                     din_index;
  mem_wr_req_t                wr_q;

  assign lbuf_read = lbuf_rd_en_i && lbuf_rd_id_i[HomeIdBinvBit];
  assign memory_pick = pick_round_robin(wants_memory, memory_last_q);

  // The pipeline's read owns the port, so the memory path reads only in a free cycle
  assign memory_read = memory_pick.found && !lbuf_read && !memory_capture_q && !wr_valid_q;

  assign din_take = din_valid_i && din_i.home_id[HomeIdBinvBit];
  assign din_index = din_i.home_id[IndexWidth-1:0];

  rl_ram_1r1w #(
      .Depth(Entries),
      .Width(BeatWidth)
  ) u_beat0 (
      .clk_i  (clk_i),
      .re_i   (lbuf_read || memory_read),
      .raddr_i(lbuf_read ? lbuf_rd_id_i[IndexWidth-1:0] : memory_pick.index),
      .rdata_o(beat0_rdata),
      .we_i   (din_take && !din_i.beat),
      .wmask_i(1'b1),
      .waddr_i(din_index),
      .wdata_i(din_i.data)
  );

  rl_ram_1r1w #(
      .Depth(Entries),
      .Width(BeatWidth)
  ) u_beat1 (
      .clk_i  (clk_i),
      .re_i   (lbuf_read || memory_read),
      .raddr_i(lbuf_read ? lbuf_rd_id_i[IndexWidth-1:0] : memory_pick.index),
      .rdata_o(beat1_rdata),
      .we_i   (din_take && din_i.beat),
      .wmask_i(1'b1),
      .waddr_i(din_index),
      .wdata_i(din_i.data)
  );

  assign lbuf_rd_data_o = {beat1_rdata, beat0_rdata};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      memory_capture_q <= 1'b0;
      wr_valid_q       <= 1'b0;
      memory_index_q   <= '0;
      memory_onehot_q  <= '0;
      memory_last_q    <= index_t'(Entries - 1);
    end else begin
      memory_capture_q <= memory_read;
      if (memory_read) begin
        memory_index_q  <= memory_pick.index;
        memory_onehot_q <= memory_pick.onehot;
        memory_last_q   <= memory_pick.index;
      end
      if (memory_capture_q) begin
        wr_valid_q <= 1'b1;
      end else if (wr_ready_i) begin
        wr_valid_q <= 1'b0;
      end
    end
  end

  // Read the written entry
  rl_onehot_mux #(
      .Count(Entries),
      .T    (line_fields_t)
  ) u_memory_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(memory_onehot_q),
      .data_i  (line_fields),
      .data_o  (memory_line)
  );

  always_ff @(posedge clk_i) begin
    if (memory_capture_q) begin
      wr_q <= '{
          addr: memory_line.addr,
          domain: memory_line.domain,
          poison: 1'b0,
          data: {beat1_rdata, beat0_rdata}
      };
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_o = wr_q;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  logic     rsp_take;
  index_t   rsp_index;
  entries_t freed;
  logic     freed_q;

  assign rsp_ready_o = 1'b1;
  assign rsp_take = rsp_valid_i && rsp_i.home_id[HomeIdBinvBit];
  assign rsp_index = rsp_i.home_id[IndexWidth-1:0];

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    localparam bit IsShared = (entry < Shared);

    logic   push_here;
    logic   rsp_here;
    logic   din_here;
    logic   result_here;
    cores_t push_sharers;
    cores_t rsp_core;

    assign push_here = IsShared ? (push_valid_i && shared_onehot[entry]) :
        (mig_push_valid_i && reserve_onehot[entry]);
    assign push_sharers = IsShared ? push_i.sharers[Cores-1:0] : mig_push_i.sharers[Cores-1:0];
    assign rsp_here = rsp_take && (rsp_index == index_t'(entry));
    assign din_here = din_take && (din_index == index_t'(entry));
    assign result_here = result_take && (result_index == index_t'(entry));
    assign rsp_core = cores_t'(1) << rsp_i.core[CoreWidth-1:0];
    assign freed[entry] = ((state_q[entry] == StateSnoop) && answered[entry] && !dirty_q[entry]) ||
        (result_here && result_i.action.data_write) ||
        ((state_q[entry] == StateWriting) && wr_valid_q && wr_ready_i &&
         memory_onehot_q[entry]);

    // Address and domain of the line
    always_ff @(posedge clk_i) begin
      if (push_here) begin
        addr_q[entry]   <= IsShared ? push_i.addr : mig_push_i.addr;
        domain_q[entry] <= IsShared ? push_i.domain : mig_push_i.domain;
      end
    end

    assign serve_fields[entry] = '{
            to_send: to_send_q[entry],
            addr: addr_q[entry],
            behind: behind_q[entry]
        };

    // Queue behind a busy entry of the same line, including a migration push of this cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        behind_q[entry] <= 1'b0;
      end else if (push_here) begin
        behind_q[entry] <= IsShared ? ((push_same_line != '0) ||
            (mig_push_valid_i && mig_push_i.addr == push_i.addr)) : (mig_push_same_line != '0);
      end else if (send_now && serve_onehot_q[entry]) begin
        behind_q[entry] <= 1'b0;
      end
    end
    assign line_fields[entry] = '{addr: addr_q[entry], domain: domain_q[entry]};

    // Snoops to send and answers to collect
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        to_send_q[entry] <= '0;
        pending_q[entry] <= '0;
        dirty_q[entry]   <= 1'b0;
        beats_q[entry]   <= '0;
      end else if (push_here) begin
        to_send_q[entry] <= push_sharers;
        pending_q[entry] <= push_sharers;
        dirty_q[entry]   <= 1'b0;
        beats_q[entry]   <= '0;
      end else begin
        if (send_now && serve_onehot_q[entry]) begin
          to_send_q[entry] <= to_send_q[entry] & ~send_onehot;
        end
        if (rsp_here) begin
          pending_q[entry] <= pending_q[entry] & ~rsp_core;
          if (rsp_i.op == RspData) begin
            dirty_q[entry] <= 1'b1;
          end
        end
        if (din_here) begin
          beats_q[entry] <= beats_q[entry] + 1'b1;
        end
      end
    end

    // Walk the entry through snoop, pass and memory write
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[entry]       <= StateFree;
        commit_seen_q[entry] <= 1'b0;
      end else begin
        if (commit_i) begin
          commit_seen_q[entry] <= 1'b1;
        end
        unique case (state_q[entry])
          StateFree: begin
            if (push_here) begin
              state_q[entry] <= StateSnoop;
            end
          end
          StateSnoop: begin
            if (answered[entry]) begin
              state_q[entry] <= dirty_q[entry] ? StateIssue : StateFree;
            end
          end
          StateIssue: begin
            if (issue_load && issue_pick.onehot[entry]) begin
              state_q[entry]       <= StateIssued;
              commit_seen_q[entry] <= 1'b0;
            end
          end
          StateIssued: begin
            if (result_here) begin
              if (result_i.action.data_write) begin
                state_q[entry] <= StateFree;
              end else if (result_i.action.status == ResClosed) begin
                // A commit since the pass left may already have reopened the block
                state_q[entry] <= (commit_seen_q[entry] || commit_i) ? StateIssue : StateClosed;
              end else if ((result_i.action.status == ResNoBuffer) ||
                           (result_i.action.status == ResNoWay)) begin
                state_q[entry] <= StateIssue;
              end else begin
                state_q[entry] <= StateMemory;
              end
            end
          end
          StateClosed: begin
            if (commit_i) begin
              state_q[entry] <= StateIssue;
            end
          end
          StateMemory: begin
            if (memory_read && memory_pick.onehot[entry]) begin
              state_q[entry] <= StateWriting;
            end
          end
          StateWriting: begin
            if (freed[entry]) begin
              state_q[entry] <= StateFree;
            end
          end
          default: begin
            state_q[entry] <= StateFree;
          end
        endcase
      end
    end
  end

  // Wake the home one cycle after the entry is free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= 1'b0;
    end else begin
      freed_q <= freed != '0;
    end
  end

  assign freed_o = freed_q;

  // Find a busy entry of the queried line. Count a push of this cycle too, because a tracker
  // allocated while the victim was picked at P4 was not yet active to refuse it.
  always_comb begin
    query_hit_o = (push_valid_i && (push_i.addr == query_addr_i)) ||
        (mig_push_valid_i && (mig_push_i.addr == query_addr_i));
    for (int entry = 0; entry < Entries; entry++) begin
      if (!is_free[entry] && (addr_q[entry] == query_addr_i)) begin
        query_hit_o = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Hold each offer until it is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snp_valid_o && !snp_ready_i |=> snp_valid_o && $stable(
      snp_o
  ))
  else $error("rl_binv_buf: snoop dropped before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_o && !op_ready_i |=> op_valid_o && $stable(
      op_o
  ))
  else $error("rl_binv_buf: pass dropped before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ))
  else $error("rl_binv_buf: memory write dropped before it was taken");

  // Push only into a free entry of the right pool
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> shared_found)
  else $error("rl_binv_buf: push with every shared entry busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mig_push_valid_i |-> reserve_found)
  else $error("rl_binv_buf: migration push with every reserve entry busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> !push_i.reserve)
  else $error("rl_binv_buf: pipeline push marked for the reserve");

  // Answers come only from snooped sharers
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_take |-> state_q[rsp_index] == StateSnoop &&
      pending_q[rsp_index][rsp_i.core[CoreWidth-1:0]] &&
      !to_send_q[rsp_index][rsp_i.core[CoreWidth-1:0]])
  else
    $error("rl_binv_buf: answer from core %0d that entry %0d did not snoop", rsp_i.core, rsp_index);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_take |-> rsp_i.op == RspNoCopy || (rsp_i.op == RspData && !rsp_i.keep_shared))
  else $error("rl_binv_buf: answer %0d to a back-invalidation", rsp_i.op);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_take && rsp_i.op == RspData |-> !dirty_q[rsp_index])
  else $error("rl_binv_buf: second dirty answer for entry %0d", rsp_index);

  // Data only for an entry collecting answers, at most one line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      din_take |-> state_q[din_index] == StateSnoop && beats_q[din_index] < LineBeats)
  else $error("rl_binv_buf: data beat for entry %0d out of turn", din_index);

  // A pass result and a line read belong to an issued pass
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_take |-> state_q[result_index] == StateIssued)
  else $error("rl_binv_buf: result for entry %0d with no pass out", result_index);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lbuf_read |-> state_q[lbuf_rd_id_i[IndexWidth-1:0]] == StateIssued)
  else $error("rl_binv_buf: line read of entry %0d with no pass out", lbuf_rd_id_i[IndexWidth-1:0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lbuf_read |-> 32'(lbuf_rd_id_i[IndexWidth-1:0]) < Entries)
  else $error("rl_binv_buf: line read beyond the last entry");

  // Never hold a line under a tracker once the entry has sent its first BACK_INV
  entries_t sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (is_free[entry]) begin
          sent_q[entry] <= 1'b0;
        end else if (send_now && serve_onehot_q[entry]) begin
          sent_q[entry] <= 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      serve_valid_q && tracker_query_hit_i |-> !sent_q[serve_index_q])
  else $error("rl_binv_buf: entry %0d sent BACK_INV while a tracker holds its line", serve_index_q);

  // Send no BACK_INV of a line while another entry of it has sent one. An entry's sent flag
  // clears in the cycle after it is freed, so a free entry does not count.
  entries_t sent_same_line;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      sent_same_line[entry] = sent_q[entry] && !is_free[entry] && !serve_onehot_q[entry] &&
          (addr_q[entry] == serve_addr);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) send_now |-> sent_same_line == '0)
  else $error("rl_binv_buf: entry %0d sends while another entry of its line is open", serve_index_q);

  // Keep the entry state consistent
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (to_send_q[entry] & ~pending_q[entry]) == '0)
    else $error("rl_binv_buf: entry %0d has a snoop to send that was answered", entry);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[entry] != StateSnoop |-> to_send_q[entry] == '0 && pending_q[entry] == '0)
    else $error("rl_binv_buf: entry %0d left the snoop state with answers due", entry);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[entry] == StateWriting |-> memory_index_q == index_t'(entry))
    else $error("rl_binv_buf: entry %0d writing but not the memory path's", entry);
  end

  // The pass and memory registers name entries in their states
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_q |-> state_q[op_index_q] == StateIssued)
  else $error("rl_binv_buf: pass register names entry %0d that is not issued", op_index_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      memory_capture_q || wr_valid_q |-> state_q[memory_index_q] == StateWriting)
  else $error("rl_binv_buf: memory write of entry %0d that is not writing", memory_index_q);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
