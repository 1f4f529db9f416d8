// Ownership proof harness

module rl_fv_own
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgProof,
    // Keep a tag model of both arrays, or take rows and occupancy sets as free inputs
    parameter bit WithLines = 1'b1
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
    input logic     row_valid_i,
    input logic     line_valid_i,
    input occ_set_t occ_free_i[2],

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
  localparam int unsigned Slots = Cfg.NumSlots;
  localparam int unsigned OffsetWidth = offset_width(Cfg);
  localparam int unsigned ChunkWidth = llc_chunk_width(Cfg);
  localparam int unsigned DomainWidth = domain_width(Cfg);
  localparam int unsigned ColumnWayWidth = $clog2(Cfg.ColumnWays);
  localparam int unsigned MapIndexWidth = $clog2(Slots * Chunks);

  typedef logic [DomainWidth-1:0] line_domain_t;

  // Stored line of the tag model: the domain rides in the low tag bits, which the engine copies
  // with the entry
  typedef struct packed {
    logic                  valid;
    logic [ChunkWidth-1:0] lchunk;
    line_domain_t          domain;
  } line_t;

  // Reset the engine in the first cycle only, and never the tables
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
      .ShortFrame(1'b1)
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
      .mig_row_valid_i    (WithLines ? row_valid_q : row_valid_i),
      .mig_row_i          (WithLines ? row_q : row_flags_i),
      .mig_line_valid_i   (WithLines ? line_valid_q : line_valid_i),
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_mig_q   <= '0;
      p1_valid_q <= 1'b0;
    end else begin
      p1_mig_q   <= ((frame == 3'(MigrationSlot)) && init_done) ? mig_op : '0;
      p1_valid_q <= home_valid_i && init_done && (frame != 3'(MigrationSlot));
    end
  end

  always_ff @(posedge clk_i) begin
    p1_domain_q     <= home_domain_i;
    p1_llc_lchunk_q <= home_llc_lchunk_i;
    p1_sf_lchunk_q  <= home_sf_lchunk_i;
  end

  // Owner writes name a domain of the build, because neither the register file nor the tables
  // refuse one outside it
  owner_entry_t tbl_owner;
  assign tbl_owner = owner_entry_t'(tbl_req_i.wdata[$bits(owner_entry_t)-1:0]);
  always_comb
    assume (!(tbl_req_i.valid && tbl_req_i.write &&
              ((tbl_req_i.sel == TblLlcOwner) || (tbl_req_i.sel == TblSfOwner))) ||
            tbl_owner.free || (int'(tbl_owner.domain) < Cfg.NumDomains));

  chunk_idx_t p2_llc_pchunk;
  chunk_idx_t p2_sf_pchunk;
  xlate_res_t p3_res;
  logic       llc_blocks_closed;
  logic       sf_blocks_closed;

  // The tables start from any state that meets the invariants, so they take no reset
  rl_xlate #(
      .Cfg(Cfg)
  ) u_xlate (
      .clk_i              (clk_i),
      .rst_ni             (1'b1),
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
      .llc_occ_set_i      (WithLines ? occ_set[0] : occ_free_i[0]),
      .sf_occ_set_i       (WithLines ? occ_set[1] : occ_free_i[1]),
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

  owner_entry_t [Columns-1:0] owner    [NumArrays][Chunks];
  logic         [Columns-1:0] closed   [NumArrays][Chunks];
  logic         [Columns-1:0] occupied [NumArrays][Chunks];
  map_entry_t                 map      [NumArrays][Slots][Chunks];
  cam_entry_t   [  Slots-1:0] cam;
  logic    [Cfg.NumDomains-1:0] closing;

  // Map RAM words hold the valid bit, the group and the physical chunk bits of the array
  function automatic map_entry_t stored_map(logic [$bits(group_t)+ChunkWidth:0] word);
    return '{valid: word[$bits(group_t)+ChunkWidth], group: word[ChunkWidth+:$bits(group_t)],
             pchunk: chunk_idx_t'(word[ChunkWidth-1:0])};
  endfunction

  assign cam     = u_xlate.cam_q;
  assign closing = u_xlate.closing_q;

  for (genvar chunk = 0; chunk < Chunks; chunk++) begin : g_tables
    assign owner[0][chunk]    = u_xlate.g_array[0].owner_q[chunk];
    assign owner[1][chunk]    = u_xlate.g_array[1].owner_q[chunk];
    assign closed[0][chunk]   = u_xlate.g_array[0].closed_q[chunk];
    assign closed[1][chunk]   = u_xlate.g_array[1].closed_q[chunk];
    assign occupied[0][chunk] = u_xlate.g_array[0].occupied_q[chunk];
    assign occupied[1][chunk] = u_xlate.g_array[1].occupied_q[chunk];
    for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
      localparam int unsigned Index = slot * Chunks + chunk;
      assign map[0][slot][chunk] = stored_map(u_xlate.g_array[0].u_map_ram.g_behavioral.memory[Index]);
      assign map[1][slot][chunk] = stored_map(u_xlate.g_array[1].u_map_ram.g_behavioral.memory[Index]);
    end
  end

  // Whether a domain owns a column of a chunk, now or after this cycle's owner changes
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
              (int'(p1_mig_q.block_a.pchunk) == chunk) &&
              (int'(p1_mig_q.block_a.column) == column)) begin
            owner_next[array][chunk][column] = p1_mig_q.owner_a;
          end
          if (commit && p1_mig_q.block_b_valid && (p1_mig_q.block_b.sf == array[0]) &&
              (int'(p1_mig_q.block_b.pchunk) == chunk) &&
              (int'(p1_mig_q.block_b.column) == column)) begin
            owner_next[array][chunk][column] = p1_mig_q.owner_b;
          end
          if (owner_write_ok[array] && (int'(p1_mig_q.block_a.pchunk) == chunk) &&
              (int'(p1_mig_q.block_a.column) == column)) begin
            owner_next[array][chunk][column] = p1_mig_q.owner_a;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Map entries and the domain each was written for
  // ---------------------------------------------------------------------------

  // Note which domain each map entry was restored or committed for. A slot that leaves residency
  // unbinds its entries, so that its old map needs no care until it is restored again.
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
          if (map_restore[array] && (int'(p1_tbl.slot) == slot) && (int'(p1_tbl.index) == chunk)) begin
            bound_q[array][slot][chunk] <= 1'b1;
            bind_q[array][slot][chunk]  <= restore_domain;
          end
          if (map_commit && (p1_mig_q.block_a.sf == array[0]) &&
              (int'(p1_mig_q.map_slot) == slot) && (int'(p1_mig_q.map_lchunk) == chunk)) begin
            bound_q[array][slot][chunk] <= 1'b1;
            bind_q[array][slot][chunk]  <= line_domain_t'(p1_mig_q.domain);
          end
          if ((tbl_cam_write && (int'(p1_tbl.slot) == slot) && cam[slot].valid &&
               (tbl_cam_entry != cam[slot])) ||
              (domain_clear && (cam[slot].domain == p1_mig_q.domain))) begin
            bound_q[array][slot][chunk] <= 1'b0;
          end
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
            rule_last_column &= owns(
                owner_next[array][map[array][slot][chunk].pchunk[ChunkWidth-1:0]],
                bind_q[array][slot][chunk]);
          end
        end
      end
    end
  end

  always_comb assume (rule_cam);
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_alloc_q[0] <= 1'b0;
      p5_alloc_q[1] <= 1'b0;
    end else begin
      for (int unsigned array = 0; array < NumArrays; array++) begin
        p5_alloc_q[array] <= p4_may_allocate && alloc_i[array] &&
                             p4_columns[array][alloc_column_i[array]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    p5_set_q[0]  <= set_idx_t'({p4_res_q.llc_pchunk[ChunkWidth-1:0], alloc_offset_i[0]});
    p5_set_q[1]  <= set_idx_t'({p4_res_q.sf_pchunk[ChunkWidth-1:0], alloc_offset_i[1]});
    for (int unsigned array = 0; array < NumArrays; array++) begin
      p5_way_q[array]  <= way_idx_t'({alloc_column_i[array][0], alloc_way_i[array]});
      p5_line_q[array] <= '{valid: 1'b1, lchunk: p4_lchunk_q[array][ChunkWidth-1:0],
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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q  <= 1'b0;
      line_valid_q <= 1'b0;
    end else begin
      row_valid_q  <= mig_row_read;
      line_valid_q <= mig_move_read;
    end
  end

  always_ff @(posedge clk_i) begin
    row_q <= '0;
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

  // Set occupancy where a line is placed. Allocations reach P5 in the first three cycles of the
  // frame and slot operations reach P1 in the fourth, so the two never meet.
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
          if (WithLines && lines_q[array][set][way].valid) begin
            lines_ok &= !owner[array][set>>OffsetWidth][way>>ColumnWayWidth].free &&
                        (owner[array][set>>OffsetWidth][way>>ColumnWayWidth].domain ==
                         domain_id_t'(lines_q[array][set][way].domain)) &&
                        occupied[array][set>>OffsetWidth][way>>ColumnWayWidth];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Start state
  // ---------------------------------------------------------------------------

  // Start with the engine idle: the sweep done, no block closed, no domain closing and no table
  // response in flight. The CAM holds distinct domains of the build.
  logic start_ok;
  always_comb begin
    start_ok = init_done && (closing == '0) && !u_xlate.p2_rsp_valid_q && !u_xlate.p3_rsp_q.valid;
    for (int unsigned array = 0; array < NumArrays; array++) begin
      for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
        start_ok &= (closed[array][chunk] == '0);
      end
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      start_ok &= !cam[slot].valid || (int'(cam[slot].domain) < Cfg.NumDomains);
      for (int unsigned other = slot + 1; other < Slots; other++) begin
        start_ok &= !(cam[slot].valid && cam[other].valid && (cam[slot].domain == cam[other].domain));
      end
    end
  end

  always_comb
    if (init_q) assume (start_ok && map_bound_ok && map_resident_ok && lines_ok &&
                        u_check_own.owners_in_range);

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
  assert property (@(posedge clk_i) init_q || (map_bound_ok && map_resident_ok));

  // Reach a migration commit and the end of a flush. The cover job quiets the other inputs, so
  // that the search follows one command.
`ifdef OWN_COVER
  // Start with domain 0 resident in slot 0, owning both columns of chunk 0 in each array with its
  // logical chunk 0 mapped there and one line in each array, and domain 1 resident in slot 1 with
  // no block. Send a MIGRATE of domain 0 inside chunk 0 or a FLUSH_DOMAIN of domain 1.
  always_comb begin
    assume (!tbl_req_i.valid && !home_valid_i && !evict_valid_i);
    assume (reserve_free_i && wr_ready_i && (tracker_active_i == '0));
    assume (((cmd_i.kind == CmdFlushDomain) && (cmd_i.domain == domain_id_t'(1))) ||
            ((cmd_i.kind == CmdMigrate) && !cmd_i.sf && (cmd_i.domain == '0) &&
             (cmd_i.lchunk == '0) && (cmd_i.src_chunk == '0) && (cmd_i.dst_chunk == '0) &&
             (cmd_i.src_column == '0) && (cmd_i.dst_column == column_idx_t'(1))));
    if (init_q) begin
      assume (cam[0] == cam_entry_t'('{valid: 1'b1, domain: '0}));
      assume (cam[1] == cam_entry_t'('{valid: 1'b1, domain: domain_id_t'(1)}));
      for (int unsigned array = 0; array < NumArrays; array++) begin
        for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
          assume (owner[array][chunk] == {Columns{owner_entry_t'(
                  '{free: (chunk != 0), domain: '0})}});
          assume (map[array][0][chunk].valid == (chunk == 0));
          assume (map[array][0][chunk].pchunk == '0);
          assume (!map[array][1][chunk].valid);
        end
        // One line of domain 0 in the source block, every other way empty
        for (int unsigned set = 0; set < Sets; set++) begin
          for (int unsigned way = 0; way < Ways; way++) begin
            assume (lines_q[array][set][way].valid == ((set == 0) && (way == 0)));
          end
        end
      end
    end
  end
`endif

  cover property (@(posedge clk_i) !init_q && u_check_own.done_q &&
                  (u_check_own.cmd_q.kind != CmdFlushDomain));
  cover property (@(posedge clk_i) !init_q && u_check_own.done_q &&
                  (u_check_own.cmd_q.kind == CmdFlushDomain));

endmodule
