// Domain translation

module rl_xlate
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Shared field types are sized for the large build, and the migration operation also carries
    // fields for the arrays' own stages
    /* verilator lint_off UNUSEDSIGNAL */

    // Home pass
    input  logic       p1_valid_i,
    input  domain_id_t p1_domain_i,
    input  chunk_idx_t p1_llc_lchunk_i,
    input  chunk_idx_t p1_sf_lchunk_i,
    output chunk_idx_t p2_llc_pchunk_o,
    output chunk_idx_t p2_sf_pchunk_o,
    output xlate_res_t p3_res_o,

    // Migration slot
    input  mig_op_t  p1_mig_op_i,
    output tbl_rsp_t tbl_rsp_o,

    // Occupancy
    input occ_set_t llc_occ_set_i,
    input occ_set_t sf_occ_set_i,

    // Rule checks of the migration engine
    input  logic                            owner_query_sf_i,
    input  chunk_idx_t                      owner_query_chunk_i,
    output owner_entry_t [  MaxColumns-1:0] owner_query_row_o,
    output cam_entry_t   [Cfg.NumSlots-1:0] cam_entries_o,
    output logic                            llc_blocks_closed_o,
    output logic                            sf_blocks_closed_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NumArrays = 2;
  localparam int unsigned ArrayLlc = 0;
  localparam int unsigned ArraySf = 1;
  localparam int unsigned SlotWidth = slot_width(Cfg);
  localparam int unsigned DomainWidth = domain_width(Cfg);
  localparam int unsigned CamWidth = $bits(cam_entry_t);
  localparam int unsigned MapEntryWidth = $bits(map_entry_t);
  localparam int unsigned OwnerWidth = $bits(owner_entry_t);
  localparam int unsigned LlcMapDepth = Cfg.NumSlots * llc_chunks(Cfg);
  localparam int unsigned SfMapDepth = Cfg.NumSlots * sf_chunks(Cfg);
  localparam int unsigned SweepDepth = (LlcMapDepth > SfMapDepth) ? LlcMapDepth : SfMapDepth;
  localparam int unsigned SweepWidth = $clog2(SweepDepth);

  localparam owner_entry_t FreeOwner = '{free: 1'b1, domain: '0};

  // Map write data carries the restored domain above the entry
  localparam int unsigned RestoreDomainLsb = MapEntryWidth;

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------

  logic                  init_done_q;
  logic [SweepWidth-1:0] sweep_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q   <= 1'b0;
      sweep_index_q <= '0;
    end else if (!init_done_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == SweepWidth'(SweepDepth - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ---------------------------------------------------------------------------
  // Migration slot decode
  // ---------------------------------------------------------------------------

  logic     mig_close;
  logic     mig_open;
  logic     mig_commit;
  logic     mig_owner_write;
  logic     mig_domain_close;
  logic     mig_domain_clear;
  logic     tbl_valid;
  tbl_req_t tbl;

  assign tbl = p1_mig_op_i.tbl;
  assign mig_close = p1_mig_op_i.valid && (p1_mig_op_i.kind == MigClose);
  assign mig_open = p1_mig_op_i.valid && (p1_mig_op_i.kind == MigOpen);
  assign mig_commit = p1_mig_op_i.valid && (p1_mig_op_i.kind == MigCommit);
  assign mig_owner_write = p1_mig_op_i.valid && (p1_mig_op_i.kind == MigOwnerWrite);
  assign mig_domain_close = p1_mig_op_i.valid && (p1_mig_op_i.kind == MigDomainClose);
  assign mig_domain_clear = p1_mig_op_i.valid && (p1_mig_op_i.kind == MigDomainClear);
  assign tbl_valid = tbl.valid;

  // ---------------------------------------------------------------------------
  // Domain CAM
  // ---------------------------------------------------------------------------

  cam_entry_t [Cfg.NumSlots-1:0] cam_q;
  logic       [Cfg.NumSlots-1:0] cam_match;
  logic                          p1_slot_hit;
  slot_id_t                      p1_slot;

  // Match the domain at P1
  always_comb begin
    p1_slot = '0;
    for (int slot = Cfg.NumSlots - 1; slot >= 0; slot--) begin
      cam_match[slot] = cam_q[slot].valid && (cam_q[slot].domain == p1_domain_i);
      if (cam_match[slot]) begin
        p1_slot = slot_id_t'(slot);
      end
    end
  end

  assign p1_slot_hit = |cam_match;

  // Check a CAM write from the register port
  cam_entry_t tbl_cam_entry;
  logic       tbl_slot_ok;
  logic       tbl_cam_clash;
  logic       tbl_cam_error;
  logic       tbl_cam_write;
  logic       tbl_slot_resident;

  assign tbl_cam_entry = cam_entry_t'(tbl.wdata[CamWidth-1:0]);
  assign tbl_slot_ok = 32'(tbl.slot) < Cfg.NumSlots;
  assign tbl_slot_resident = tbl_slot_ok && cam_q[tbl.slot[SlotWidth-1:0]].valid;

  always_comb begin
    tbl_cam_clash = 1'b0;
    for (int slot = 0; slot < Cfg.NumSlots; slot++) begin
      if (cam_q[slot].valid && (cam_q[slot].domain == tbl_cam_entry.domain) &&
          (32'(tbl.slot) != slot)) begin
        tbl_cam_clash = 1'b1;
      end
    end
  end

  assign tbl_cam_error = !tbl_slot_ok || (tbl_cam_entry.valid &&
      ((32'(tbl_cam_entry.domain) >= Cfg.NumDomains) || tbl_cam_clash));
  assign tbl_cam_write = tbl_valid && tbl.write && (tbl.sel == TblCam) && !tbl_cam_error;

  // Clear the domain's entries, then take the register write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cam_q <= '0;
    end else begin
      if (mig_domain_clear) begin
        for (int slot = 0; slot < Cfg.NumSlots; slot++) begin
          if (cam_q[slot].domain == p1_mig_op_i.domain) begin
            cam_q[slot].valid <= 1'b0;
          end
        end
      end
      if (tbl_cam_write) begin
        cam_q[tbl.slot[SlotWidth-1:0]] <= tbl_cam_entry;
      end
    end
  end

  assign cam_entries_o = cam_q;

  // ---------------------------------------------------------------------------
  // Closing domains
  // ---------------------------------------------------------------------------

  logic [Cfg.NumDomains-1:0] closing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closing_q <= '0;
    end else if (mig_domain_close || mig_domain_clear) begin
      closing_q[p1_mig_op_i.domain[DomainWidth-1:0]] <= mig_domain_close;
    end
  end

  // ---------------------------------------------------------------------------
  // Maps, owners, closed and occupied blocks of each array
  // ---------------------------------------------------------------------------

  chunk_idx_t   [NumArrays-1:0]                 p2_pchunk;
  logic         [NumArrays-1:0]                 p2_map_valid;
  group_t       [NumArrays-1:0]                 p2_group;
  column_mask_t [NumArrays-1:0]                 p2_columns;
  column_mask_t [NumArrays-1:0]                 p2_closed;
  map_entry_t   [NumArrays-1:0]                 p2_map_raw;
  logic         [NumArrays-1:0]                 any_closed;
  owner_entry_t [NumArrays-1:0][MaxColumns-1:0] query_row;

  // Register-port answers of each array at P1
  logic         [NumArrays-1:0]                 tbl_hit;
  logic         [NumArrays-1:0]                 tbl_error;
  logic         [NumArrays-1:0]                 tbl_map_read;
  logic         [NumArrays-1:0][OwnerWidth-1:0] tbl_owner_rdata;
  logic         [NumArrays-1:0]                 owner_write_error;

  logic                                         p2_valid_q;
  domain_id_t                                   p2_domain_q;
  logic                                         p2_slot_hit_q;

  for (genvar array = 0; array < NumArrays; array++) begin : g_array
    localparam bit IsSf = (array == ArraySf);
    localparam int unsigned Chunks = IsSf ? sf_chunks(Cfg) : llc_chunks(Cfg);
    localparam int unsigned ChunkWidth = IsSf ? sf_chunk_width(Cfg) : llc_chunk_width(Cfg);
    localparam int unsigned Columns = IsSf ? sf_columns(Cfg) : llc_columns(Cfg);
    localparam int unsigned ColumnWidth = (Columns > 1) ? $clog2(Columns) : 1;
    localparam int unsigned MapDepth = Cfg.NumSlots * Chunks;
    localparam int unsigned MapAddrWidth = $clog2(MapDepth);
    localparam int unsigned MapWidth = 1 + $bits(group_t) + ChunkWidth;
    localparam tbl_sel_e MapSel = IsSf ? TblSfMap : TblLlcMap;
    localparam tbl_sel_e OwnerSel = IsSf ? TblSfOwner : TblLlcOwner;

    typedef struct packed {
      logic                  valid;
      group_t                group;
      logic [ChunkWidth-1:0] pchunk;
    } map_store_t;

    owner_entry_t [    Columns-1:0] owner_q        [Chunks];
    logic         [    Columns-1:0] closed_q       [Chunks];
    logic         [    Columns-1:0] occupied_q     [Chunks];

    occ_set_t                       occ_set;
    logic                           block_a_here;
    logic                           block_b_here;
    logic         [ ChunkWidth-1:0] chunk_a;
    logic         [ ChunkWidth-1:0] chunk_b;
    logic         [ColumnWidth-1:0] column_a;
    logic         [ColumnWidth-1:0] column_b;
    logic                           occupied_a;
    logic                           occupied_set_a;
    logic                           owner_write_ok;

    assign occ_set = IsSf ? sf_occ_set_i : llc_occ_set_i;

    // Locate the slot's blocks in this array
    assign block_a_here = (p1_mig_op_i.block_a.sf == IsSf);
    assign block_b_here = (p1_mig_op_i.block_b.sf == IsSf) && p1_mig_op_i.block_b_valid;
    assign chunk_a = p1_mig_op_i.block_a.pchunk[ChunkWidth-1:0];
    assign chunk_b = p1_mig_op_i.block_b.pchunk[ChunkWidth-1:0];
    assign column_a = p1_mig_op_i.block_a.column[ColumnWidth-1:0];
    assign column_b = p1_mig_op_i.block_b.column[ColumnWidth-1:0];

    // Count an allocation at P5 in this same cycle as occupancy
    assign occupied_set_a = occ_set.valid &&
        (occ_set.block.pchunk[ChunkWidth-1:0] == chunk_a) &&
        (occ_set.block.column[ColumnWidth-1:0] == column_a);
    assign occupied_a = occupied_q[chunk_a][column_a] || occupied_set_a;
    assign owner_write_ok = mig_owner_write && block_a_here && !occupied_a;
    assign owner_write_error[array] = mig_owner_write && block_a_here && occupied_a;

    // Owners
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int chunk = 0; chunk < Chunks; chunk++) begin
          owner_q[chunk] <= {Columns{FreeOwner}};
        end
      end else begin
        if (mig_commit && block_a_here) begin
          owner_q[chunk_a][column_a] <= p1_mig_op_i.owner_a;
        end
        if (mig_commit && block_b_here) begin
          owner_q[chunk_b][column_b] <= p1_mig_op_i.owner_b;
        end
        if (owner_write_ok) begin
          owner_q[chunk_a][column_a] <= p1_mig_op_i.owner_a;
        end
      end
    end

    // Closed blocks
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int chunk = 0; chunk < Chunks; chunk++) begin
          closed_q[chunk] <= '0;
        end
      end else begin
        if ((mig_close || mig_open || mig_commit || mig_owner_write) && block_a_here) begin
          closed_q[chunk_a][column_a] <= mig_close;
        end
        if ((mig_close || mig_open || mig_commit) && block_b_here) begin
          closed_q[chunk_b][column_b] <= mig_close;
        end
      end
    end

    // Occupancy, where a set wins over a commit clear of the same block
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int chunk = 0; chunk < Chunks; chunk++) begin
          occupied_q[chunk] <= '0;
        end
      end else begin
        if (mig_commit && block_a_here && p1_mig_op_i.clear_occ_a) begin
          occupied_q[chunk_a][column_a] <= 1'b0;
        end
        if (mig_commit && block_b_here && p1_mig_op_i.clear_occ_b) begin
          occupied_q[chunk_b][column_b] <= 1'b0;
        end
        if (occ_set.valid) begin
          occupied_q[occ_set.block.pchunk[ChunkWidth-1:0]]
              [occ_set.block.column[ColumnWidth-1:0]] <= 1'b1;
        end
      end
    end

    // Any block closed
    always_comb begin
      any_closed[array] = 1'b0;
      for (int chunk = 0; chunk < Chunks; chunk++) begin
        any_closed[array] |= |closed_q[chunk];
      end
    end

    // Owner row for the migration engine
    always_comb begin
      query_row[array] = {MaxColumns{FreeOwner}};
      for (int column = 0; column < Columns; column++) begin
        query_row[array][column] = owner_q[owner_query_chunk_i[ChunkWidth-1:0]][column];
      end
    end

    // Check a map write from the register port
    map_entry_t                 tbl_map_entry;
    domain_id_t                 restore_domain;
    logic                       tbl_index_ok;
    logic                       tbl_pchunk_ok;
    logic                       restore_owns;
    logic                       tbl_column_ok;
    logic                       tbl_map_error;
    logic                       tbl_map_write;
    owner_entry_t [Columns-1:0] restore_row;

    assign tbl_map_entry = map_entry_t'(tbl.wdata[MapEntryWidth-1:0]);
    assign restore_domain = tbl.wdata[RestoreDomainLsb+:MaxDomainWidth];
    assign tbl_index_ok = 32'(tbl.index) < Chunks;
    assign tbl_pchunk_ok = 32'(tbl_map_entry.pchunk) < Chunks;
    assign tbl_column_ok = 32'(tbl.column) < Columns;
    assign restore_row = owner_q[tbl_map_entry.pchunk[ChunkWidth-1:0]];

    always_comb begin
      restore_owns = 1'b0;
      for (int column = 0; column < Columns; column++) begin
        if (!restore_row[column].free && (restore_row[column].domain == restore_domain)) begin
          restore_owns = 1'b1;
        end
      end
    end

    always_comb begin
      tbl_hit[array] = tbl_valid && ((tbl.sel == MapSel) || (tbl.sel == OwnerSel));
      tbl_map_read[array] = 1'b0;
      tbl_owner_rdata[array] = '0;
      tbl_map_error = !tbl_slot_ok || !tbl_index_ok;
      if (tbl.write && !tbl_map_error) begin
        tbl_map_error = tbl_slot_resident || !tbl_pchunk_ok ||
            (tbl_map_entry.valid && !restore_owns);
      end
      if (tbl.sel == MapSel) begin
        tbl_error[array] = tbl_map_error;
        tbl_map_read[array] = tbl_hit[array] && !tbl.write && !tbl_map_error;
      end else begin
        // Owner writes take the two-phase path through MigOwnerWrite
        tbl_error[array] = tbl.write || !tbl_index_ok || !tbl_column_ok;
        if (!tbl_error[array]) begin
          tbl_owner_rdata[array] = owner_q[tbl.index[ChunkWidth-1:0]][tbl.column[ColumnWidth-1:0]];
        end
      end
    end

    assign tbl_map_write = tbl_valid && tbl.write && (tbl.sel == MapSel) && !tbl_map_error;

    // Map RAM port: sweep, commit, register port, lookup
    logic                          map_req;
    logic                          map_we;
    logic       [MapAddrWidth-1:0] map_addr;
    map_store_t                    map_wdata;
    map_store_t                    map_rdata;
    logic       [  ChunkWidth-1:0] lookup_lchunk;

    assign lookup_lchunk = IsSf ? p1_sf_lchunk_i[ChunkWidth-1:0] : p1_llc_lchunk_i[ChunkWidth-1:0];

    always_comb begin
      map_req   = 1'b0;
      map_we    = 1'b0;
      map_addr  = {p1_slot[SlotWidth-1:0], lookup_lchunk};
      map_wdata = '0;
      if (!init_done_q) begin
        map_req  = (32'(sweep_index_q) < MapDepth);
        map_we   = 1'b1;
        map_addr = sweep_index_q[MapAddrWidth-1:0];
      end else if (mig_commit && p1_mig_op_i.map_write && block_a_here) begin
        map_req = 1'b1;
        map_we = 1'b1;
        map_addr = {p1_mig_op_i.map_slot[SlotWidth-1:0], p1_mig_op_i.map_lchunk[ChunkWidth-1:0]};
        map_wdata = '{
            valid: p1_mig_op_i.map_entry.valid,
            group: p1_mig_op_i.map_entry.group,
            pchunk: p1_mig_op_i.map_entry.pchunk[ChunkWidth-1:0]
        };
      end else if (tbl_valid && (tbl.sel == MapSel)) begin
        map_req = tbl_map_write || tbl_map_read[array];
        map_we = tbl.write;
        map_addr = {tbl.slot[SlotWidth-1:0], tbl.index[ChunkWidth-1:0]};
        map_wdata = '{
            valid: tbl_map_entry.valid,
            group: tbl_map_entry.group,
            pchunk: tbl_map_entry.pchunk[ChunkWidth-1:0]
        };
      end else begin
        map_req = p1_valid_i && p1_slot_hit;
      end
    end

    rl_ram_sp #(
        .Depth(MapDepth),
        .Width(MapWidth)
    ) u_map_ram (
        .clk_i  (clk_i),
        .req_i  (map_req),
        .we_i   (map_we),
        .addr_i (map_addr),
        .wdata_i(map_wdata),
        .rdata_o(map_rdata)
    );

    // Read the owner row of the physical chunk at P2
    owner_entry_t [Columns-1:0] lookup_row;
    logic         [Columns-1:0] lookup_closed;

    assign p2_pchunk[array] = chunk_idx_t'(map_rdata.pchunk);
    assign p2_map_valid[array] = p2_valid_q && p2_slot_hit_q && map_rdata.valid;
    assign p2_group[array] = map_rdata.group;
    assign p2_map_raw[array] = '{
            valid: map_rdata.valid,
            group: map_rdata.group,
            pchunk: chunk_idx_t'(map_rdata.pchunk)
        };
    assign lookup_row = owner_q[map_rdata.pchunk];
    assign lookup_closed = closed_q[map_rdata.pchunk];

    always_comb begin
      p2_columns[array] = '0;
      p2_closed[array]  = '0;
      for (int column = 0; column < Columns; column++) begin
        p2_columns[array][column] = p2_map_valid[array] && !lookup_row[column].free &&
            (lookup_row[column].domain == p2_domain_q);
        p2_closed[array][column] = p2_columns[array][column] && lookup_closed[column];
      end
    end

