// Migration and maintenance engine

module rl_migrate
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned HoldWidth = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Commands
    input  logic        cmd_valid_i,
    output logic        cmd_ready_o,
    input  mig_cmd_t    cmd_i,
    output logic        cmd_done_o,
    output cmd_status_e cmd_status_o,

    // Register-port table access
    input  tbl_req_t tbl_req_i,
    output logic     tbl_ready_o,
    output tbl_rsp_t tbl_rsp_o,

    // Status
    output logic                 busy_o,
    output logic                 window_active_o,
    output logic                 window_sf_o,
    output logic [HoldWidth-1:0] hold_cycles_o,

    // Migration slot
    input  logic      [2:0] frame_count_i,
    output mig_op_t         mig_op_o,
    output mig_line_t       mig_line_o,
    output mig_row_t        mig_wrow_o,
    input  logic            mig_row_valid_i,
    input  mig_row_t        mig_row_i,
    input  logic            mig_line_valid_i,
    input  mig_line_t       mig_line_i,
    input  tbl_rsp_t        tbl_rsp_i,

    // Translation side port
    output chunk_idx_t                      owner_query_chunk_o,
    output logic                            owner_query_sf_o,
    input  owner_entry_t [  MaxColumns-1:0] owner_query_row_i,
    input  cam_entry_t   [Cfg.NumSlots-1:0] cam_entries_i,

    // Trackers of the home engine
    input logic       [ Cfg.NumDomains-1:0] domain_busy_i,
    input logic       [Cfg.NumTrackers-1:0] tracker_active_i,
    input domain_id_t [Cfg.NumTrackers-1:0] tracker_domain_i,
    input logic       [Cfg.NumTrackers-1:0] tracker_retire_i,

    // Back-invalidation reserve
    output logic       mig_push_valid_o,
    output binv_push_t mig_push_o,
    input  logic       reserve_free_i,

    // Eviction buffer drain and query
    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output mem_wr_req_t wr_o,
    input  line_addr_t  evb_query_addr_i,
    output logic        evb_query_hit_o,

    output err_event_t err_event_o
);

  localparam int unsigned OffsetWidth = offset_width(Cfg);
  localparam int unsigned DomainWidth = domain_width(Cfg);
  localparam int unsigned LlcChunks = llc_chunks(Cfg);
  localparam int unsigned SfChunks = sf_chunks(Cfg);
  localparam int unsigned LlcColumns = llc_columns(Cfg);
  localparam int unsigned SfColumns = sf_columns(Cfg);
  localparam logic [2:0] SlotCount = 3'(MigrationSlot);
  localparam logic [2:0] CheckCount = 3'd2;

  typedef enum logic [4:0] {
    SeqIdle,
    SeqWaitBuffers,
    SeqSourceCheck,
    SeqDestCheck,
    SeqMapRead,
    SeqWindow,
    SeqFlushClose,
    SeqFlushSettle,
    SeqFlushWait,
    SeqScanLoad,
    SeqScanNext,
    SeqSweepWait,
    SeqSweep,
    SeqFree,
    SeqFlushDrain,
    SeqFlushClear,
    SeqOwnerClose,
    SeqOwnerWrite,
    SeqDone
  } seq_e;

  typedef enum logic [1:0] {
    FlushSfSweep,
    FlushLlcSweep,
    FlushSfFree,
    FlushLlcFree
  } flush_e;

  seq_e                          state_q;
  flush_e                        flush_q;
  mig_cmd_t                      cmd_q;
  cmd_status_e                   status_q;
  owner_entry_t [MaxColumns-1:0] src_owners_q;
  logic                          resident_q;
  slot_id_t                      home_slot_q;
  mig_op_t                       close_op_q;
  mig_op_t                       commit_op_q;
  logic                          map_read_sent_q;
  logic                          settle_seen_q;

  // Flush scan position
  chunk_idx_t                    scan_chunk_q;
  column_mask_t                  scan_columns_q;
  column_idx_t                   scan_column_q;

  // Window inputs
  logic                          window_start;
  logic                          window_started_q;
  logic                          sweep_buffer_free;
  logic                          window_sf_q;
  logic                          window_sweep_q;
  logic                          window_release_q;
  chunk_idx_t                    window_src_chunk_q;
  column_idx_t                   window_src_column_q;
  chunk_idx_t                    window_dst_chunk_q;
  column_idx_t                   window_dst_column_q;
  logic                          window_busy;
  mig_op_t                       window_op;
  logic                          window_op_close;
  logic                          window_op_commit;
  logic                          window_done;
  logic                          window_slot_taken;

  // Register-port request holding register
  tbl_req_t                      hold_q;
  logic                          hold_owner_write;
  logic                          hold_blocked;
  logic                          rsp_to_port_q;

  // Slot operation
  logic                          op_from_window;
  logic                          op_from_seq;
  logic                          op_port_tbl;
  logic                          op_engine_tbl;
  logic                          owner_sent;
  logic                          slot;
  logic                          seq_taken;
  logic                          hold_active;

  // Eviction buffer
  logic                          evb_push;
  line_addr_t                    evb_push_addr;
  domain_id_t                    evb_push_domain;
  mig_line_t                     evb_push_line;
  logic                          evb_empty;

  assign slot = (frame_count_i == SlotCount);
  assign seq_taken = slot && op_from_seq;
  assign window_slot_taken = slot && op_from_window;

  // Check the command's rules and form its close and commit
  logic        resident;
  slot_id_t    home_slot;
  logic        is_flush;
  logic        is_release;
  cmd_status_e check_status;
  mig_op_t     close_op;
  mig_op_t     commit_op;

  rl_migrate_check #(
      .Cfg(Cfg)
  ) u_check (
      .cmd_i        (cmd_q),
      .src_owners_i (src_owners_q),
      .dst_owners_i (owner_query_row_i),
      .cam_entries_i(cam_entries_i),
      .resident_o   (resident),
      .home_slot_o  (home_slot),
      .is_flush_o   (is_flush),
      .is_release_o (is_release),
      .status_o     (check_status),
      .close_op_o   (close_op),
      .commit_op_o  (commit_op)
  );

  // Check the current map entry against the source chunk
  // The group of the old entry plays no part in the check
  /* verilator lint_off UNUSEDSIGNAL */
  map_entry_t map_read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       map_matches;
  assign map_read = map_entry_t'(tbl_rsp_i.rdata[$bits(map_entry_t)-1:0]);
  assign map_matches = !tbl_rsp_i.error && map_read.valid && (map_read.pchunk == cmd_q.src_chunk);

  // Owned columns of the scanned chunk
  column_mask_t scan_owned;
  logic         scan_sf;
  int unsigned  scan_chunks;
  int unsigned  scan_columns;
  column_idx_t  scan_pick;
  always_comb begin
    scan_sf      = (flush_q == FlushSfSweep) || (flush_q == FlushSfFree);
    scan_chunks  = scan_sf ? SfChunks : LlcChunks;
    scan_columns = scan_sf ? SfColumns : LlcColumns;
    for (int unsigned column = 0; column < MaxColumns; column++) begin
      scan_owned[column] = (column < scan_columns) && !owner_query_row_i[column].free
                        && (owner_query_row_i[column].domain == cmd_q.domain);
    end
    scan_pick = '0;
    for (int unsigned column = MaxColumns; column > 0; column--) begin
      if (scan_columns_q[column-1]) begin
        scan_pick = column_idx_t'(column - 1);
      end
    end
  end

  // Point the owner query at the row in use
  always_comb begin
    owner_query_sf_o    = cmd_q.sf;
    owner_query_chunk_o = cmd_q.src_chunk;
    if (state_q == SeqDestCheck) begin
      owner_query_chunk_o = cmd_q.dst_chunk;
    end else if (state_q == SeqScanLoad) begin
      owner_query_sf_o    = scan_sf;
      owner_query_chunk_o = scan_chunk_q;
    end
  end

  // Sequence commands, flushes and owner writes
  logic buffers_free;
  assign buffers_free = evb_empty && reserve_free_i;
  assign sweep_buffer_free = scan_sf ? reserve_free_i : evb_empty;

  // Find the flushed domain's trackers that are still running
  logic [Cfg.NumTrackers-1:0] domain_trackers;
  logic [Cfg.NumTrackers-1:0] flush_wait_q;

  always_comb begin
    for (int unsigned tracker = 0; tracker < Cfg.NumTrackers; tracker++) begin
      domain_trackers[tracker] = tracker_active_i[tracker] && !tracker_retire_i[tracker]
                              && (tracker_domain_i[tracker] == cmd_q.domain);
    end
  end

  // Take the snapshot when the close has settled, then drop each tracker as it retires. Requests
  // that get a tracker later see the closed domain in every pass, so the flush never waits for
  // them and the domain's own traffic cannot hold it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_wait_q <= '0;
    end else if ((state_q == SeqFlushSettle) && settle_seen_q && slot) begin
      flush_wait_q <= domain_trackers;
    end else begin
      flush_wait_q <= flush_wait_q & tracker_active_i & ~tracker_retire_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= SeqIdle;
      flush_q             <= FlushSfSweep;
      cmd_q               <= '0;
      status_q            <= CmdOk;
      src_owners_q        <= '0;
      resident_q          <= 1'b0;
      home_slot_q         <= '0;
      close_op_q          <= '0;
      commit_op_q         <= '0;
      map_read_sent_q     <= 1'b0;
      settle_seen_q       <= 1'b0;
      scan_chunk_q        <= '0;
      scan_columns_q      <= '0;
      scan_column_q       <= '0;
      window_sf_q         <= 1'b0;
      window_sweep_q      <= 1'b0;
      window_release_q    <= 1'b0;
      window_src_chunk_q  <= '0;
      window_src_column_q <= '0;
      window_dst_chunk_q  <= '0;
      window_dst_column_q <= '0;
    end else begin
      unique case (state_q)
        SeqIdle: begin
          if (hold_q.valid && hold_owner_write) begin
            state_q <= SeqOwnerClose;
          end else if (cmd_valid_i && init_done_i) begin
            cmd_q   <= cmd_i;
            state_q <= SeqWaitBuffers;
          end
        end

        // Check at frame count 2, so that a table write taken in the last slot has reached the
        // CAM and owner flip-flops before they are read. Wait for the last window's hold to end
        // too, or a close in its final slot would join the two holds into one.
        SeqWaitBuffers: begin
          if (buffers_free && !hold_active && (frame_count_i == CheckCount)) begin
            state_q <= SeqSourceCheck;
          end
        end
        SeqSourceCheck: begin
          src_owners_q <= owner_query_row_i;
          state_q      <= SeqDestCheck;
        end
        SeqDestCheck: begin
          resident_q  <= resident;
          home_slot_q <= home_slot;
          close_op_q  <= close_op;
          commit_op_q <= commit_op;
          status_q    <= check_status;
          map_read_sent_q <= 1'b0;
          if (check_status != CmdOk) begin
            state_q <= SeqDone;
          end else if (is_flush) begin
            state_q <= SeqFlushClose;
          end else if (resident) begin
            state_q <= SeqMapRead;
          end else begin
            state_q <= SeqWindow;
          end
          window_sf_q         <= cmd_q.sf;
          window_sweep_q      <= 1'b0;
          window_release_q    <= is_release;
          window_src_chunk_q  <= cmd_q.src_chunk;
          window_src_column_q <= cmd_q.src_column;
          window_dst_chunk_q  <= cmd_q.dst_chunk;
          window_dst_column_q <= cmd_q.dst_column;
        end
        SeqMapRead: begin
          if (slot && op_engine_tbl) begin
            map_read_sent_q <= 1'b1;
          end
          if (map_read_sent_q && tbl_rsp_i.valid && !rsp_to_port_q) begin
            if (map_matches) begin
              state_q <= SeqWindow;
            end else begin
              status_q <= CmdErrRule;
              state_q  <= SeqDone;
            end
          end
        end
        SeqWindow: begin
          if (window_done) begin
            state_q <= SeqDone;
          end
        end

        // Close the domain and let its trackers finish
        SeqFlushClose: begin
          settle_seen_q <= 1'b0;
          if (seq_taken) begin
            state_q <= SeqFlushSettle;
          end
        end
        SeqFlushSettle: begin
          if (slot) begin
            settle_seen_q <= 1'b1;
          end
          if (settle_seen_q && slot) begin
            state_q <= SeqFlushWait;
          end
        end
        SeqFlushWait: begin
          if (flush_wait_q == '0) begin
            flush_q      <= FlushSfSweep;
            scan_chunk_q <= '0;
            state_q      <= SeqScanLoad;
          end
        end

        // Walk the chunks of one array for the domain's blocks
        SeqScanLoad: begin
          scan_columns_q <= scan_owned;
          state_q        <= SeqScanNext;
        end
        SeqScanNext: begin
          if (scan_columns_q != '0) begin
            scan_column_q  <= scan_pick;
            scan_columns_q <= scan_columns_q & (scan_columns_q - 1'b1);
            if ((flush_q == FlushSfSweep) || (flush_q == FlushLlcSweep)) begin
              state_q <= SeqSweepWait;
            end else begin
              state_q <= SeqFree;
            end
          end else if (int'(scan_chunk_q) == scan_chunks - 1) begin
            scan_chunk_q <= '0;
            unique case (flush_q)
              FlushSfSweep: state_q <= SeqFlushDrain;
              FlushLlcSweep: begin
                flush_q <= FlushSfFree;
                state_q <= SeqScanLoad;
              end
              FlushSfFree: begin
                flush_q <= FlushLlcFree;
                state_q <= SeqScanLoad;
              end
              default: state_q <= SeqFlushClear;
            endcase
          end else begin
            scan_chunk_q <= scan_chunk_q + 1'b1;
            state_q      <= SeqScanLoad;
          end
        end
        SeqSweepWait: begin
          window_sf_q         <= scan_sf;
          window_sweep_q      <= 1'b1;
          window_release_q    <= 1'b0;
          window_src_chunk_q  <= scan_chunk_q;
          window_src_column_q <= scan_column_q;
          window_dst_chunk_q  <= scan_chunk_q;
          window_dst_column_q <= scan_column_q;
          if (sweep_buffer_free) begin
            state_q <= SeqSweep;
          end
        end
        SeqSweep: begin
          if (window_done) begin
            state_q <= SeqScanNext;
          end
        end
        SeqFree: begin
          if (seq_taken) begin
            state_q <= SeqScanNext;
          end
        end
        SeqFlushDrain: begin
          if (reserve_free_i) begin
            flush_q <= FlushLlcSweep;
            state_q <= SeqScanLoad;
          end
        end
        SeqFlushClear: begin
          if (seq_taken) begin
            state_q <= SeqDone;
          end
        end

        // Two-phase owner write from the register port
        SeqOwnerClose: begin
          if (seq_taken) begin
            state_q <= SeqOwnerWrite;
          end
        end
        SeqOwnerWrite: begin
          if (owner_sent && tbl_rsp_i.valid) begin
            state_q <= SeqIdle;
          end
        end

        default: state_q <= SeqIdle;
      endcase
    end
  end

  assign cmd_ready_o = (state_q == SeqIdle) && init_done_i && !(hold_q.valid && hold_owner_write);
  assign cmd_done_o = (state_q == SeqDone);
  assign cmd_status_o = status_q;
  assign busy_o = (state_q != SeqIdle) && (state_q != SeqOwnerClose) && (state_q != SeqOwnerWrite);

  // Start the window once the sequencer reaches it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_started_q <= 1'b0;
    end else if (state_q != SeqWindow) begin
      window_started_q <= 1'b0;
    end else if (window_start) begin
      window_started_q <= 1'b1;
    end
  end

  assign window_start = !window_busy && (((state_q == SeqWindow) && !window_started_q)
                                || ((state_q == SeqSweepWait) && sweep_buffer_free));

  // Hold register-port accesses to the migrating domain's tables until the command ends
  always_comb begin
    cam_entry_t cam_write;
    block_id_t  block;
    logic       command_active;
    cam_write = cam_entry_t'(hold_q.wdata[$bits(cam_entry_t)-1:0]);
    block = '{sf: (hold_q.sel == TblSfOwner), pchunk: hold_q.index, column: hold_q.column};
    hold_owner_write = hold_q.write && ((hold_q.sel == TblLlcOwner) || (hold_q.sel == TblSfOwner));
    command_active = (state_q != SeqIdle) && (state_q != SeqWaitBuffers)
                  && (state_q != SeqOwnerClose) && (state_q != SeqOwnerWrite);
    hold_blocked = 1'b0;
    if (command_active) begin
      unique case (hold_q.sel)
        TblCam: begin
          if (int'(hold_q.slot) < Cfg.NumSlots) begin
            hold_blocked = cam_entries_i[hold_q.slot].valid
                        && (cam_entries_i[hold_q.slot].domain == cmd_q.domain);
          end
          hold_blocked |= hold_q.write && cam_write.valid && (cam_write.domain == cmd_q.domain);
        end
        TblLlcMap, TblSfMap: begin
          hold_blocked = resident_q && (hold_q.slot == home_slot_q);
        end
        default: begin
          hold_blocked = is_flush || (block == close_op_q.block_a) || (block == close_op_q.block_b);
        end
      endcase
    end
  end

  // Choose, register and time the slot operation
  rl_migrate_slot #(
      .Cfg(Cfg)
  ) u_slot (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done_i),
      .slot_i            (slot),
      .window_busy_i     (window_busy),
      .window_op_i       (window_op),
      .window_op_close_i (window_op_close),
      .window_op_commit_i(window_op_commit),
      .window_sweep_i    (window_sweep_q),
      .window_sf_i       (window_sf_q),
      .owner_start_i     ((state_q == SeqIdle) && hold_q.valid && hold_owner_write),
      .owner_close_i     (state_q == SeqOwnerClose),
      .owner_write_i     (state_q == SeqOwnerWrite),
      .flush_close_i     (state_q == SeqFlushClose),
      .free_i            (state_q == SeqFree),
      .flush_clear_i     (state_q == SeqFlushClear),
      .map_read_i        ((state_q == SeqMapRead) && !map_read_sent_q),
      .cmd_domain_i      (cmd_q.domain),
      .cmd_sf_i          (cmd_q.sf),
      .cmd_lchunk_i      (cmd_q.lchunk),
      .home_slot_i       (home_slot_q),
      .scan_sf_i         (scan_sf),
      .scan_chunk_i      (scan_chunk_q),
      .scan_column_i     (scan_column_q),
      .hold_i            (hold_q),
      .hold_owner_write_i(hold_owner_write),
      .hold_blocked_i    (hold_blocked),
      .op_o              (mig_op_o),
      .from_window_o     (op_from_window),
      .from_seq_o        (op_from_seq),
      .port_tbl_o        (op_port_tbl),
      .engine_tbl_o      (op_engine_tbl),
      .owner_sent_o      (owner_sent),
      .active_o          (hold_active),
      .active_sf_o       (window_sf_o),
      .hold_cycles_o     (hold_cycles_o)
  );

  assign window_active_o = hold_active;

  // Take and answer register-port requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q        <= '0;
      rsp_to_port_q <= 1'b0;
    end else begin
      if (tbl_ready_o && tbl_req_i.valid) begin
        hold_q <= tbl_req_i;
      end else if ((slot && op_port_tbl) || (seq_taken && (state_q == SeqOwnerWrite))) begin
        hold_q.valid <= 1'b0;
      end
      if ((slot && op_port_tbl) || (seq_taken && (state_q == SeqOwnerWrite))) begin
        rsp_to_port_q <= 1'b1;
      end else if (tbl_rsp_i.valid) begin
        rsp_to_port_q <= 1'b0;
      end
    end
  end

  assign tbl_ready_o = !hold_q.valid && init_done_i;
  always_comb begin
    tbl_rsp_o       = tbl_rsp_i;
    tbl_rsp_o.valid = tbl_rsp_i.valid && rsp_to_port_q;
  end

  // Window schedule
  rl_migrate_window #(
      .Cfg(Cfg)
  ) u_window (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (window_start),
      .sf_i             (window_sf_q),
      .sweep_i          (window_sweep_q),
      .release_i        (window_release_q),
      .domain_i         (cmd_q.domain),
      .lchunk_i         (cmd_q.lchunk),
      .src_chunk_i      (window_src_chunk_q),
      .src_column_i     (window_src_column_q),
      .dst_chunk_i      (window_dst_chunk_q),
      .dst_column_i     (window_dst_column_q),
      .close_op_i       (window_sweep_q ? '0 : close_op_q),
      .commit_op_i      (window_sweep_q ? '0 : commit_op_q),
      .busy_o           (window_busy),
      .op_o             (window_op),
      .op_close_o       (window_op_close),
      .op_commit_o      (window_op_commit),
      .slot_taken_i     (window_slot_taken),
      .done_o           (window_done),
      .mig_row_valid_i  (mig_row_valid_i),
      .mig_row_i        (mig_row_i),
      .mig_line_valid_i (mig_line_valid_i),
      .mig_line_i       (mig_line_i),
      .mig_line_o       (mig_line_o),
      .mig_wrow_o       (mig_wrow_o),
      .evb_push_o       (evb_push),
      .evb_push_addr_o  (evb_push_addr),
      .evb_push_domain_o(evb_push_domain),
      .evb_push_line_o  (evb_push_line),
      .binv_push_valid_o(mig_push_valid_o),
      .binv_push_o      (mig_push_o)
  );

  // Eviction buffer
  rl_migrate_evict #(
      .Cfg(Cfg)
  ) u_evict (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (evb_push),
      .push_addr_i  (evb_push_addr),
      .push_domain_i(evb_push_domain),
      .push_line_i  (evb_push_line),
      .wr_valid_o   (wr_valid_o),
      .wr_ready_i   (wr_ready_i),
      .wr_o         (wr_o),
      .query_addr_i (evb_query_addr_i),
      .query_hit_o  (evb_query_hit_o),
      .empty_o      (evb_empty)
  );

  // Log a rejected command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_event_o <= '0;
    end else begin
      err_event_o        <= '0;
      err_event_o.valid  <= (state_q == SeqDone) && (status_q != CmdOk);
      err_event_o.kind   <= ErrRegister;
      err_event_o.domain <= cmd_q.domain;
      err_event_o.set    <= set_idx_t'(cmd_q.src_chunk) << OffsetWidth;
      err_event_o.way    <= way_idx_t'(cmd_q.src_column) * way_idx_t'(Cfg.ColumnWays);
    end
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Command handshake: one at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i && cmd_ready_o |=> busy_o)
  else $error("rl_migrate: command taken without starting");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_done_o |=> !cmd_done_o)
  else $error("rl_migrate: done held for two cycles");

  // Table request held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tbl_req_i.valid && !tbl_ready_o |=> tbl_req_i.valid)
  else $error("rl_migrate: table request withdrawn");

  // Only one table response outstanding
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot && op_port_tbl |-> !rsp_to_port_q)
  else $error("rl_migrate: second table access before the first answered");

  // Window and buffer preconditions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   window_start && !window_sweep_q |-> evb_empty && reserve_free_i)
  else $error("rl_migrate: window started with the buffers in use");

  // Frame count advances by one
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot |-> $past(
      frame_count_i
  ) == 3'(MigrationSlot - 1))
  else $error("rl_migrate: frame count out of step");

  // A flushed domain with no tracker left has an empty snapshot
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == SeqFlushWait) && (int'(cmd_q.domain) < Cfg.NumDomains)
                   && !domain_busy_i[cmd_q.domain[DomainWidth-1:0]] |=> (flush_wait_q == '0))
  else $error("rl_migrate: flush still waits for a tracker of a domain that holds none");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
