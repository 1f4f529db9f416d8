// Memory interface

module rl_mem_if
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    parameter type axi_req_t = rl_pkg::axi_req_t,
    parameter type axi_rsp_t = rl_pkg::axi_rsp_t,
    localparam int unsigned WbCountWidth = $clog2(Cfg.WbEntries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Reads from the home
    input  logic        rd_req_valid_i,
    output logic        rd_req_ready_o,
    input  mem_rd_req_t rd_req_i,

    // Read beats to the home, never stalled
    output logic         rd_beat_valid_o,
    output mem_rd_beat_t rd_beat_o,

    // Dirty victims from the tag pipeline at P7, always taken
    input  logic                           vwb_valid_i,
    input  mem_wr_req_t                    vwb_i,
    output logic        [WbCountWidth-1:0] wbb_free_o,
    output logic                           wbb_freed_o,

    // Writes from the home, the back-invalidation buffer and the eviction buffer
    input  logic        home_wr_valid_i,
    output logic        home_wr_ready_o,
    input  mem_wr_req_t home_wr_i,
    input  logic        binv_wr_valid_i,
    output logic        binv_wr_ready_o,
    input  mem_wr_req_t binv_wr_i,
    input  logic        evict_wr_valid_i,
    output logic        evict_wr_ready_o,
    input  mem_wr_req_t evict_wr_i,

    // Lines still in the eviction buffer
    output line_addr_t evb_query_addr_o,
    input  logic       evb_query_hit_i,

    // AXI4 manager
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // Error log events
    output err_event_t err_read_o,
    output err_event_t err_write_o,
    output err_event_t err_poison_o
);

  // The last buffer entry is kept for the eviction buffer. Its drain then always finds room, even
  // when every other entry waits behind a line that the eviction buffer still holds.
  localparam int unsigned Entries = Cfg.WbEntries;
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned GeneralEntries = Entries - 1;
  localparam int unsigned EvictEntry = Entries - 1;

  // A read takes its tracker number as AXI ID and a write its buffer entry. Every ID then has at
  // most one transaction outstanding, so responses of one ID can never return out of order.
  localparam int unsigned ReadIds = Cfg.NumTrackers;
  localparam int unsigned ReadQueueDepth = 2;
  localparam int unsigned ReadCountWidth = $clog2(ReadQueueDepth + 1);

  localparam logic [3:0] AxiCacheBufferable = 4'b0011;
  localparam logic [2:0] AxiProtData = 3'b010;

  typedef logic [EntryWidth-1:0] entry_idx_t;
  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [WbCountWidth-1:0] entry_count_t;

  // Write sources that share the acceptance port
  typedef enum logic [1:0] {
    SrcHome  = 2'd0,
    SrcBinv  = 2'd1,
    SrcEvict = 2'd2
  } wr_src_e;

  // ---------------------------------------------------------------------------
  // Buffer state
  // ---------------------------------------------------------------------------

  entry_mask_t                valid;
  entry_mask_t                issued;
  entry_mask_t                poison;
  entry_mask_t                behind_evict;
  line_addr_t   [Entries-1:0] entry_addr;
  domain_id_t   [Entries-1:0] entry_domain;
  entry_mask_t  [Entries-1:0] wait_on;
  entry_count_t               general_free;

  logic                       accept;
  logic                       accept_victim;
  wr_src_e                    accept_source;
  mem_wr_req_t                accept_write;
  entry_idx_t                 accept_entry;
  entry_mask_t                same_line;
  logic                       free_valid;
  entry_idx_t                 free_entry;
  entry_mask_t                freeing;

  // ---------------------------------------------------------------------------
  // Write acceptance
  // ---------------------------------------------------------------------------

  logic                       general_room;
  logic                       evict_room;
  logic                       home_eligible;
  logic                       binv_eligible;
  logic                       evict_eligible;
  logic                       home_grant;
  logic                       binv_grant;
  logic                       evict_grant;
  wr_src_e                    last_source;
  logic                       read_turn;
  logic                       read_waiting;
  entry_idx_t                 lowest_free_general;
  logic                       use_evict_entry;

  // Leave the entries that passes booked at issue may still need
  assign general_room = int'(general_free) > WbVictimReserve;
  assign evict_room = !valid[EvictEntry] || general_room;

  // Home and back-invalidation writes need the eviction-buffer query, which a waiting read gets
  // in every other contested cycle
  assign home_eligible = home_wr_valid_i && general_room && !(read_waiting && read_turn);
  assign binv_eligible = binv_wr_valid_i && general_room && !(read_waiting && read_turn);
  assign evict_eligible = evict_wr_valid_i && evict_room;

  // Grant one source in turn after the last one served, none while a victim arrives
  always_comb begin
    home_grant  = 1'b0;
    binv_grant  = 1'b0;
    evict_grant = 1'b0;
    if (!vwb_valid_i) begin
      unique case (last_source)
        SrcHome: begin
          if (binv_eligible) binv_grant = 1'b1;
          else if (evict_eligible) evict_grant = 1'b1;
          else if (home_eligible) home_grant = 1'b1;
        end
        SrcBinv: begin
          if (evict_eligible) evict_grant = 1'b1;
          else if (home_eligible) home_grant = 1'b1;
          else if (binv_eligible) binv_grant = 1'b1;
        end
        default: begin
          if (home_eligible) home_grant = 1'b1;
          else if (binv_eligible) binv_grant = 1'b1;
          else if (evict_eligible) evict_grant = 1'b1;
        end
      endcase
    end
  end

  assign home_wr_ready_o = home_grant;
  assign binv_wr_ready_o = binv_grant;
  assign evict_wr_ready_o = evict_grant;

  assign accept_victim = vwb_valid_i;
  assign accept = vwb_valid_i || home_grant || binv_grant || evict_grant;

  // Select the accepted write
  always_comb begin
    accept_source = SrcHome;
    accept_write  = home_wr_i;
    if (vwb_valid_i) begin
      accept_write = vwb_i;
    end else if (binv_grant) begin
      accept_source = SrcBinv;
      accept_write  = binv_wr_i;
    end else if (evict_grant) begin
      accept_source = SrcEvict;
      accept_write  = evict_wr_i;
    end
  end

  // Pick the lowest free general entry
  always_comb begin
    lowest_free_general = '0;
    for (int entry = GeneralEntries - 1; entry >= 0; entry--) begin
      if (!valid[entry]) lowest_free_general = entry_idx_t'(entry);
    end
  end

  assign use_evict_entry = evict_grant && !valid[EvictEntry];
  assign accept_entry = use_evict_entry ? entry_idx_t'(EvictEntry) : lowest_free_general;

  // Find the entries of the same line
  for (genvar entry = 0; entry < Entries; entry++) begin : g_same_line
    assign same_line[entry] = valid[entry] && (entry_addr[entry] == accept_write.addr);
  end

  // Keep the served source and the query turn
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_source <= SrcEvict;
      read_turn   <= 1'b0;
    end else begin
      if (home_grant) last_source <= SrcHome;
      else if (binv_grant) last_source <= SrcBinv;
      else if (evict_grant) last_source <= SrcEvict;
      if (read_waiting && (home_wr_valid_i || binv_wr_valid_i) && general_room) begin
        read_turn <= !read_turn;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry bookkeeping
  // ---------------------------------------------------------------------------

  logic       aw_load;
  entry_idx_t issue_entry;
  logic       b_fire;
  entry_idx_t b_entry;

  assign free_valid = b_fire;
  assign free_entry = b_entry;
  assign freeing    = free_valid ? (entry_mask_t'(1) << free_entry) : '0;

  // Allocate, issue and free entries, and keep each entry's wait list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid        <= '0;
      issued       <= '0;
      poison       <= '0;
      behind_evict <= '0;
      entry_addr   <= '0;
      entry_domain <= '0;
      wait_on      <= '0;
      general_free <= entry_count_t'(GeneralEntries);
    end else begin
      // Drop the freed entry from every wait list
      for (int entry = 0; entry < Entries; entry++) begin
        wait_on[entry] <= wait_on[entry] & ~freeing;
      end

      if (accept) begin
        valid[accept_entry]        <= 1'b1;
        issued[accept_entry]       <= 1'b0;
        poison[accept_entry]       <= accept_write.poison;
        entry_addr[accept_entry]   <= accept_write.addr;
        entry_domain[accept_entry] <= accept_write.domain;
        if (!accept_victim && accept_source == SrcEvict) begin
          // Put the line that the eviction buffer held ahead of the writes queued behind it
          wait_on[accept_entry]      <= same_line & ~behind_evict & ~freeing;
          behind_evict[accept_entry] <= 1'b0;
          for (int entry = 0; entry < Entries; entry++) begin
            if (same_line[entry] && behind_evict[entry]) begin
              wait_on[entry][accept_entry] <= 1'b1;
              behind_evict[entry]          <= 1'b0;
            end
          end
        end else begin
          wait_on[accept_entry]      <= same_line & ~freeing;
          behind_evict[accept_entry] <= evb_query_hit_i;
        end
      end

      if (aw_load) begin
        issued[issue_entry] <= 1'b1;
      end

      if (free_valid) begin
        valid[free_entry] <= 1'b0;
      end

      // Count free general entries
      general_free <= general_free
          - entry_count_t'(accept && !use_evict_entry)
          + entry_count_t'(free_valid && free_entry != entry_idx_t'(EvictEntry));
    end
  end

  assign wbb_free_o = general_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbb_freed_o <= 1'b0;
    end else begin
      wbb_freed_o <= free_valid;
    end
  end

  // Store the line
  logic       data_read;
  entry_idx_t data_read_entry;
  line_t      data_line;

  rl_ram_1r1w #(
      .Depth(Entries),
      .Width(LineWidth)
  ) u_lines (
      .clk_i  (clk_i),
      .re_i   (data_read),
      .raddr_i(data_read_entry),
      .rdata_o(data_line),
      .we_i   (accept),
      .waddr_i(accept_entry),
      .wdata_i(accept_write.data),
      .wmask_i(1'b1)
  );

  // ---------------------------------------------------------------------------
  // Write address channel
  // ---------------------------------------------------------------------------

  entry_mask_t eligible;
  entry_mask_t eligible_after;
  logic        issue_found;
  entry_idx_t  issue_pointer;
  logic        aw_valid;
  axi_ax_t     aw;
  logic        order_full;

  // Issue an entry whose earlier writes of the line are done and that waits on no evicted line
  for (genvar entry = 0; entry < Entries; entry++) begin : g_eligible
    assign eligible[entry] = valid[entry] && !issued[entry] && (wait_on[entry] == '0) &&
        !behind_evict[entry];
  end

  // Pick round-robin from the pointer
  assign eligible_after = eligible & ~((entry_mask_t'(1) << issue_pointer) - 1'b1);

  always_comb begin
    issue_found = 1'b0;
    issue_entry = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (eligible[entry]) begin
        issue_found = 1'b1;
        issue_entry = entry_idx_t'(entry);
      end
    end
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (eligible_after[entry]) begin
        issue_entry = entry_idx_t'(entry);
      end
    end
  end

  assign aw_load = issue_found && !order_full && (!aw_valid || axi_rsp_i.aw_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid      <= 1'b0;
      aw            <= '0;
      issue_pointer <= '0;
    end else begin
      if (aw_load) begin
        aw_valid      <= 1'b1;
        aw.id         <= axi_id_t'(issue_entry);
        aw.addr       <= {entry_addr[issue_entry], LineOffsetWidth'(0)};
        aw.len        <= AxiLenLine;
        aw.size       <= AxiSize32B;
        aw.burst      <= AxiBurstIncr;
        aw.lock       <= 1'b0;
        aw.cache      <= AxiCacheBufferable;
        aw.prot       <= AxiProtData;
        aw.qos        <= '0;
        issue_pointer <= (int'(issue_entry) == Entries - 1) ? '0 : issue_entry + 1'b1;
      end else if (axi_rsp_i.aw_ready) begin
        aw_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write data channel
  // ---------------------------------------------------------------------------

  localparam int unsigned OrderCountWidth = $clog2(Entries + 1);

  entry_idx_t                       order_head;
  logic                             order_empty;
  logic                             line_ready;
  logic                             line_beat;
  logic                             read_pending;
  logic                             w_valid;
  logic                             w_load;
  logic                             w_last_load;
  axi_w_t                           w;

  // Unused queue count
  // verilator lint_off UNUSEDSIGNAL
  logic       [OrderCountWidth-1:0] order_count;
  // verilator lint_on UNUSEDSIGNAL

  // Keep W in the order of AW
  rl_fifo #(
      .Depth(Entries),
      .T    (entry_idx_t)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_load),
      .data_i (issue_entry),
      .pop_i  (data_read),
      .data_o (order_head),
      .full_o (order_full),
      .empty_o(order_empty),
      .count_o(order_count)
  );

  assign w_load = line_ready && (!w_valid || axi_rsp_i.w_ready);
  assign w_last_load = w_load && line_beat;

  // Read the next line as the last beat of the current one leaves the RAM output
  assign data_read = !order_empty && !read_pending && (!line_ready || w_last_load);
  assign data_read_entry = order_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending <= 1'b0;
      line_ready   <= 1'b0;
      line_beat    <= 1'b0;
      w_valid      <= 1'b0;
      w            <= '0;
    end else begin
      read_pending <= data_read;
      if (read_pending) begin
        line_ready <= 1'b1;
        line_beat  <= 1'b0;
      end else if (w_last_load) begin
        line_ready <= 1'b0;
      end else if (w_load) begin
        line_beat <= 1'b1;
      end

      if (w_load) begin
        w_valid <= 1'b1;
        w.data  <= line_beat ? data_line[BeatWidth+:BeatWidth] : data_line[BeatWidth-1:0];
        w.strb  <= '1;
        w.last  <= line_beat;
      end else if (axi_rsp_i.w_ready) begin
        w_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  logic responses_ready;

  // Hold BREADY and RREADY high outside reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      responses_ready <= 1'b0;
    end else begin
      responses_ready <= 1'b1;
    end
  end

  assign b_fire  = responses_ready && axi_rsp_i.b_valid;
  assign b_entry = entry_idx_t'(axi_rsp_i.b.id);

  // Log a write error and a poisoned line sent to memory
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_write_o  <= '0;
      err_poison_o <= '0;
    end else begin
      err_write_o         <= '0;
      err_write_o.valid   <= b_fire && (axi_rsp_i.b.resp != AxiRespOkay);
      err_write_o.kind    <= ErrAxiResponse;
      err_write_o.domain  <= entry_domain[b_entry];
      err_write_o.addr    <= entry_addr[b_entry];

      err_poison_o        <= '0;
      err_poison_o.valid  <= aw_load && poison[issue_entry];
      err_poison_o.kind   <= ErrPoisonToMemory;
      err_poison_o.domain <= entry_domain[issue_entry];
      err_poison_o.addr   <= entry_addr[issue_entry];
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  mem_rd_req_t                      read_head;
  logic                             read_full;
  logic                             read_empty;
  logic                             read_blocked;
  logic                             read_query;
  logic                             read_issue;
  logic                             ar_valid;
  axi_ax_t                          ar;
  entry_mask_t                      read_same_line;

  // Unused queue count
  // verilator lint_off UNUSEDSIGNAL
  logic        [ReadCountWidth-1:0] read_count;
  // verilator lint_on UNUSEDSIGNAL

  rl_fifo #(
      .Depth(ReadQueueDepth),
      .T    (mem_rd_req_t)
  ) u_read_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rd_req_valid_i && !read_full),
      .data_i (rd_req_i),
      .pop_i  (read_issue),
      .data_o (read_head),
      .full_o (read_full),
      .empty_o(read_empty),
      .count_o(read_count)
  );

  assign rd_req_ready_o = !read_full;
  assign read_waiting = !read_empty;

  // Give the eviction-buffer query to a write being taken, otherwise to the read at the head
  assign read_query = !vwb_valid_i && !home_grant && !binv_grant;
  assign evb_query_addr_o = read_query ? read_head.addr : accept_write.addr;

  // Hold a read while any write of its line is in the buffer, arriving or still in the
  // eviction buffer
  for (genvar entry = 0; entry < Entries; entry++) begin : g_read_same_line
    assign read_same_line[entry] = valid[entry] && (entry_addr[entry] == read_head.addr);
  end

  assign read_blocked = (read_same_line != '0) || (accept && accept_write.addr == read_head.addr) ||
      !read_query || evb_query_hit_i;
  assign read_issue = !read_empty && !read_blocked && (!ar_valid || axi_rsp_i.ar_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid <= 1'b0;
      ar       <= '0;
    end else begin
      if (read_issue) begin
        ar_valid <= 1'b1;
        ar.id    <= axi_id_t'(read_head.tracker);
        ar.addr  <= {read_head.addr, LineOffsetWidth'(0)};
        ar.len   <= AxiLenLine;
        ar.size  <= AxiSize32B;
        ar.burst <= AxiBurstIncr;
        ar.lock  <= 1'b0;
        ar.cache <= AxiCacheBufferable;
        ar.prot  <= AxiProtData;
        ar.qos   <= '0;
      end else if (axi_rsp_i.ar_ready) begin
        ar_valid <= 1'b0;
      end
    end
  end

  // Keep the address of each outstanding read for the error log
  localparam int unsigned ReadIdWidth = (ReadIds > 1) ? $clog2(ReadIds) : 1;

  logic                            r_fire;
  logic       [2**ReadIdWidth-1:0] r_error_seen;
  logic                            r_error;
  logic                            r_log;
  logic       [   ReadIdWidth-1:0] r_id;
  line_addr_t                      r_log_addr;

  assign r_fire  = responses_ready && axi_rsp_i.r_valid;
  assign r_id    = ReadIdWidth'(axi_rsp_i.r.id);
  assign r_error = axi_rsp_i.r.resp != AxiRespOkay;

  // Note the address a cycle after the issue, which waits on AR ready and the buffer queries.
  // The last beat of that read comes two cycles after the issue at the earliest.
  logic                   note_valid_q;
  logic [ReadIdWidth-1:0] note_id_q;
  line_addr_t             note_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      note_valid_q <= 1'b0;
      note_id_q    <= '0;
      note_addr_q  <= '0;
    end else begin
      note_valid_q <= read_issue;
      if (read_issue) begin
        note_id_q   <= ReadIdWidth'(read_head.tracker);
        note_addr_q <= read_head.addr;
      end
    end
  end

  rl_ram_1r1w #(
      .Depth(ReadIds),
      .Width(LineAddrWidth)
  ) u_read_addr (
      .clk_i  (clk_i),
      .re_i   (r_fire && axi_rsp_i.r.last),
      .raddr_i(r_id),
      .rdata_o(r_log_addr),
      .we_i   (note_valid_q),
      .waddr_i(note_id_q),
      .wdata_i(note_addr_q),
      .wmask_i(1'b1)
  );

  // Pass each beat to the home, beat 1 being the one with RLAST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beat_valid_o <= 1'b0;
      rd_beat_o       <= '0;
      r_error_seen    <= '0;
      r_log           <= 1'b0;
    end else begin
      rd_beat_valid_o <= r_fire;
      if (r_fire) begin
        rd_beat_o.tracker <= MaxTrackerWidth'(axi_rsp_i.r.id);
        rd_beat_o.beat    <= axi_rsp_i.r.last;
        rd_beat_o.error   <= r_error;
        rd_beat_o.data    <= axi_rsp_i.r.data;
        r_error_seen[r_id] <= r_error && !axi_rsp_i.r.last;
      end
      r_log <= r_fire && axi_rsp_i.r.last && (r_error || r_error_seen[r_id]);
    end
  end

  // Log a read error once a line
  always_comb begin
    err_read_o       = '0;
    err_read_o.valid = r_log;
    err_read_o.kind  = ErrAxiResponse;
    err_read_o.addr  = r_log_addr;
  end

  // ---------------------------------------------------------------------------
  // AXI request
  // ---------------------------------------------------------------------------

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw       = aw;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w        = w;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = responses_ready;
    axi_req_o.ar       = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = responses_ready;
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Buffer size must leave room for the victim reserve and the eviction entry
  initial begin
    assert (Entries >= WbVictimReserve + 2)
    else
      $fatal(1, "rl_mem_if: %0d buffer entries, at least %0d needed", Entries, WbVictimReserve + 2);
    assert (Cfg.NumTrackers <= (1 << AxiIdWidth) && Entries <= (1 << AxiIdWidth))
    else $fatal(1, "rl_mem_if: IDs do not fit in %0d bits", AxiIdWidth);
  end

  // Mirror the outstanding transactions
  logic [ReadIds-1:0] read_outstanding;
  logic [ReadIds-1:0] read_second_beat;
  line_addr_t [ReadIds-1:0] read_addr_mirror;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_outstanding <= '0;
      read_second_beat <= '0;
      read_addr_mirror <= '0;
    end else begin
      if (read_issue) begin
        read_outstanding[read_head.tracker] <= 1'b1;
        read_addr_mirror[read_head.tracker] <= read_head.addr;
      end
      if (r_fire) begin
        read_second_beat[r_id] <= !axi_rsp_i.r.last;
        if (axi_rsp_i.r.last) read_outstanding[r_id] <= 1'b0;
      end
    end
  end

  // Victims always find a general entry
  assert property (@(posedge clk_i) disable iff (!rst_ni) vwb_valid_i |-> general_free != '0)
  else $error("rl_mem_if: victim with the buffer full");

  // Free count agrees with the valid flags
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   int'(general_free) == GeneralEntries - $countones(
      valid[GeneralEntries-1:0]
  ))
  else $error("rl_mem_if: free count %0d disagrees with the entries", general_free);

  // A second write of a line waits for the first one's response
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_load |-> wait_on[issue_entry] == '0 && !behind_evict[issue_entry])
  else $error("rl_mem_if: write issued ahead of an earlier write of its line");
  for (genvar entry = 0; entry < Entries; entry++) begin : g_issue_order
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     aw_load && valid[entry] && issued[entry] |->
                     entry_addr[entry] != entry_addr[issue_entry])
    else $error("rl_mem_if: two writes of one line outstanding");
  end

  // A read never overlaps a write of its line, and a write never overlaps a read
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_issue |-> (read_same_line == '0) && !evb_query_hit_i && read_query)
  else $error("rl_mem_if: read issued over a write of its line");
  for (genvar id = 0; id < ReadIds; id++) begin : g_no_overlap
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     aw_load && read_outstanding[id] |->
                     read_addr_mirror[id] != entry_addr[issue_entry])
    else $error("rl_mem_if: write issued over an outstanding read of its line");
  end

  // Responses only for outstanding transactions, beat 0 then beat 1
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_fire |-> valid[b_entry] && issued[b_entry])
  else $error("rl_mem_if: write response for ID %0d with nothing outstanding", b_entry);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_fire |-> int'(axi_rsp_i.r.id) < ReadIds && read_outstanding[r_id])
  else $error("rl_mem_if: read data for ID %0d with nothing outstanding", axi_rsp_i.r.id);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_fire |-> axi_rsp_i.r.last == read_second_beat[r_id])
  else $error("rl_mem_if: read burst of ID %0d not two beats", axi_rsp_i.r.id);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_issue |-> !read_outstanding[read_head.tracker])
  else $error("rl_mem_if: second read for tracker %0d", read_head.tracker);

  // The noted address of a read is in place when its last beat arrives
  line_addr_t last_beat_addr;

  always_ff @(posedge clk_i) begin
    if (r_fire && axi_rsp_i.r.last && (int'(r_id) < ReadIds)) begin
      last_beat_addr <= read_addr_mirror[r_id];
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_fire && axi_rsp_i.r.last && int'(axi_rsp_i.r.id) < ReadIds |=>
                   r_log_addr == last_beat_addr)
  else $error("rl_mem_if: logged read address out of date");

  // AXI requests hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid && !axi_rsp_i.aw_ready |=> aw_valid && $stable(
      aw
  ))
  else $error("rl_mem_if: AW dropped or changed");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid && !axi_rsp_i.w_ready |=> w_valid && $stable(
      w
  ))
  else $error("rl_mem_if: W dropped or changed");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_valid && !axi_rsp_i.ar_ready |=> ar_valid && $stable(
      ar
  ))
  else $error("rl_mem_if: AR dropped or changed");

  // Internal offers hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_i && !rd_req_ready_o |=> rd_req_valid_i && $stable(
      rd_req_i
  ))
  else $error("rl_mem_if: read request dropped or changed");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   home_wr_valid_i && !home_wr_ready_o |=> home_wr_valid_i && $stable(
      home_wr_i
  ))
  else $error("rl_mem_if: home write dropped or changed");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   binv_wr_valid_i && !binv_wr_ready_o |=> binv_wr_valid_i && $stable(
      binv_wr_i
  ))
  else $error("rl_mem_if: back-invalidation write dropped or changed");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   evict_wr_valid_i && !evict_wr_ready_o |=> evict_wr_valid_i && $stable(
      evict_wr_i
  ))
  else $error("rl_mem_if: eviction write dropped or changed");

  // Nothing valid or ready on AXI in reset
  assert property (@(posedge clk_i)
                   !rst_ni ##1 !rst_ni |-> !axi_req_o.aw_valid && !axi_req_o.w_valid && !axi_req_o.ar_valid &&
                   !axi_req_o.b_ready && !axi_req_o.r_ready)
  else $error("rl_mem_if: AXI active in reset");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