`ifndef SYNTHESIS
    // Slots and chunks fill the map address exactly
    initial begin
      assert (MapDepth == (1 << MapAddrWidth))
      else $fatal(1, "rl_xlate: slot count and chunk count must be powers of two");
    end
`endif
  end

  assign p2_llc_pchunk_o = p2_pchunk[ArrayLlc];
  assign p2_sf_pchunk_o = p2_pchunk[ArraySf];
  assign owner_query_row_o = query_row[owner_query_sf_i];
  assign llc_blocks_closed_o = any_closed[ArrayLlc];
  assign sf_blocks_closed_o = any_closed[ArraySf];

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  logic       p2_closing;
  xlate_res_t p3_res_q;

  // Carry the home pass to P2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q    <= 1'b0;
      p2_slot_hit_q <= 1'b0;
    end else begin
      p2_valid_q    <= p1_valid_i;
      p2_slot_hit_q <= p1_valid_i && p1_slot_hit;
    end
  end

  slot_id_t p2_slot_q;

  always_ff @(posedge clk_i) begin
    p2_domain_q <= p1_domain_i;
    p2_slot_q   <= p1_slot;
  end

  assign p2_closing = closing_q[p2_domain_q[DomainWidth-1:0]];

  // Register the translation at P3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_res_q <= '0;
    end else if (!p2_valid_q) begin
      p3_res_q <= '0;
    end else begin
      p3_res_q <= '{
          slot_hit: p2_slot_hit_q,
          slot: p2_slot_hit_q ? p2_slot_q : '0,
          llc_map_valid: p2_map_valid[ArrayLlc],
          sf_map_valid: p2_map_valid[ArraySf],
          group: p2_map_valid[ArrayLlc] ? p2_group[ArrayLlc] : '0,
          llc_pchunk: p2_map_valid[ArrayLlc] ? p2_pchunk[ArrayLlc] : '0,
          sf_pchunk: p2_map_valid[ArraySf] ? p2_pchunk[ArraySf] : '0,
          llc_columns: p2_columns[ArrayLlc],
          sf_columns: p2_columns[ArraySf],
          llc_closed: p2_closed[ArrayLlc],
          sf_closed: p2_closed[ArraySf],
          domain_closed: p2_closing
      };
    end
  end

  assign p3_res_o = p3_res_q;

  // ---------------------------------------------------------------------------
  // Register-port response
  // ---------------------------------------------------------------------------

  logic                     p2_rsp_valid_q;
  logic                     p2_rsp_error_q;
  logic     [         15:0] p2_rsp_rdata_q;
  logic     [NumArrays-1:0] p2_map_read_q;
  logic                     p1_rsp_valid;
  logic                     p1_rsp_error;
  logic     [         15:0] p1_rsp_rdata;
  tbl_rsp_t                 p3_rsp_q;
  logic     [         15:0] p2_rsp_rdata;

  // Gather the P1 answer
  always_comb begin
    p1_rsp_valid = mig_owner_write || tbl_valid;
    p1_rsp_error = |owner_write_error;
    p1_rsp_rdata = '0;
    if (tbl_valid && (tbl.sel == TblCam)) begin
      p1_rsp_error = tbl.write ? tbl_cam_error : !tbl_slot_ok;
      if (!tbl.write && tbl_slot_ok) begin
        p1_rsp_rdata = 16'(cam_q[tbl.slot[SlotWidth-1:0]]);
      end
    end
    for (int array = 0; array < NumArrays; array++) begin
      if (tbl_hit[array]) begin
        p1_rsp_error = tbl_error[array];
        p1_rsp_rdata = 16'(tbl_owner_rdata[array]);
      end
    end
    if (tbl_valid && (tbl.sel > TblSfOwner)) begin
      p1_rsp_error = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_rsp_valid_q <= 1'b0;
      p2_map_read_q  <= '0;
      p3_rsp_q       <= '0;
    end else begin
      p2_rsp_valid_q <= p1_rsp_valid;
      p2_map_read_q  <= tbl_map_read;
      p3_rsp_q       <= '{valid: p2_rsp_valid_q, error: p2_rsp_error_q, rdata: p2_rsp_rdata};
    end
  end

  always_ff @(posedge clk_i) begin
    p2_rsp_error_q <= p1_rsp_error;
    p2_rsp_rdata_q <= p1_rsp_rdata;
  end

  // Take map reads from the RAM at P2
  always_comb begin
    p2_rsp_rdata = p2_rsp_rdata_q;
    for (int array = 0; array < NumArrays; array++) begin
      if (p2_map_read_q[array]) begin
        p2_rsp_rdata = 16'(p2_map_raw[array]);
      end
    end
    if (!p2_rsp_valid_q) begin
      p2_rsp_rdata = '0;
    end
  end

  assign tbl_rsp_o = p3_rsp_q;

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // One operation at P1
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(p1_valid_i && p1_mig_op_i.valid))
  else $error("rl_xlate: home pass and migration slot both at P1");

  // Nothing at P1 before the sweep ends
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done_q |-> !p1_valid_i && !p1_mig_op_i.valid)
  else $error("rl_xlate: P1 work during the initialization sweep");

  // The map RAM has one port for a commit and a register access
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mig_commit && p1_mig_op_i.map_write && tbl_valid |->
      tbl.sel != (p1_mig_op_i.block_a.sf ? TblSfMap : TblLlcMap))
  else $error("rl_xlate: map access in the slot of a commit that writes the map");

  // An owner write answers alone
  assert property (@(posedge clk_i) disable iff (!rst_ni) mig_owner_write |-> !tbl.valid)
  else $error("rl_xlate: register access in the slot of an owner write");

  // A domain sits in at most one slot
  for (genvar slot = 0; slot < Cfg.NumSlots; slot++) begin : g_cam_unique
    for (genvar other = slot + 1; other < Cfg.NumSlots; other++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(cam_q[slot].valid && cam_q[other].valid && cam_q[slot].domain == cam_q[other].domain))
      else $error("rl_xlate: domain in slots %0d and %0d", slot, other);
    end
  end

  // Stay ready once initialized
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_q |=> init_done_q)
  else $error("rl_xlate: init_done dropped");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
