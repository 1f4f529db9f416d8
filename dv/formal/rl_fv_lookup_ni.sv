// Lookup-path non-interference harness

module rl_fv_lookup_ni
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgProof,
    parameter bit CutData = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Table setup, the same in both copies
    input logic    setup_done_i,
    input mig_op_t setup_op_i,

    // Passes at P0
    input logic                a_valid_i,
    input pipe_op_t            a_op_i,
    input logic     [1:0]      b_valid_i,
    input pipe_op_t [1:0]      b_op_i,

    // Domain B's migration-slot operations after the setup
    input mig_op_t   [1:0] b_mig_op_i,
    input mig_line_t [1:0] b_mig_line_i,
    input mig_row_t  [1:0] b_mig_wrow_i,

    // Line-buffer data at P5
    input line_t       a_data_i,
    input line_t [1:0] b_data_i,

    // Answers of the cut data array, carried on the written line
    input logic [1:0][31:0] cut_i,

    // Shared buffers and trackers at P4
    input logic                                          a_binv_avail_i,
    input logic       [1:0]                              b_binv_avail_i,
    input logic       [1:0][$clog2(Cfg.WbEntries+1)-1:0] wbb_free_i,
    input logic       [    Cfg.NumTrackers-1:0]          a_tracker_active_i,
    input line_addr_t [    Cfg.NumTrackers-1:0]          a_tracker_addr_i,
    input logic       [1:0][   Cfg.NumTrackers-1:0]      b_tracker_active_i,
    input line_addr_t [1:0][   Cfg.NumTrackers-1:0]      b_tracker_addr_i,

    // Status for a testbench
    output logic       init_done_o,
    output logic       setup_o,
    output logic [1:0] a_hit_o,
    output logic [1:0] a_line_o
);

  localparam int unsigned Copies = 2;
  localparam int unsigned OffsetWidth = offset_width(Cfg);
  localparam int unsigned LlcChunks = llc_chunks(Cfg);
  localparam int unsigned SfChunks = sf_chunks(Cfg);
  localparam int unsigned LlcColumns = llc_columns(Cfg);
  localparam int unsigned SfColumns = sf_columns(Cfg);
  localparam int unsigned LlcChunkWidth = llc_chunk_width(Cfg);
  localparam int unsigned SfChunkWidth = sf_chunk_width(Cfg);
  localparam int unsigned SetWidth = llc_set_width(Cfg);
  localparam int unsigned SlotWidth = slot_width(Cfg);
  localparam int unsigned DomainWidth = domain_width(Cfg);
  localparam int unsigned WbCountWidth = $clog2(Cfg.WbEntries + 1);
  localparam domain_id_t DomainA = '0;

  // Narrow tags to two bits to keep the proof short
  localparam int unsigned AddrBits = SetWidth + 2;

