// Ownership proof harness

module rl_fv_own
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgProof
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     cmd_valid_i,
    input mig_cmd_t cmd_i,
    input tbl_req_t tbl_req_i,

    // Home passes and their allocations
    input logic        home_valid_i,
    input domain_id_t  home_domain_i,
    input chunk_idx_t  home_llc_lchunk_i,
    input chunk_idx_t  home_sf_lchunk_i,
    input logic [1:0]  alloc_i,
    input column_idx_t alloc_column_i[2],
    input logic        alloc_offset_i[2],
    input logic        alloc_way_i   [2],

    // Evictions and the row fields that the harness does not store
    input logic     evict_valid_i,
    input logic     evict_sf_i,
    input set_idx_t evict_set_i,
    input way_idx_t evict_way_i,
    input mig_row_t row_flags_i,

    input logic       [ Cfg.NumDomains-1:0] domain_busy_i,
    input logic       [Cfg.NumTrackers-1:0] tracker_active_i,
    input domain_id_t [Cfg.NumTrackers-1:0] tracker_domain_i,
    input logic       [Cfg.NumTrackers-1:0] tracker_retire_i,

    input logic       reserve_free_i,
    input logic       wr_ready_i,
    input line_addr_t evb_query_addr_i
);

  localparam int unsigned NumArrays = 2;
  localparam int unsigned Chunks = llc_chunks(Cfg);
  localparam int unsigned Columns = llc_columns(Cfg);
  localparam int unsigned Sets = Cfg.LlcSets;
  localparam int unsigned Ways = Cfg.LlcWays;
  localparam int unsigned Offsets = Cfg.BlockSets;
  localparam int unsigned ColumnWays = Cfg.ColumnWays;
  localparam int unsigned Slots = Cfg.NumSlots;
  localparam int unsigned OffsetWidth = offset_width(Cfg);
  localparam int unsigned ChunkWidth = llc_chunk_width(Cfg);
  localparam int unsigned DomainWidth = domain_width(Cfg);
  localparam int unsigned ColumnWayWidth = $clog2(Cfg.ColumnWays);
  localparam int unsigned MapWords = Slots * Chunks;
  localparam int unsigned MapWordWidth = 1 + $bits(group_t) + ChunkWidth;
  localparam int unsigned LlcLastStep = 1 + 2 * ColumnWays;
  localparam int unsigned SfLastStep = 3;

  // Frame counts: the engine checks commands at 2, the harness starts at 3 and the slot is 7
  localparam logic [2:0] FrameCheck = 3'd2;
  localparam logic [2:0] FrameStart = 3'd3;
  localparam logic [2:0] FrameSlot = 3'(MigrationSlot);

  typedef logic [DomainWidth-1:0] line_domain_t;

  // Stored line of the tag model: the domain rides in the low tag bits, which the engine copies
  // with the entry
  typedef struct packed {
    logic                  valid;
    logic [ChunkWidth-1:0] lchunk;
    line_domain_t          domain;
  } line_t;

  // The engine's own encodings, which hierarchical names cannot reach. They must follow the order
  // of the enumerations in rl_migrate and rl_migrate_window.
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

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseClose,
    PhaseBody,
    PhaseCommit
  } phase_e;

  // Nothing is reset: every register starts from a state that meets the invariants below
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  // Frame, engine and P1 registers, as in the tag pipeline
  logic        [2:0]               frame;
  logic                            cmd_ready;
  logic                            cmd_done;
  cmd_status_e                     cmd_status;
  mig_op_t                         mig_op;
  mig_row_t                        mig_wrow;
  mig_op_t                         p1_mig_q;
  logic                            p1_valid_q;
  domain_id_t                      p1_domain_q;
  chunk_idx_t                      p1_llc_lchunk_q;
  chunk_idx_t                      p1_sf_lchunk_q;
  tbl_rsp_t                        xlate_tbl_rsp;
  chunk_idx_t                      owner_query_chunk;
  logic                            owner_query_sf;
  owner_entry_t [MaxColumns-1:0]   owner_query_row;
  cam_entry_t   [Cfg.NumSlots-1:0] cam_entries;
  logic                            row_valid_q;
  mig_row_t                        row_q;
  logic                            line_valid_q;
  occ_set_t     [ NumArrays-1:0]   occ_set;
  logic                            init_done;

  rl_fv_engine #(
      .Cfg       (Cfg),
      .ShortFrame(1'b1),
      .FreeStart (1'b1)
  ) u_engine (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done),
      .frame_o            (frame),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_i              (cmd_i),
      .cmd_ready_o        (cmd_ready),
      .cmd_done_o         (cmd_done),
      .cmd_status_o       (cmd_status),
      .tbl_req_i          (tbl_req_i),
      .mig_op_o           (mig_op),
      .mig_wrow_o         (mig_wrow),
      .mig_row_valid_i    (row_valid_q),
      .mig_row_i          (row_q),
      .mig_line_valid_i   (line_valid_q),
      .mig_line_i         ('0),
      .tbl_rsp_i          (xlate_tbl_rsp),
      .owner_query_chunk_o(owner_query_chunk),
      .owner_query_sf_o   (owner_query_sf),
      .owner_query_row_i  (owner_query_row),
      .cam_entries_i      (cam_entries),
      .domain_busy_i      (domain_busy_i),
      .tracker_active_i   (tracker_active_i),
      .tracker_domain_i   (tracker_domain_i),
      .tracker_retire_i   (tracker_retire_i),
      .reserve_free_i     (reserve_free_i),
      .wr_ready_i         (wr_ready_i),
      .evb_query_addr_i   (evb_query_addr_i)
  );

  // Send the slot operation to P1 at count 0, and home passes to P1 at counts 2, 3 and 7, so that
  // their allocations at P5 never meet a slot operation at P1
  always_ff @(posedge clk_i) begin
    p1_mig_q        <= (frame == FrameSlot) ? mig_op : '0;
    p1_valid_q      <= home_valid_i && (frame != FrameSlot) && (frame != 3'd0);
    p1_domain_q     <= home_domain_i;
    p1_llc_lchunk_q <= home_llc_lchunk_i;
    p1_sf_lchunk_q  <= home_sf_lchunk_i;
  end

  // Owner writes name a domain of the build, because neither the register file nor the tables
  // refuse one outside it
  function automatic logic owner_write_in_range(tbl_req_t request);
    owner_entry_t written;
    written = owner_entry_t'(request.wdata[$bits(owner_entry_t)-1:0]);
    return !(request.valid && request.write &&
             ((request.sel == TblLlcOwner) || (request.sel == TblSfOwner))) ||
           written.free || (int'(written.domain) < Cfg.NumDomains);
  endfunction

  always_comb assume (owner_write_in_range(tbl_req_i));

  chunk_idx_t p2_llc_pchunk;
  chunk_idx_t p2_sf_pchunk;
  xlate_res_t p3_res;
  logic       llc_blocks_closed;
  logic       sf_blocks_closed;

  rl_xlate #(
      .Cfg(Cfg)
  ) u_xlate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_o        (init_done),
      .p1_valid_i         (p1_valid_q),
      .p1_domain_i        (p1_domain_q),
      .p1_llc_lchunk_i    (p1_llc_lchunk_q),
      .p1_sf_lchunk_i     (p1_sf_lchunk_q),
      .p2_llc_pchunk_o    (p2_llc_pchunk),
      .p2_sf_pchunk_o     (p2_sf_pchunk),
      .p3_res_o           (p3_res),
      .p1_mig_op_i        (p1_mig_q),
      .tbl_rsp_o          (xlate_tbl_rsp),
      .llc_occ_set_i      (occ_set[0]),
      .sf_occ_set_i       (occ_set[1]),
      .owner_query_sf_i   (owner_query_sf),
      .owner_query_chunk_i(owner_query_chunk),
      .owner_query_row_o  (owner_query_row),
      .cam_entries_o      (cam_entries),
      .llc_blocks_closed_o(llc_blocks_closed),
      .sf_blocks_closed_o (sf_blocks_closed)
  );

  // ---------------------------------------------------------------------------
  // Table state
  // ---------------------------------------------------------------------------

  owner_entry_t [       Columns-1:0] owner    [NumArrays][Chunks];
  logic         [       Columns-1:0] closed   [NumArrays][Chunks];
  logic         [       Columns-1:0] occupied [NumArrays][Chunks];
  map_entry_t                        map      [NumArrays][Slots][Chunks];
  logic         [  MapWordWidth-1:0] map_word [NumArrays][MapWords];
  logic         [  MapWordWidth-1:0] map_rdata[NumArrays];
  cam_entry_t   [         Slots-1:0] cam;
  logic         [Cfg.NumDomains-1:0] closing;

  // Map RAM words hold the valid bit, the group and the physical chunk bits of the array
  function automatic map_entry_t stored_map(logic [MapWordWidth-1:0] word);
    return '{valid: word[$bits(group_t)+ChunkWidth], group: word[ChunkWidth+:$bits(group_t)],
             pchunk: chunk_idx_t'(word[ChunkWidth-1:0])};
  endfunction

  assign cam          = u_xlate.cam_q;
  assign closing      = u_xlate.closing_q;
  assign map_rdata[0] = u_xlate.g_array[0].u_map_ram.g_behavioral.rdata;
  assign map_rdata[1] = u_xlate.g_array[1].u_map_ram.g_behavioral.rdata;

  for (genvar chunk = 0; chunk < Chunks; chunk++) begin : g_tables
    assign owner[0][chunk]    = u_xlate.g_array[0].owner_q[chunk];
    assign owner[1][chunk]    = u_xlate.g_array[1].owner_q[chunk];
    assign closed[0][chunk]   = u_xlate.g_array[0].closed_q[chunk];
    assign closed[1][chunk]   = u_xlate.g_array[1].closed_q[chunk];
    assign occupied[0][chunk] = u_xlate.g_array[0].occupied_q[chunk];
    assign occupied[1][chunk] = u_xlate.g_array[1].occupied_q[chunk];
    for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
      localparam int unsigned Index = slot * Chunks + chunk;
      assign map_word[0][Index] = u_xlate.g_array[0].u_map_ram.g_behavioral.memory[Index];
      assign map_word[1][Index] = u_xlate.g_array[1].u_map_ram.g_behavioral.memory[Index];
      assign map[0][slot][chunk] = stored_map(map_word[0][Index]);
      assign map[1][slot][chunk] = stored_map(map_word[1][Index]);
    end
  end

  // Whether a domain owns a column of a chunk, now or after this cycle's owner changes. The
  // tables take the low bits of a block's chunk and column, as an owner write names them.
  function automatic logic owns(owner_entry_t [Columns-1:0] row, line_domain_t domain);
    logic found;
    found = 1'b0;
    for (int unsigned column = 0; column < Columns; column++) begin
      found |= !row[column].free && (row[column].domain == domain_id_t'(domain));
    end
    return found;
  endfunction

  owner_entry_t [Columns-1:0] owner_next[NumArrays][Chunks];
  logic owner_write_ok[NumArrays];
  assign owner_write_ok[0] = u_xlate.g_array[0].owner_write_ok;
  assign owner_write_ok[1] = u_xlate.g_array[1].owner_write_ok;

  always_comb begin
    logic commit;
    commit = p1_mig_q.valid && (p1_mig_q.kind == MigCommit);
    for (int unsigned array = 0; array < NumArrays; array++) begin
      for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
        for (int unsigned column = 0; column < Columns; column++) begin
          owner_next[array][chunk][column] = owner[array][chunk][column];
          if (commit && (p1_mig_q.block_a.sf == array[0]) &&
              (int'(p1_mig_q.block_a.pchunk[ChunkWidth-1:0]) == chunk) &&
              (int'(p1_mig_q.block_a.column[0]) == column)) begin
            owner_next[array][chunk][column] = p1_mig_q.owner_a;
          end
          if (commit && p1_mig_q.block_b_valid && (p1_mig_q.block_b.sf == array[0]) &&
              (int'(p1_mig_q.block_b.pchunk[ChunkWidth-1:0]) == chunk) &&
              (int'(p1_mig_q.block_b.column[0]) == column)) begin
            owner_next[array][chunk][column] = p1_mig_q.owner_b;
          end
          if (owner_write_ok[array] && (int'(p1_mig_q.block_a.pchunk[ChunkWidth-1:0]) == chunk) &&
              (int'(p1_mig_q.block_a.column[0]) == column)) begin
            owner_next[array][chunk][column] = p1_mig_q.owner_a;
          end
        end
      end
    end
  end

  // The CAM holds distinct domains of the build, and the sweep has ended
  logic tables_ok;
  always_comb begin
    tables_ok = init_done;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      tables_ok &= !cam[slot].valid || (int'(cam[slot].domain) < Cfg.NumDomains);
      for (int unsigned other = slot + 1; other < Slots; other++) begin
        tables_ok &= !(cam[slot].valid && cam[other].valid &&
                       (cam[slot].domain == cam[other].domain));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Map entries and the domain each was written for
  // ---------------------------------------------------------------------------

  // Note which domain each map entry was restored or committed for. A slot that leaves residency
  // unbinds its entries, so that its old map needs no care until it is restored again. The end of
  // a flush unbinds every entry noted for the flushed domain, in any slot.
  logic         bound_q [NumArrays][Slots][Chunks];
  line_domain_t bind_q  [NumArrays][Slots][Chunks];

  logic       tbl_cam_write;
  cam_entry_t tbl_cam_entry;
  tbl_req_t   p1_tbl;
  assign p1_tbl        = p1_mig_q.tbl;
  assign tbl_cam_write = u_xlate.tbl_cam_write;
  assign tbl_cam_entry = u_xlate.tbl_cam_entry;

  logic map_restore[NumArrays];
  assign map_restore[0] = u_xlate.g_array[0].tbl_map_write;
  assign map_restore[1] = u_xlate.g_array[1].tbl_map_write;

  logic         map_commit;
  logic         domain_clear;
  line_domain_t restore_domain;
  assign map_commit = p1_mig_q.valid && (p1_mig_q.kind == MigCommit) && p1_mig_q.map_write;
  assign domain_clear = p1_mig_q.valid && (p1_mig_q.kind == MigDomainClear);
  assign restore_domain = line_domain_t'(p1_tbl.wdata[$bits(map_entry_t)+:DomainWidth]);

  always_ff @(posedge clk_i) begin
    for (int unsigned array = 0; array < NumArrays; array++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
          logic         bound;
          line_domain_t domain;
          bound  = bound_q[array][slot][chunk];
          domain = bind_q[array][slot][chunk];
          if (map_restore[array] && (int'(p1_tbl.slot) == slot) &&
              (int'(p1_tbl.index) == chunk)) begin
            bound  = 1'b1;
            domain = restore_domain;
          end
          if (map_commit && (p1_mig_q.block_a.sf == array[0]) &&
              (int'(p1_mig_q.map_slot) == slot) && (int'(p1_mig_q.map_lchunk) == chunk)) begin
            bound  = 1'b1;
            domain = line_domain_t'(p1_mig_q.domain);
          end
          if ((tbl_cam_write && (int'(p1_tbl.slot) == slot) && cam[slot].valid &&
               (tbl_cam_entry != cam[slot])) ||
              (domain_clear && cam[slot].valid && (cam[slot].domain == p1_mig_q.domain)) ||
              (domain_clear && (domain == line_domain_t'(p1_mig_q.domain)))) begin
            bound = 1'b0;
          end
          bound_q[array][slot][chunk] <= bound;
          bind_q[array][slot][chunk]  <= domain;
        end
      end
    end
  end

  // Map lemmas: a bound entry points to a chunk where its domain owns a column, unless the domain
  // is being flushed, and a resident slot's entries are bound to its domain
  logic map_bound_ok;
  logic map_resident_ok;
  always_comb begin
    map_bound_ok    = 1'b1;
    map_resident_ok = 1'b1;
    for (int unsigned array = 0; array < NumArrays; array++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
          if (map[array][slot][chunk].valid && bound_q[array][slot][chunk] &&
              !closing[bind_q[array][slot][chunk]]) begin
            map_bound_ok &= owns(owner[array][map[array][slot][chunk].pchunk[ChunkWidth-1:0]],
                                 bind_q[array][slot][chunk]);
          end
          if (map[array][slot][chunk].valid && cam[slot].valid) begin
            map_resident_ok &= bound_q[array][slot][chunk] &&
                               (domain_id_t'(bind_q[array][slot][chunk]) == cam[slot].domain);
          end
        end
      end
    end
  end

  // Software rules on table changes, taken where they reach the tables
  logic rule_cam;
  logic rule_last_column;
  always_comb begin
    rule_cam         = 1'b1;
    rule_last_column = 1'b1;
    for (int unsigned array = 0; array < NumArrays; array++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
          // Make a slot resident only with both maps restored for its domain
          if (tbl_cam_write && tbl_cam_entry.valid && (tbl_cam_entry != cam[slot]) &&
              (int'(p1_tbl.slot) == slot) && map[array][slot][chunk].valid) begin
            rule_cam &= bound_q[array][slot][chunk] &&
                        (domain_id_t'(bind_q[array][slot][chunk]) == tbl_cam_entry.domain);
          end
          // Never take away a domain's last column of a chunk that a bound entry points to
          if (map[array][slot][chunk].valid && bound_q[array][slot][chunk] &&
              !closing[bind_q[array][slot][chunk]] &&
              !(map_commit && (p1_mig_q.block_a.sf == array[0]) &&
                (int'(p1_mig_q.map_slot) == slot) && (int'(p1_mig_q.map_lchunk) == chunk))) begin
            rule_last_column &=
                !owns(owner[array][map[array][slot][chunk].pchunk[ChunkWidth-1:0]],
                      bind_q[array][slot][chunk]) ||
                owns(owner_next[array][map[array][slot][chunk].pchunk[ChunkWidth-1:0]],
                     bind_q[array][slot][chunk]);
          end
        end
      end
    end
  end

  // Keep the rule for an entry restored in the slot of a commit, whose check reads the owners
  // before that commit changes them
  logic rule_restore;
  always_comb begin
    map_entry_t restored;
    restored     = map_entry_t'(p1_tbl.wdata[$bits(map_entry_t)-1:0]);
    rule_restore = 1'b1;
    for (int unsigned array = 0; array < NumArrays; array++) begin
      if (map_restore[array] && restored.valid && !closing[restore_domain]) begin
        rule_restore &= !owns(owner[array][restored.pchunk[ChunkWidth-1:0]], restore_domain) ||
                        owns(owner_next[array][restored.pchunk[ChunkWidth-1:0]], restore_domain);
      end
    end
  end

  always_comb assume (rule_cam);
  always_comb assume (rule_restore);
  always_comb assume (rule_last_column);

  // ---------------------------------------------------------------------------
  // Tag model of both arrays
  // ---------------------------------------------------------------------------

  line_t lines_q[NumArrays][Sets][Ways];

  // Carry home passes to P5, where they allocate
  logic       p2_valid_q, p3_valid_q, p4_valid_q;
  domain_id_t p2_domain_q, p3_domain_q, p4_domain_q;
  chunk_idx_t p2_lchunk_q[2], p3_lchunk_q[2], p4_lchunk_q[2];
  xlate_res_t p4_res_q;

  always_ff @(posedge clk_i) begin
    p2_valid_q     <= p1_valid_q;
    p3_valid_q     <= p2_valid_q;
    p4_valid_q     <= p3_valid_q;
    p2_domain_q    <= p1_domain_q;
    p3_domain_q    <= p2_domain_q;
    p4_domain_q    <= p3_domain_q;
    p2_lchunk_q[0] <= p1_llc_lchunk_q;
    p2_lchunk_q[1] <= p1_sf_lchunk_q;
    p3_lchunk_q    <= p2_lchunk_q;
    p4_lchunk_q    <= p3_lchunk_q;
    p4_res_q       <= p3_res;
  end

  // Decide at P4 as the decoder does: no allocation without a translation in both arrays, with a
  // closed block or while the domain closes
  logic         p4_may_allocate;
  column_mask_t p4_columns[2];
  logic         p5_alloc_q [2];
  set_idx_t     p5_set_q   [2];
  way_idx_t     p5_way_q   [2];
  line_t        p5_line_q  [2];

  assign p4_columns[0] = p4_res_q.llc_columns;
  assign p4_columns[1] = p4_res_q.sf_columns;
  assign p4_may_allocate = p4_valid_q && p4_res_q.slot_hit && p4_res_q.llc_map_valid &&
                           p4_res_q.sf_map_valid && (p4_res_q.llc_columns != '0) &&
                           (p4_res_q.sf_columns != '0) && (p4_res_q.llc_closed == '0) &&
                           (p4_res_q.sf_closed == '0) && !p4_res_q.domain_closed;

  always_ff @(posedge clk_i) begin
    p5_set_q[0] <= set_idx_t'({p4_res_q.llc_pchunk[ChunkWidth-1:0], alloc_offset_i[0]});
    p5_set_q[1] <= set_idx_t'({p4_res_q.sf_pchunk[ChunkWidth-1:0], alloc_offset_i[1]});
    for (int unsigned array = 0; array < NumArrays; array++) begin
      p5_alloc_q[array] <= p4_may_allocate && alloc_i[array] &&
                           p4_columns[array][alloc_column_i[array]];
      p5_way_q[array]   <= way_idx_t'({alloc_column_i[array][0], alloc_way_i[array]});
      p5_line_q[array]  <= '{valid: 1'b1, lchunk: p4_lchunk_q[array][ChunkWidth-1:0],
                             domain: line_domain_t'(p4_domain_q)};
    end
  end

  // Decode the slot operation at P1
  logic mig_row_read;
  logic mig_move_read;
  logic mig_move_write;
  logic mig_row_write;
  assign mig_row_read   = p1_mig_q.valid && (p1_mig_q.kind == MigRowRead);
  assign mig_move_read  = p1_mig_q.valid && (p1_mig_q.kind == MigMoveRead) && !p1_mig_q.sf;
  assign mig_move_write = p1_mig_q.valid && (p1_mig_q.kind == MigMoveWrite) && !p1_mig_q.sf;
  assign mig_row_write  = p1_mig_q.valid && (p1_mig_q.kind == MigRowWrite) && p1_mig_q.sf;

  function automatic line_t entry_line(mig_entry_t entry);
    return '{valid: entry.valid, lchunk: entry.lchunk[ChunkWidth-1:0],
             domain: line_domain_t'(entry.tag[DomainWidth-1:0])};
  endfunction

  // Apply evictions, allocations and slot operations
  always_ff @(posedge clk_i) begin
    if (evict_valid_i && !closed[evict_sf_i][evict_set_i[OffsetWidth+:ChunkWidth]]
                                 [evict_way_i[ColumnWayWidth+:1]]) begin
      lines_q[evict_sf_i][evict_set_i[OffsetWidth+ChunkWidth-1:0]][evict_way_i[1:0]].valid <= 1'b0;
    end
    for (int unsigned array = 0; array < NumArrays; array++) begin
      if (p5_alloc_q[array]) begin
        lines_q[array][p5_set_q[array][OffsetWidth+ChunkWidth-1:0]][p5_way_q[array][1:0]]
            <= p5_line_q[array];
      end
    end
    if (mig_move_read) begin
      lines_q[0][p1_mig_q.set[OffsetWidth+ChunkWidth-1:0]][p1_mig_q.way[1:0]].valid <= 1'b0;
    end
    if (mig_move_write) begin
      lines_q[0][p1_mig_q.set[OffsetWidth+ChunkWidth-1:0]][p1_mig_q.way[1:0]]
          <= entry_line(p1_mig_q.entry);
    end
    if (mig_row_write) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        if (p1_mig_q.way_mask[way]) begin
          lines_q[1][p1_mig_q.set[OffsetWidth+ChunkWidth-1:0]][way] <= entry_line(mig_wrow[way]);
        end
      end
    end
  end

  // Return rows and lines one cycle after P1, with the fields that are not stored left free
  always_ff @(posedge clk_i) begin
    row_valid_q  <= mig_row_read;
    line_valid_q <= mig_move_read;
    row_q        <= '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      line_t stored;
      stored = lines_q[p1_mig_q.sf][p1_mig_q.set[OffsetWidth+ChunkWidth-1:0]][way];
      row_q[way].valid         <= stored.valid;
      row_q[way].lchunk        <= chunk_idx_t'(stored.lchunk);
      row_q[way].tag           <= tag_t'(stored.domain);
      row_q[way].dirty         <= row_flags_i[way].dirty;
      row_q[way].excl          <= row_flags_i[way].excl && p1_mig_q.sf;
      row_q[way].uncorrectable <= row_flags_i[way].uncorrectable;
      row_q[way].sharers       <= p1_mig_q.sf ? row_flags_i[way].sharers : '0;
    end
  end

  // Set occupancy where a line is placed
  logic [Columns-1:0] wrow_ways;
  always_comb begin
    wrow_ways = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (p1_mig_q.way_mask[way] && mig_wrow[way].valid) begin
        wrow_ways[way>>ColumnWayWidth] = 1'b1;
      end
    end
    occ_set = '0;
    for (int unsigned array = 0; array < NumArrays; array++) begin
      if (p5_alloc_q[array]) begin
        occ_set[array].valid        = 1'b1;
        occ_set[array].block.sf     = array[0];
        occ_set[array].block.pchunk = chunk_idx_t'(p5_set_q[array] >> OffsetWidth);
        occ_set[array].block.column = column_idx_t'(p5_way_q[array] >> ColumnWayWidth);
      end
    end
    if (mig_move_write && p1_mig_q.entry.valid) begin
      occ_set[0].valid        = 1'b1;
      occ_set[0].block.sf     = 1'b0;
      occ_set[0].block.pchunk = chunk_idx_t'(p1_mig_q.set >> OffsetWidth);
      occ_set[0].block.column = column_idx_t'(p1_mig_q.way >> ColumnWayWidth);
    end
    if (mig_row_write && (wrow_ways != '0)) begin
      occ_set[1].valid        = 1'b1;
      occ_set[1].block.sf     = 1'b1;
      occ_set[1].block.pchunk = chunk_idx_t'(p1_mig_q.set >> OffsetWidth);
      occ_set[1].block.column = column_idx_t'(wrow_ways[1]);
    end
  end

  // Every stored line sits in an occupied block of its own domain
  logic lines_ok;
  always_comb begin
    lines_ok = 1'b1;
    for (int unsigned array = 0; array < NumArrays; array++) begin
      for (int unsigned set = 0; set < Sets; set++) begin
        for (int unsigned way = 0; way < Ways; way++) begin
          if (lines_q[array][set][way].valid) begin
            lines_ok &= !owner[array][set>>OffsetWidth][way>>ColumnWayWidth].free &&
                        (owner[array][set>>OffsetWidth][way>>ColumnWayWidth].domain ==
                         domain_id_t'(lines_q[array][set][way].domain)) &&
                        occupied[array][set>>OffsetWidth][way>>ColumnWayWidth];
          end
        end
      end
    end
  end

  // Blocks that hold no line, and blocks of the command's domain
  mig_cmd_t     cmd;
  line_domain_t cmd_domain;
  logic         block_empty [NumArrays][Chunks][Columns];
  logic         cmd_owns    [NumArrays][Chunks][Columns];
  assign cmd        = u_engine.u_migrate.cmd_q;
  assign cmd_domain = line_domain_t'(cmd.domain);

  always_comb begin
    for (int unsigned array = 0; array < NumArrays; array++) begin
      for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
        for (int unsigned column = 0; column < Columns; column++) begin
          block_empty[array][chunk][column] = 1'b1;
          for (int unsigned offset = 0; offset < Offsets; offset++) begin
            for (int unsigned way = 0; way < ColumnWays; way++) begin
              block_empty[array][chunk][column] &=
                  !lines_q[array][chunk*Offsets+offset][column*ColumnWays+way].valid;
            end
          end
          cmd_owns[array][chunk][column] = !owner[array][chunk][column].free &&
                                           (owner[array][chunk][column].domain == cmd.domain);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants of the engine
  // ---------------------------------------------------------------------------

  seq_e         state;
  flush_e       flush;
  phase_e       phase;
  logic [3:0]   step;
  logic         offset;
  logic         window_sf;
  logic         window_sweep;
  logic         window_release;
  chunk_idx_t   window_chunk;
  column_idx_t  window_column;
  chunk_idx_t   scan_chunk;
  column_mask_t scan_columns;
  column_idx_t  scan_column;
  logic         scan_sf;
  logic         scan_free;
  tbl_req_t     hold;

  assign state          = seq_e'(u_engine.u_migrate.state_q);
  assign flush          = flush_e'(u_engine.u_migrate.flush_q);
  assign phase          = phase_e'(u_engine.u_migrate.u_window.phase_q);
  assign step           = u_engine.u_migrate.u_window.step_q;
  assign offset         = u_engine.u_migrate.u_window.offset_q;
  assign window_sf      = u_engine.u_migrate.window_sf_q;
  assign window_sweep   = u_engine.u_migrate.window_sweep_q;
  assign window_release = u_engine.u_migrate.window_release_q;
  assign window_chunk   = u_engine.u_migrate.window_src_chunk_q;
  assign window_column  = u_engine.u_migrate.window_src_column_q;
  assign scan_chunk     = u_engine.u_migrate.scan_chunk_q;
  assign scan_columns   = u_engine.u_migrate.scan_columns_q;
  assign scan_column    = u_engine.u_migrate.scan_column_q;
  assign scan_sf        = (flush == FlushSfSweep) || (flush == FlushSfFree);
  assign scan_free      = (flush == FlushSfFree) || (flush == FlushLlcFree);
  assign hold           = u_engine.u_migrate.hold_q;

  // Expected checks, close and commit of the command on the present tables
  owner_entry_t [MaxColumns-1:0] expect_src_row;
  owner_entry_t [MaxColumns-1:0] expect_dst_row;
  logic                          expect_resident;
  slot_id_t                      expect_home_slot;
  cmd_status_e                   expect_status;
  mig_op_t                       expect_close;
  mig_op_t                       expect_commit;

  always_comb begin
    expect_src_row = {MaxColumns{owner_entry_t'('{free: 1'b1, domain: '0})}};
    expect_dst_row = {MaxColumns{owner_entry_t'('{free: 1'b1, domain: '0})}};
    for (int unsigned column = 0; column < Columns; column++) begin
      expect_src_row[column] = owner[cmd.sf][cmd.src_chunk[ChunkWidth-1:0]][column];
      expect_dst_row[column] = owner[cmd.sf][cmd.dst_chunk[ChunkWidth-1:0]][column];
    end
  end

  rl_migrate_check #(
      .Cfg(Cfg)
  ) u_expect (
      .cmd_i        (cmd),
      .src_owners_i (expect_src_row),
      .dst_owners_i (expect_dst_row),
      .cam_entries_i(cam),
      .resident_o   (expect_resident),
      .home_slot_o  (expect_home_slot),
      .is_flush_o   (),
      .is_release_o (),
      .status_o     (expect_status),
      .close_op_o   (expect_close),
      .commit_op_o  (expect_commit)
  );

  // Registers between the slot and the tables are empty at count 3, and a home pass may be at P2
  // or P5. The one at P2 read the CAM and maps that the tables hold now. The one at P5 translated
  // before the last slot operation, so it may place a line in a block that operation closed.
  logic pipe_ok;
  always_comb begin
    logic p2_hit;
    pipe_ok = (p1_mig_q == '0) && !row_valid_q && !line_valid_q && !p3_valid_q && !p4_valid_q &&
              !u_xlate.p2_rsp_valid_q && !u_xlate.p3_rsp_q.valid &&
              !u_engine.u_migrate.rsp_to_port_q && !u_check_own.done_q &&
              (u_check_own.cmd_q == cmd) && (u_xlate.p2_valid_q == p2_valid_q) &&
              (u_xlate.p2_domain_q == p2_domain_q);
    p2_hit = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      p2_hit |= cam[slot].valid && (cam[slot].domain == p2_domain_q);
    end
    pipe_ok &= (u_xlate.p2_slot_hit_q == (p2_valid_q && p2_hit));
    if (u_xlate.p2_slot_hit_q) begin
      pipe_ok &= cam[u_xlate.p2_slot_q[0]].valid &&
                 (cam[u_xlate.p2_slot_q[0]].domain == p2_domain_q) &&
                 (u_xlate.p2_slot_q == slot_id_t'(u_xlate.p2_slot_q[0]));
      for (int unsigned array = 0; array < NumArrays; array++) begin
        pipe_ok &= map_rdata[array] ==
                   map_word[array][{u_xlate.p2_slot_q[0], p2_lchunk_q[array][ChunkWidth-1:0]}];
      end
    end
    for (int unsigned array = 0; array < NumArrays; array++) begin
      logic [ChunkWidth-1:0] chunk;
      logic                  column;
      logic                  just_closed;
      chunk  = p5_set_q[array][OffsetWidth+:ChunkWidth];
      column = p5_way_q[array][ColumnWayWidth];
      just_closed = ((phase == PhaseBody) && !window_sweep && (step == '0) && !offset &&
                     (window_sf == array[0]) &&
                     (((window_chunk[ChunkWidth-1:0] == chunk) && (window_column[0] == column)) ||
                      ((u_engine.u_migrate.window_dst_chunk_q[ChunkWidth-1:0] == chunk) &&
                       (u_engine.u_migrate.window_dst_column_q[0] == column)))) ||
                    ((state == SeqOwnerWrite) && ((hold.sel == TblSfOwner) == array[0]) &&
                     (hold.index[ChunkWidth-1:0] == chunk) && (hold.column[0] == column));
      if (p5_alloc_q[array]) begin
        pipe_ok &= !owner[array][chunk][column].free &&
                   (owner[array][chunk][column].domain == domain_id_t'(p5_line_q[array].domain)) &&
                   (!closed[array][chunk][column] || just_closed) &&
                   (!closing[p5_line_q[array].domain] || (state == SeqFlushSettle));
      end
    end
  end

  // The sequencer, its command and the window agree with the tables
  logic engine_ok;
  always_comb begin
    logic migrating;
    logic flushing;
    logic scanning;
    migrating = (state == SeqMapRead) || (state == SeqWindow);
    flushing  = (state >= SeqFlushClose) && (state <= SeqFlushClear);
    scanning  = (state >= SeqScanLoad) && (state <= SeqFree);
    engine_ok = (state <= SeqDone) && (state != SeqDestCheck) &&
                ((state != SeqDone) || (u_engine.u_migrate.status_q != CmdOk)) &&
                owner_write_in_range(hold);

    // Owner write in progress
    if ((state == SeqOwnerClose) || (state == SeqOwnerWrite)) begin
      engine_ok &= hold.valid && hold.write &&
                   ((hold.sel == TblLlcOwner) || (hold.sel == TblSfOwner)) &&
                   !u_engine.u_migrate.u_slot.owner_sent_q;
    end

    // Migration checked and not yet committed
    if (migrating) begin
      engine_ok &= (cmd.kind != CmdFlushDomain) && (expect_status == CmdOk) &&
                   (u_engine.u_migrate.status_q == CmdOk) &&
                   (u_engine.u_migrate.resident_q == expect_resident) &&
                   (u_engine.u_migrate.home_slot_q == expect_home_slot) &&
                   (u_engine.u_migrate.close_op_q == expect_close) &&
                   (u_engine.u_migrate.commit_op_q == expect_commit) &&
                   (window_sf == cmd.sf) && !window_sweep &&
                   (window_release == (cmd.kind == CmdMigrateRelease)) &&
                   (window_chunk == cmd.src_chunk) && (window_column == cmd.src_column) &&
                   (u_engine.u_migrate.window_dst_chunk_q == cmd.dst_chunk) &&
                   (u_engine.u_migrate.window_dst_column_q == cmd.dst_column);
    end

    // Flush of a domain of the build, closed after its first slot, and no other domain closed
    if (flushing) begin
      logic resident;
      resident = 1'b0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        resident |= cam[slot].valid && (cam[slot].domain == cmd.domain);
      end
      engine_ok &= (cmd.kind == CmdFlushDomain) && (int'(cmd.domain) < Cfg.NumDomains) && resident;
    end
    for (int unsigned domain = 0; domain < Cfg.NumDomains; domain++) begin
      engine_ok &= closing[domain] ==
                   (flushing && (state != SeqFlushClose) && (cmd_domain == domain));
    end

    // Blocks closed only by a window between its close and commit, or by an owner write
    for (int unsigned array = 0; array < NumArrays; array++) begin
      for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
        for (int unsigned column = 0; column < Columns; column++) begin
          logic window_block;
          logic owner_block;
          window_block = migrating && ((phase == PhaseBody) || (phase == PhaseCommit)) &&
                         (cmd.sf == array[0]) &&
                         (((cmd.src_chunk[ChunkWidth-1:0] == chunk) &&
                           (cmd.src_column[0] == column)) ||
                          ((cmd.dst_chunk[ChunkWidth-1:0] == chunk) &&
                           (cmd.dst_column[0] == column)));
          owner_block = (state == SeqOwnerWrite) && ((hold.sel == TblSfOwner) == array[0]) &&
                        (hold.index[ChunkWidth-1:0] == chunk) && (hold.column[0] == column);
          engine_ok &= closed[array][chunk][column] == (window_block || owner_block);
        end
      end
    end
    if (state == SeqFlushDrain) begin
      engine_ok &= (flush == FlushSfSweep) && (scan_chunk == '0);
    end
    if (scanning) begin
      engine_ok &= (int'(scan_chunk) < Chunks);
    end
    if (scanning && (state != SeqScanLoad)) begin
      for (int unsigned column = 0; column < MaxColumns; column++) begin
        if (scan_columns[column]) begin
          engine_ok &= (column < Columns) &&
                       cmd_owns[scan_sf][scan_chunk[ChunkWidth-1:0]][column % Columns];
        end
      end
    end
    if ((state == SeqSweepWait) || (state == SeqSweep) || (state == SeqFree)) begin
      engine_ok &= (int'(scan_column) < Columns) && !scan_columns[scan_column] &&
                   cmd_owns[scan_sf][scan_chunk[ChunkWidth-1:0]][scan_column[0]] &&
                   ((state == SeqFree) == scan_free);
    end

    // Window running only in its own states, on the command's or the scan's block
    if (phase != PhaseIdle) begin
      engine_ok &= (state == SeqWindow) || (state == SeqSweep);
    end
    if (state == SeqMapRead) begin
      engine_ok &= (phase == PhaseIdle);
    end
    if (state == SeqSweep) begin
      engine_ok &= (phase != PhaseIdle) && window_sweep && (window_sf == scan_sf) &&
                   (window_chunk == scan_chunk) && (window_column == scan_column);
    end
    if (phase == PhaseClose) begin
      engine_ok &= (step == '0) && !offset;
    end
    if (phase == PhaseBody) begin
      engine_ok &= (step <= (window_sf ? 4'(SfLastStep) : 4'(LlcLastStep))) &&
                   (u_engine.u_migrate.u_window.plan_move_q ==
                    u_engine.u_migrate.u_window.plan_move) &&
                   (u_engine.u_migrate.u_window.plan_remove_q ==
                    u_engine.u_migrate.u_window.plan_remove) &&
                   (u_engine.u_migrate.u_window.plan_dst_way_q ==
                    u_engine.u_migrate.u_window.plan_dst_way) &&
                   (u_engine.u_migrate.u_window.dst_fill_mask_q ==
                    u_engine.u_migrate.u_window.dst_fill_mask);
      if (step != '0) begin
        for (int unsigned way = 0; way < ColumnWays; way++) begin
          if (u_engine.u_migrate.u_window.src_row_q[way].valid) begin
            engine_ok &= (line_domain_t'(u_engine.u_migrate.u_window.src_row_q[way].tag) ==
                          cmd_domain);
          end
        end
      end
    end
  end

  // Blocks that a release or a sweep empties, and the flush's progress through both arrays
  logic place_ok;
  always_comb begin
    logic [ChunkWidth-1:0] chunk;
    logic                  column;
    logic                  emptying;
    logic                  scanning;
    scanning = (state >= SeqScanLoad) && (state <= SeqFree);
    chunk    = window_chunk[ChunkWidth-1:0];
    column   = window_column[0];
    emptying = window_sweep || window_release;
    place_ok = 1'b1;

    // Window: offsets done are empty, and the source row knows every line of the current one
    if (emptying && ((phase == PhaseBody) || (phase == PhaseCommit))) begin
      for (int unsigned done = 0; done < Offsets; done++) begin
        for (int unsigned way = 0; way < ColumnWays; way++) begin
          if ((phase == PhaseCommit) || (done < int'(offset))) begin
            place_ok &= !lines_q[window_sf][chunk*Offsets+done][column*ColumnWays+way].valid;
          end
        end
      end
      for (int unsigned way = 0; way < ColumnWays; way++) begin
        if ((phase == PhaseBody) && (step != '0) &&
            lines_q[window_sf][chunk*Offsets+int'(offset)][column*ColumnWays+way].valid) begin
          place_ok &= u_engine.u_migrate.u_window.src_row_q[way].valid &&
                      (window_sf || (int'(step) <= 2 + 2 * way));
        end
      end
    end

    // Flush: swept blocks are empty, and freed blocks belong to nobody
    for (int unsigned array = 0; array < NumArrays; array++) begin
      for (int unsigned chunk_index = 0; chunk_index < Chunks; chunk_index++) begin
        for (int unsigned column_index = 0; column_index < Columns; column_index++) begin
          logic here;
          logic done;
          logic current;
          logic swept;
          logic freed;
          here = ((array == 1) == scan_sf);
          done = (chunk_index < int'(scan_chunk)) ||
                 ((chunk_index == int'(scan_chunk)) && (state != SeqScanLoad) &&
                  !scan_columns[column_index]);
          current = (chunk_index == int'(scan_chunk)) && (column_index == int'(scan_column)) &&
                    ((state == SeqSweepWait) || (state == SeqSweep) || (state == SeqFree));
          swept = (state == SeqFlushClear) || ((state == SeqFlushDrain) && (array == 1)) ||
                  (scanning && (scan_free || ((flush == FlushLlcSweep) && (array == 1)) ||
                                (here && done && !current)));
          freed = (state == SeqFlushClear) ||
                  (scanning && (((flush == FlushLlcFree) && (array == 1)) ||
                                (scan_free && here && done && !current)));
          if (swept && cmd_owns[array][chunk_index][column_index]) begin
            place_ok &= block_empty[array][chunk_index][column_index];
          end
          if (freed) begin
            place_ok &= !cmd_owns[array][chunk_index][column_index];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Start state
  // ---------------------------------------------------------------------------

  // Start at frame count 3 from any state that meets every invariant
  always_comb
    if (init_q) assume ((frame == FrameStart) && tables_ok && u_check_own.owners_in_range &&
                        map_bound_ok && map_resident_ok && lines_ok && pipe_ok && engine_ok &&
                        place_ok);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  rl_check_own #(
      .Cfg(Cfg)
  ) u_check_own (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .llc_owner_i    (u_xlate.g_array[0].owner_q),
      .sf_owner_i     (u_xlate.g_array[1].owner_q),
      .cmd_taken_i    (cmd_valid_i && cmd_ready),
      .cmd_i          (cmd_i),
      .cmd_done_i     (cmd_done),
      .cmd_status_i   (cmd_status),
      .lookup_valid_i (u_xlate.p2_valid_q && u_xlate.p2_slot_hit_q),
      .lookup_mapped_i(u_xlate.p2_map_valid),
      .lookup_columns_i({u_xlate.p2_columns[1], u_xlate.p2_columns[0]}),
      .lookup_closing_i(u_xlate.p2_closing),
      .rules_kept_i   (1'b1)
  );

  // Map entries of resident domains point to owned chunks
  logic map_owned;
  always_comb begin
    map_owned = 1'b1;
    for (int unsigned array = 0; array < NumArrays; array++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
          if (cam[slot].valid && !closing[cam[slot].domain[DomainWidth-1:0]] &&
              map[array][slot][chunk].valid) begin
            map_owned &= owns(owner[array][map[array][slot][chunk].pchunk[ChunkWidth-1:0]],
                              line_domain_t'(cam[slot].domain));
          end
        end
      end
    end
  end

  assert property (@(posedge clk_i) init_q || map_owned);
  assert property (@(posedge clk_i) init_q || lines_ok);
  assert property (@(posedge clk_i) init_q || map_bound_ok);
  assert property (@(posedge clk_i) init_q || map_resident_ok);
  assert property (@(posedge clk_i) init_q || tables_ok);

  // Check the engine invariants again at every count 3, which comes every five cycles
  assert property (@(posedge clk_i) (frame <= 3'd3) || (frame == FrameSlot));
  assert property (@(posedge clk_i) init_q || (frame != FrameStart) || pipe_ok);
  assert property (@(posedge clk_i) init_q || (frame != FrameStart) || engine_ok);
  assert property (@(posedge clk_i) init_q || (frame != FrameStart) || place_ok);

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------

  // Note a line moved and a block freed inside the bound
  logic [NumArrays-1:0] moved_q;
  logic freed_q;
  always_ff @(posedge clk_i) begin
    if (mig_move_write && p1_mig_q.entry.valid) begin
      moved_q[0] <= 1'b1;
    end
    if (mig_row_write && (wrow_ways != '0)) begin
      moved_q[1] <= 1'b1;
    end
    if (p1_mig_q.valid && (p1_mig_q.kind == MigCommit) && p1_mig_q.owner_a.free) begin
      freed_q <= 1'b1;
    end
  end

  always_comb if (init_q) assume ((moved_q == '0) && !freed_q);

  logic       done;
  mig_cmd_t   done_cmd;
  assign done     = !init_q && u_check_own.done_q;
  assign done_cmd = u_check_own.cmd_q;

  cover property (@(posedge clk_i) done && (done_cmd.kind == CmdMigrate) && !done_cmd.sf &&
                  moved_q[0]);
  cover property (@(posedge clk_i) done && (done_cmd.kind == CmdMigrate) && done_cmd.sf &&
                  moved_q[1]);
  cover property (@(posedge clk_i) done && (done_cmd.kind == CmdMigrateRelease) && freed_q);
  cover property (@(posedge clk_i) done && (done_cmd.kind == CmdFlushDomain) && freed_q);

endmodule