`ifdef FORMAL
  // Hold reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb assume (rst_ni == !init_q);
`endif

  // Setup phase, then traffic
  logic [Copies-1:0] init_done;
  logic [Copies-1:0] op_ready;
  logic [Copies-1:0] room;
  logic              setup_q;
  logic              a_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= 1'b1;
    end else if (setup_q && (&init_done) && setup_done_i) begin
      setup_q <= 1'b0;
    end
  end

  // Give A's pass to both copies in one slot, or nothing. A pass that can place a line enters
  // only where both copies have booked room for it, as the home issues it only with room.
  assign a_take = !setup_q && a_valid_i && (&op_ready) && (!a_op_i.books_room || (&room));

  // Mark A's pass in each stage
  logic [8:1] a_stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_stage_q <= '0;
    end else begin
      a_stage_q <= {a_stage_q[7:1], a_take};
    end
  end

  // The filter compares its victim with the trackers at P3 and with those started since at P4
  logic a_tracker_seen;

  assign a_tracker_seen = a_stage_q[3] || a_stage_q[4];

  // Observations of each copy
  logic         [Copies-1:0] result_valid;
  pipe_result_t [Copies-1:0] result;
  logic         [Copies-1:0] binv_push_valid;
  binv_push_t   [Copies-1:0] binv_push;
  err_event_t   [Copies-1:0] err_tag;
  err_event_t   [Copies-1:0] err_sf;
  logic         [Copies-1:0] vwb_valid;
  mem_wr_req_t  [Copies-1:0] vwb;
  logic         [Copies-1:0] dout_valid;
  dout_line_t   [Copies-1:0] dout;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    logic        op_valid;
    pipe_op_t    op;
    mig_op_t     mig_op;
    logic        binv_avail;
    logic [WbCountWidth-1:0] wbb_free;
    logic [Cfg.NumTrackers-1:0] tracker_active;
    line_addr_t [Cfg.NumTrackers-1:0] tracker_addr;
    line_t       lbuf_data;
    mig_line_t   mig_line;

    // Form the pass, the slot operation and the answers of this copy
    assign op_valid = a_take || (!setup_q && !a_valid_i && b_valid_i[copy]
                                 && (!b_op_i[copy].books_room || room[copy]));
    assign op = a_take ? a_op_i : b_op_i[copy];
    assign mig_op = setup_q ? setup_op_i : b_mig_op_i[copy];
    assign binv_avail = a_stage_q[4] ? a_binv_avail_i : b_binv_avail_i[copy];
    assign wbb_free = wbb_free_i[copy];
    assign tracker_active = a_tracker_seen ? a_tracker_active_i : b_tracker_active_i[copy];
    assign tracker_addr = a_tracker_seen ? a_tracker_addr_i : b_tracker_addr_i[copy];
    assign lbuf_data = CutData ? line_t'(cut_i[copy]) : (a_stage_q[5] ? a_data_i : b_data_i[copy]);
    assign mig_line = CutData ? '{poison: b_mig_line_i[copy].poison, data: line_t'(cut_i[copy])}
        : b_mig_line_i[copy];

    /* verilator lint_off PINCONNECTEMPTY */
    rl_tag_pipe #(
        .Cfg(Cfg)
    ) u_pipe (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .init_done_o        (init_done[copy]),
        .op_valid_i         (op_valid),
        .op_i               (op),
        .op_ready_o         (op_ready[copy]),
        .frame_count_o      (),
        .room_o             (room[copy]),
        .result_valid_o     (result_valid[copy]),
        .result_o           (result[copy]),
        .lbuf_rd_en_o       (),
        .lbuf_rd_id_o       (),
        .lbuf_rd_data_i     (lbuf_data),
        .wq_done_valid_o    (),
        .wq_done_id_o       (),
        .mig_op_i           (mig_op),
        .mig_line_i         (mig_line),
        .mig_wrow_i         (b_mig_wrow_i[copy]),
        .mig_row_valid_o    (),
        .mig_row_o          (),
        .mig_line_valid_o   (),
        .mig_line_o         (),
        .tbl_rsp_o          (),
        .commit_o           (),
        .owner_query_chunk_i('0),
        .owner_query_sf_i   (1'b0),
        .owner_query_row_o  (),
        .cam_entries_o      (),
        .llc_blocks_closed_o(),
        .sf_blocks_closed_o (),
        .unbook_o           (),
        .dout_valid_o       (dout_valid[copy]),
        .dout_o             (dout[copy]),
        .vwb_valid_o        (vwb_valid[copy]),
        .vwb_o              (vwb[copy]),
        .wbb_free_i         (wbb_free),
        .binv_push_valid_o  (binv_push_valid[copy]),
        .binv_push_o        (binv_push[copy]),
        .binv_avail_i       (binv_avail),
        .binv_push_id_i     ('0),
        .tracker_active_i   (tracker_active),
        .tracker_addr_i     (tracker_addr),
        .prof_event_o       (),
        .err_tag_o          (err_tag[copy]),
        .err_sf_o           (err_sf[copy]),
        .err_data_o         ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Blocks and slot of domain A in this copy
    logic [LlcChunks-1:0][LlcColumns-1:0] llc_a;
    logic [ SfChunks-1:0][ SfColumns-1:0] sf_a;
    logic [Cfg.NumSlots-1:0]              slot_a;

    for (genvar chunk = 0; chunk < LlcChunks; chunk++) begin : g_llc_chunk
      for (genvar column = 0; column < LlcColumns; column++) begin : g_column
        assign llc_a[chunk][column] = !u_pipe.u_xlate.g_array[0].owner_q[chunk][column].free
            && (u_pipe.u_xlate.g_array[0].owner_q[chunk][column].domain == DomainA);
      end
    end

    for (genvar chunk = 0; chunk < SfChunks; chunk++) begin : g_sf_chunk
      for (genvar column = 0; column < SfColumns; column++) begin : g_column
        assign sf_a[chunk][column] = !u_pipe.u_xlate.g_array[1].owner_q[chunk][column].free
            && (u_pipe.u_xlate.g_array[1].owner_q[chunk][column].domain == DomainA);
      end
    end

    for (genvar slot = 0; slot < Cfg.NumSlots; slot++) begin : g_slot
      assign slot_a[slot] = u_pipe.u_xlate.cam_q[slot].valid
          && (u_pipe.u_xlate.cam_q[slot].domain == DomainA);
    end
  end

`ifdef FORMAL
  // Rules that an operation of domain B keeps
  function automatic logic other_domain(domain_id_t domain);
    return (domain != DomainA) && (32'(domain) < Cfg.NumDomains);
  endfunction

  function automatic logic other_owner(owner_entry_t owner);
    return owner.free || other_domain(owner.domain);
  endfunction

  function automatic logic narrow_op(pipe_op_t op);
    return ((op.addr >> AddrBits) == '0) && (op.id == '0) && (op.txn == '0)
        && (32'(op.core) < Cfg.NumCores) && ((op.flags & ~8'h0b) == '0)
        && (op.books_room == pass_books_room(op.kind, op.req));
  endfunction

  // Keep setup operations to owner writes, commits and register-port table accesses
  function automatic logic setup_legal(mig_op_t op);
    logic legal;
    legal = !op.valid || (op.kind inside {MigOwnerWrite, MigCommit});
    legal &= other_owner(op.owner_a) || (op.owner_a.domain == DomainA);
    legal &= other_owner(op.owner_b) || (op.owner_b.domain == DomainA);
    legal &= !(op.valid && (op.kind == MigOwnerWrite) && op.tbl.valid);
    legal &= !(op.valid && (op.kind == MigCommit) && op.map_write && op.tbl.valid
               && (op.tbl.sel == (op.block_a.sf ? TblSfMap : TblLlcMap)));
    return legal;
  endfunction

  function automatic logic narrow_entry(mig_entry_t entry);
    return ((entry.tag >> 2) == '0) && ((entry.sharers >> Cfg.NumCores) == '0)
        && ((entry.lchunk >> LlcChunkWidth) == '0);
  endfunction

  always_comb begin
    assume (setup_legal(setup_op_i));
    assume (a_op_i.domain == DomainA);
    assume (narrow_op(a_op_i));
    for (int tracker = 0; tracker < Cfg.NumTrackers; tracker++) begin
      assume ((a_tracker_addr_i[tracker] >> AddrBits) == '0);
    end
    for (int copy = 0; copy < Copies; copy++) begin
      assume (b_op_i[copy].domain != DomainA);
      assume (narrow_op(b_op_i[copy]));
      assume (narrow_entry(b_mig_op_i[copy].entry));
      for (int way = 0; way < MaxWays; way++) begin
        assume ((way >= Cfg.SfWays) ? (b_mig_wrow_i[copy][way] == '0)
                                    : narrow_entry(b_mig_wrow_i[copy][way]));
      end
      for (int tracker = 0; tracker < Cfg.NumTrackers; tracker++) begin
        assume ((b_tracker_addr_i[copy][tracker] >> AddrBits) == '0);
      end
    end
  end

  // Keep B's slot operations off A's blocks, ways, slot, marks and LFSR
  for (genvar copy = 0; copy < Copies; copy++) begin : g_b_rules
    mig_op_t op;
    logic    legal;
    logic    [LlcColumns-1:0] llc_row_a;
    logic    [SfColumns-1:0] sf_row_a;
    way_mask_t a_ways;

    assign op = b_mig_op_i[copy];

    always_comb begin
      llc_row_a = g_copy[copy].llc_a[op.set[SetWidth-1:OffsetWidth]];
      sf_row_a = g_copy[copy].sf_a[op.set[sf_set_width(Cfg)-1:OffsetWidth]];
      a_ways = '0;
      for (int way = 0; way < Cfg.LlcWays; way++) begin
        a_ways[way] = op.sf ? sf_row_a[way/Cfg.ColumnWays] : llc_row_a[way/Cfg.ColumnWays];
      end
    end

    function automatic logic block_other(block_id_t block);
      return block.sf ? !g_copy[copy].sf_a[block.pchunk[SfChunkWidth-1:0]]
                                         [block.column[$clog2(SfColumns)-1:0]]
                      : !g_copy[copy].llc_a[block.pchunk[LlcChunkWidth-1:0]]
                                          [block.column[$clog2(LlcColumns)-1:0]];
    endfunction

    always_comb begin
      legal = !op.valid || (op.kind inside {MigClose, MigOpen, MigRowRead, MigMoveRead,
                                            MigMoveWrite, MigRowWrite, MigCommit,
                                            MigOwnerWrite, MigDomainClose, MigDomainClear});
      legal &= !op.valid || other_domain(op.domain);
      legal &= !op.valid || block_other(op.block_a);
      legal &= !op.valid || !op.block_b_valid || block_other(op.block_b);
      legal &= !op.valid || (other_owner(op.owner_a) && other_owner(op.owner_b));
      legal &= !op.valid || !op.map_write || !g_copy[copy].slot_a[op.map_slot[SlotWidth-1:0]];
      legal &= !op.valid || !(op.kind inside {MigMoveRead, MigMoveWrite})
          || !a_ways[op.way[way_width(Cfg)-1:0]];
      legal &= !op.valid || !(op.kind inside {MigRowRead, MigRowWrite})
          || ((op.way_mask & a_ways) == '0);
      legal &= !(op.valid && (op.kind == MigOwnerWrite) && op.tbl.valid);
      legal &= !(op.valid && (op.kind == MigCommit) && op.map_write && op.tbl.valid
                 && (op.tbl.sel == (op.block_a.sf ? TblSfMap : TblLlcMap)));
      legal &= !(op.tbl.valid && op.tbl.write && (op.tbl.sel inside {TblCam, TblLlcMap, TblSfMap})
                 && g_copy[copy].slot_a[op.tbl.slot[SlotWidth-1:0]]);
      legal &= !(op.tbl.valid && op.tbl.write && (op.tbl.sel == TblCam)
                 && (cam_entry_t'(op.tbl.wdata[$bits(cam_entry_t)-1:0]).domain == DomainA));
    end

    always_comb assume (legal);
  end

  // Reach a fill, a hit on it and the eviction of a valid line of A in both arrays
  logic a_p5;

  assign a_p5 = a_stage_q[5];

  cover property (@(posedge clk_i) rst_ni && a_p5 && result[0].action.llc_tag_we
                  && (result[0].action.llc_way_sel == WaySelVictim));
  cover property (@(posedge clk_i) rst_ni && a_p5 && result[0].lookup.llc_hit);
  cover property (@(posedge clk_i) rst_ni && a_p5 && result[0].lookup.llc_victim_ok
                  && result[0].lookup.llc_victim_valid && result[0].action.llc_tag_we
                  && (result[0].action.llc_way_sel == WaySelVictim));
  cover property (@(posedge clk_i) rst_ni && a_p5 && result[0].lookup.sf_hit);
  cover property (@(posedge clk_i) rst_ni && a_p5 && result[0].lookup.sf_victim_ok
                  && result[0].lookup.sf_victim_valid && result[0].action.sf_we
                  && (result[0].action.sf_way_sel == WaySelVictim));
`endif

`ifdef FORMAL
  // Relational invariant: during the setup both copies hold the same state, and afterwards they
  // hold the same state of domain A
  localparam int unsigned LlcSets = Cfg.LlcSets;
  localparam int unsigned SfSets = Cfg.SfSets;
  localparam int unsigned LlcEntryWidth = llc_entry_width(Cfg);
  localparam int unsigned LlcCodeWidth =
      LlcEntryWidth + rl_secded_pkg::secded_check_width(LlcEntryWidth);
  localparam int unsigned SfEntryWidth = sf_entry_width(Cfg);
  localparam int unsigned SfCodeWidth =
      SfEntryWidth + rl_secded_pkg::secded_check_width(SfEntryWidth);
  localparam int unsigned PlruBits = Cfg.ColumnWays - 1;
  localparam int unsigned LlcColumnBits = Cfg.ColumnWays * LlcCodeWidth;
  localparam int unsigned SfColumnBits = Cfg.ColumnWays * SfCodeWidth;

  logic [Cfg.LlcWays*LlcCodeWidth-1:0] llc_rows     [Copies][LlcSets];
  logic [LlcColumns*PlruBits-1:0]      llc_plru_rows[Copies][LlcSets];
  logic [Cfg.SfWays*SfCodeWidth-1:0]   sf_rows      [Copies][SfSets];
  logic [SfColumns*PlruBits-1:0]       sf_plru_rows [Copies][SfSets];

  for (genvar copy = 0; copy < Copies; copy++) begin : g_rows
    for (genvar set = 0; set < LlcSets; set++) begin : g_llc_set
      assign llc_rows[copy][set] = g_copy[copy].u_pipe.u_llc.u_tag_ram.g_behavioral.memory[set];
      assign llc_plru_rows[copy][set] =
          g_copy[copy].u_pipe.u_llc.u_repl.u_plru_ram.g_behavioral.memory[set];
    end
    for (genvar set = 0; set < SfSets; set++) begin : g_sf_set
      assign sf_rows[copy][set] = g_copy[copy].u_pipe.u_sf.u_array.g_behavioral.memory[set];
      assign sf_plru_rows[copy][set] =
          g_copy[copy].u_pipe.u_sf.u_repl.u_plru_ram.g_behavioral.memory[set];
    end
  end

  // Compare the sweeps and the frame count
  logic sweeps_alike;

  assign sweeps_alike =
      (g_copy[0].u_pipe.frame_count == g_copy[1].u_pipe.frame_count)
      && (g_copy[0].u_pipe.u_xlate.init_done_q == g_copy[1].u_pipe.u_xlate.init_done_q)
      && (g_copy[0].u_pipe.u_xlate.sweep_index_q == g_copy[1].u_pipe.u_xlate.sweep_index_q)
      && (g_copy[0].u_pipe.u_llc.init_active == g_copy[1].u_pipe.u_llc.init_active)
      && (g_copy[0].u_pipe.u_llc.init_set == g_copy[1].u_pipe.u_llc.init_set)
      && (g_copy[0].u_pipe.u_llc.u_repl.init_active == g_copy[1].u_pipe.u_llc.u_repl.init_active)
      && (g_copy[0].u_pipe.u_llc.u_repl.init_set == g_copy[1].u_pipe.u_llc.u_repl.init_set)
      && (g_copy[0].u_pipe.u_sf.sweep_active_q == g_copy[1].u_pipe.u_sf.sweep_active_q)
      && (g_copy[0].u_pipe.u_sf.sweep_set_q == g_copy[1].u_pipe.u_sf.sweep_set_q)
      && (g_copy[0].u_pipe.u_sf.u_repl.init_active == g_copy[1].u_pipe.u_sf.u_repl.init_active)
      && (g_copy[0].u_pipe.u_sf.u_repl.init_set == g_copy[1].u_pipe.u_sf.u_repl.init_set);

  // Keep the CAM and the owner tables to the build's domains, which the table checks and the
  // register file ensure. A larger domain number would alias A's LFSR and marks.
  logic [Copies-1:0] copy_legal;
  logic              tables_legal;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_legal
    always_comb begin
      copy_legal[copy] = 1'b1;
      for (int slot = 0; slot < Cfg.NumSlots; slot++) begin
        copy_legal[copy] &= !g_copy[copy].u_pipe.u_xlate.cam_q[slot].valid
            || (32'(g_copy[copy].u_pipe.u_xlate.cam_q[slot].domain) < Cfg.NumDomains);
      end
      for (int chunk = 0; chunk < LlcChunks; chunk++) begin
        for (int column = 0; column < LlcColumns; column++) begin
          copy_legal[copy] &=
              other_owner(g_copy[copy].u_pipe.u_xlate.g_array[0].owner_q[chunk][column])
              || (g_copy[copy].u_pipe.u_xlate.g_array[0].owner_q[chunk][column].domain == DomainA);
        end
      end
      for (int chunk = 0; chunk < SfChunks; chunk++) begin
        for (int column = 0; column < SfColumns; column++) begin
          copy_legal[copy] &=
              other_owner(g_copy[copy].u_pipe.u_xlate.g_array[1].owner_q[chunk][column])
              || (g_copy[copy].u_pipe.u_xlate.g_array[1].owner_q[chunk][column].domain == DomainA);
        end
      end
    end
  end

  assign tables_legal = &copy_legal;

  // Compare everything during the setup
  logic setup_alike;

  always_comb begin
    setup_alike = (g_copy[0].u_pipe.u_xlate.cam_q == g_copy[1].u_pipe.u_xlate.cam_q)
        && (g_copy[0].u_pipe.u_xlate.closing_q == g_copy[1].u_pipe.u_xlate.closing_q)
        && (g_copy[0].u_pipe.u_llc.mark_q == g_copy[1].u_pipe.u_llc.mark_q)
        && (g_copy[0].u_pipe.u_llc.u_repl.lfsr_q == g_copy[1].u_pipe.u_llc.u_repl.lfsr_q)
        && (g_copy[0].u_pipe.u_sf.u_repl.lfsr_q == g_copy[1].u_pipe.u_sf.u_repl.lfsr_q);
    for (int domain = 0; domain < Cfg.NumDomains; domain++) begin
      setup_alike &= g_copy[0].u_pipe.u_sf.mark_q[domain] == g_copy[1].u_pipe.u_sf.mark_q[domain];
    end
    for (int chunk = 0; chunk < LlcChunks; chunk++) begin
      setup_alike &= (g_copy[0].u_pipe.u_xlate.g_array[0].owner_q[chunk]
                      == g_copy[1].u_pipe.u_xlate.g_array[0].owner_q[chunk])
          && (g_copy[0].u_pipe.u_xlate.g_array[0].closed_q[chunk]
              == g_copy[1].u_pipe.u_xlate.g_array[0].closed_q[chunk])
          && (g_copy[0].u_pipe.u_xlate.g_array[0].occupied_q[chunk]
              == g_copy[1].u_pipe.u_xlate.g_array[0].occupied_q[chunk]);
    end
    for (int chunk = 0; chunk < SfChunks; chunk++) begin
      setup_alike &= (g_copy[0].u_pipe.u_xlate.g_array[1].owner_q[chunk]
                      == g_copy[1].u_pipe.u_xlate.g_array[1].owner_q[chunk])
          && (g_copy[0].u_pipe.u_xlate.g_array[1].closed_q[chunk]
              == g_copy[1].u_pipe.u_xlate.g_array[1].closed_q[chunk])
          && (g_copy[0].u_pipe.u_xlate.g_array[1].occupied_q[chunk]
              == g_copy[1].u_pipe.u_xlate.g_array[1].occupied_q[chunk]);
    end
    for (int entry = 0; entry < Cfg.NumSlots * LlcChunks; entry++) begin
      setup_alike &= g_copy[0].u_pipe.u_xlate.g_array[0].u_map_ram.g_behavioral.memory[entry]
          == g_copy[1].u_pipe.u_xlate.g_array[0].u_map_ram.g_behavioral.memory[entry];
    end
    for (int entry = 0; entry < Cfg.NumSlots * SfChunks; entry++) begin
      setup_alike &= g_copy[0].u_pipe.u_xlate.g_array[1].u_map_ram.g_behavioral.memory[entry]
          == g_copy[1].u_pipe.u_xlate.g_array[1].u_map_ram.g_behavioral.memory[entry];
    end
    for (int set = 0; set < LlcSets; set++) begin
      setup_alike &= (llc_rows[0][set] == llc_rows[1][set])
          && (llc_plru_rows[0][set] == llc_plru_rows[1][set]);
    end
    for (int set = 0; set < SfSets; set++) begin
      setup_alike &= (sf_rows[0][set] == sf_rows[1][set])
          && (sf_plru_rows[0][set] == sf_plru_rows[1][set]);
    end
  end

  // Compare A's tables, blocks, marks and LFSRs after the setup
  logic a_alike;

  always_comb begin
    a_alike = (g_copy[0].llc_a == g_copy[1].llc_a) && (g_copy[0].sf_a == g_copy[1].sf_a)
        && (g_copy[0].slot_a == g_copy[1].slot_a)
        && (g_copy[0].u_pipe.u_xlate.closing_q[DomainA[DomainWidth-1:0]]
            == g_copy[1].u_pipe.u_xlate.closing_q[DomainA[DomainWidth-1:0]])
        && (g_copy[0].u_pipe.u_llc.mark_q[DomainA[DomainWidth-1:0]]
            == g_copy[1].u_pipe.u_llc.mark_q[DomainA[DomainWidth-1:0]])
        && (g_copy[0].u_pipe.u_sf.mark_q[DomainA[DomainWidth-1:0]]
            == g_copy[1].u_pipe.u_sf.mark_q[DomainA[DomainWidth-1:0]])
        && (g_copy[0].u_pipe.u_llc.u_repl.lfsr_q[DomainA[DomainWidth-1:0]]
            == g_copy[1].u_pipe.u_llc.u_repl.lfsr_q[DomainA[DomainWidth-1:0]])
        && (g_copy[0].u_pipe.u_sf.u_repl.lfsr_q[DomainA[DomainWidth-1:0]]
            == g_copy[1].u_pipe.u_sf.u_repl.lfsr_q[DomainA[DomainWidth-1:0]]);
    for (int slot = 0; slot < Cfg.NumSlots; slot++) begin
      if (g_copy[0].slot_a[slot]) begin
        for (int chunk = 0; chunk < LlcChunks; chunk++) begin
          a_alike &= g_copy[0].u_pipe.u_xlate.g_array[0].u_map_ram.g_behavioral
              .memory[slot*LlcChunks+chunk]
              == g_copy[1].u_pipe.u_xlate.g_array[0].u_map_ram.g_behavioral
              .memory[slot*LlcChunks+chunk];
        end
        for (int chunk = 0; chunk < SfChunks; chunk++) begin
          a_alike &= g_copy[0].u_pipe.u_xlate.g_array[1].u_map_ram.g_behavioral
              .memory[slot*SfChunks+chunk]
              == g_copy[1].u_pipe.u_xlate.g_array[1].u_map_ram.g_behavioral
              .memory[slot*SfChunks+chunk];
        end
      end
    end
    for (int set = 0; set < LlcSets; set++) begin
      for (int column = 0; column < LlcColumns; column++) begin
        if (g_copy[0].llc_a[set>>OffsetWidth][column]) begin
          a_alike &= (g_copy[0].u_pipe.u_xlate.g_array[0].closed_q[set>>OffsetWidth][column]
                      == g_copy[1].u_pipe.u_xlate.g_array[0].closed_q[set>>OffsetWidth][column])
              && (llc_rows[0][set][column*LlcColumnBits+:LlcColumnBits]
                  == llc_rows[1][set][column*LlcColumnBits+:LlcColumnBits])
              && (llc_plru_rows[0][set][column*PlruBits+:PlruBits]
                  == llc_plru_rows[1][set][column*PlruBits+:PlruBits]);
        end
      end
    end
    for (int set = 0; set < SfSets; set++) begin
      for (int column = 0; column < SfColumns; column++) begin
        if (g_copy[0].sf_a[set>>OffsetWidth][column]) begin
          a_alike &= (g_copy[0].u_pipe.u_xlate.g_array[1].closed_q[set>>OffsetWidth][column]
                      == g_copy[1].u_pipe.u_xlate.g_array[1].closed_q[set>>OffsetWidth][column])
              && (sf_rows[0][set][column*SfColumnBits+:SfColumnBits]
                  == sf_rows[1][set][column*SfColumnBits+:SfColumnBits])
              && (sf_plru_rows[0][set][column*PlruBits+:PlruBits]
                  == sf_plru_rows[1][set][column*PlruBits+:PlruBits]);
        end
      end
    end
  end

  assert property (@(posedge clk_i) !rst_ni || (sweeps_alike && tables_legal
                   && (!(&init_done) || (setup_q ? setup_alike : a_alike))));
`endif

  assign init_done_o = &init_done;
  assign setup_o = setup_q;
  assign a_hit_o = {2{a_stage_q[5]}} & {result[1].lookup.llc_hit, result[0].lookup.llc_hit};
  assign a_line_o = {2{a_stage_q[8]}} & dout_valid;

  rl_check_lookup_ni #(
      .CompareData(!CutData)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .p5_a_i           (a_stage_q[5]),
      .result_valid_i   (result_valid),
      .result_i         (result),
      .binv_push_valid_i(binv_push_valid),
      .binv_push_i      (binv_push),
      .err_tag_i        (err_tag),
      .err_sf_i         (err_sf),
      .p7_a_i           (a_stage_q[7]),
      .vwb_valid_i      (vwb_valid),
      .vwb_i            (vwb),
      .p8_a_i           (a_stage_q[8]),
      .dout_valid_i     (dout_valid),
      .dout_i           (dout)
  );

endmodule
