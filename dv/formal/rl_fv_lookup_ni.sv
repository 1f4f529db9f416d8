// Lookup-path non-interference harness

module rl_fv_lookup_ni
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgProof,
    parameter bit CutData = 1'b0,
    parameter bit CarriedRows = 1'b0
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
  // Start from the state assumed at the end of this module, with reset never asserted
  logic start_q = 1'b1;
  always_ff @(posedge clk_i) start_q <= 1'b0;
  always_comb assume (rst_ni);
`endif

  // Setup phase, then traffic
  logic [Copies-1:0]      init_done;
  logic [Copies-1:0][2:0] frame_count;
  logic [Copies-1:0]      op_ready;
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

  // Mark A's pass in each stage
  logic [8:1] a_stage_q;

  // Pass that each copy took in the last cycle. As in the home, a pass never enters in the cycle
  // after a pass of its own domain. A's pass of the last cycle entered both copies, and B's
  // passes are of other domains.
  logic       [Copies-1:0] last_valid_q;
  domain_id_t [Copies-1:0] last_domain_q;
  logic       [Copies-1:0] b_held;
  logic                    a_held;

  assign a_held = a_stage_q[1];

  for (genvar copy = 0; copy < Copies; copy++) begin : g_held
    assign b_held[copy] = last_valid_q[copy] && (last_domain_q[copy] == b_op_i[copy].domain);
  end

  // Give A's pass to both copies in one slot, or nothing. A pass that can place a line enters
  // only where both copies have booked room for it, as the home issues it only with room.
  assign a_take = !setup_q && a_valid_i && !a_held && (&op_ready)
      && (!a_op_i.books_room || (&room));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_stage_q <= '0;
    end else begin
      a_stage_q <= {a_stage_q[7:1], a_take};
    end
  end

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
    assign op_valid = a_take || (!setup_q && !a_valid_i && b_valid_i[copy] && !b_held[copy]
                                 && (!b_op_i[copy].books_room || room[copy]));
    assign op = a_take ? a_op_i : b_op_i[copy];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_valid_q[copy]  <= 1'b0;
        last_domain_q[copy] <= '0;
      end else begin
        last_valid_q[copy]  <= op_valid && op_ready[copy];
        last_domain_q[copy] <= op.domain;
      end
    end
    assign mig_op = setup_q ? setup_op_i : b_mig_op_i[copy];
    assign binv_avail = a_stage_q[4] ? a_binv_avail_i : b_binv_avail_i[copy];
    assign wbb_free = wbb_free_i[copy];
    assign tracker_active = a_stage_q[4] ? a_tracker_active_i : b_tracker_active_i[copy];
    assign tracker_addr = a_stage_q[4] ? a_tracker_addr_i : b_tracker_addr_i[copy];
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
        .frame_count_o      (frame_count[copy]),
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

  function automatic logic narrow_entry(mig_entry_t entry);
    return ((entry.tag >> 2) == '0) && ((entry.sharers >> Cfg.NumCores) == '0)
        && ((entry.lchunk >> LlcChunkWidth) == '0);
  endfunction

  always_comb begin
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

  // Send B nothing in copy 0. Copy 0 is the reference that every behaviour of B in copy 1 is
  // compared with, so any two behaviours of B give A the same outcomes.
  always_comb begin
    assume (!b_valid_i[0]);
    assume (!b_mig_op_i[0].valid && !b_mig_op_i[0].tbl.valid);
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

  // Reach a fill, a hit and the eviction of a valid line of A in both arrays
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

  // Reach the victims that the checker compares: a write-back at P7 and a filter victim push
  cover property (@(posedge clk_i) rst_ni && a_stage_q[7] && vwb_valid[0]);
  cover property (@(posedge clk_i) rst_ni && a_p5 && binv_push_valid[0]);
`endif

`ifdef FORMAL
  // Relational invariant: both copies hold the same state of domain A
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

  // Both copies have ended their sweeps and count the same frame slot
  logic sweeps_alike;

  assign sweeps_alike = (&init_done) && (frame_count[0] == frame_count[1]);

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

  // Hold each domain in one slot at most, as the CAM write check ensures
  logic [Copies-1:0] cam_unique;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_cam_unique
    always_comb begin
      cam_unique[copy] = 1'b1;
      for (int slot = 0; slot < Cfg.NumSlots; slot++) begin
        for (int other = slot + 1; other < Cfg.NumSlots; other++) begin
          cam_unique[copy] &= !(g_copy[copy].u_pipe.u_xlate.cam_q[slot].valid
                                && g_copy[copy].u_pipe.u_xlate.cam_q[other].valid
                                && (g_copy[copy].u_pipe.u_xlate.cam_q[slot].domain
                                    == g_copy[copy].u_pipe.u_xlate.cam_q[other].domain));
        end
      end
    end
  end

  // Compare A's tables, blocks, marks and LFSRs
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

  // Empty stages. Each copy starts with no pass and no slot operation in flight, so that nothing
  // writes a row, a table or an output before the first pass that the harness sends.
  logic [Copies-1:0] idle;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_idle
    always_comb begin
      idle[copy] = !g_copy[copy].u_pipe.p1_op.valid && !g_copy[copy].u_pipe.p2_op.valid
          && !g_copy[copy].u_pipe.p3_op.valid && !g_copy[copy].u_pipe.p4_op.valid
          && !g_copy[copy].u_pipe.p5_op.valid && !g_copy[copy].u_pipe.p1_mig.valid
          && !g_copy[copy].u_pipe.p1_mig.tbl.valid
          && !g_copy[copy].u_pipe.p2_mig.valid && !g_copy[copy].u_pipe.p3_mig.valid
          && !g_copy[copy].u_pipe.p4_mig.valid && !g_copy[copy].u_pipe.p5_mig.valid
          && !g_copy[copy].u_pipe.p5_allow
          && !g_copy[copy].u_pipe.p6_data.victim && !g_copy[copy].u_pipe.p6_data.core
          && !g_copy[copy].u_pipe.p6_data.move && !g_copy[copy].u_pipe.p7_data.victim
          && !g_copy[copy].u_pipe.p7_data.core && !g_copy[copy].u_pipe.p7_data.move
          && !dout_valid[copy];

      // Translation
      idle[copy] &= !g_copy[copy].u_pipe.u_xlate.p2_valid_q
          && !g_copy[copy].u_pipe.u_xlate.p2_slot_hit_q;

      // LLC tags and replacement
      idle[copy] &= !g_copy[copy].u_pipe.u_llc.p3_valid && !g_copy[copy].u_pipe.u_llc.p4_valid
          && !g_copy[copy].u_pipe.u_llc.p5_lookup && !g_copy[copy].u_pipe.u_llc.p6_write
          && !g_copy[copy].u_pipe.u_llc.mig_row_read && !g_copy[copy].u_pipe.u_llc.mig_move_read
          && !g_copy[copy].u_pipe.u_llc.mig_move_write
          && !g_copy[copy].u_pipe.u_llc.mig_row_write
          && !g_copy[copy].u_pipe.u_llc.p5_scrub_any && !g_copy[copy].u_pipe.u_llc.p5_clear_any
          && !g_copy[copy].u_pipe.u_llc.p5_mig.valid
          && !g_copy[copy].u_pipe.u_llc.u_repl.p3_valid
          && !g_copy[copy].u_pipe.u_llc.u_repl.p4_valid
          && !g_copy[copy].u_pipe.u_llc.u_repl.p5_valid
          && !g_copy[copy].u_pipe.u_llc.u_repl.p5_bypass_ok
          && !g_copy[copy].u_pipe.u_llc.u_repl.p6_write;

      // Filter and its replacement
      idle[copy] &= !g_copy[copy].u_pipe.u_sf.p3_valid_q && !g_copy[copy].u_pipe.u_sf.p3_row_read_q
          && !g_copy[copy].u_pipe.u_sf.p4_valid_q && !g_copy[copy].u_pipe.u_sf.p4_row_read_q
          && (g_copy[copy].u_pipe.u_sf.p4_mig_covered_q == '0)
          && !g_copy[copy].u_pipe.u_sf.p5_valid_q && !g_copy[copy].u_pipe.u_sf.p5_fix_valid_q
          && !g_copy[copy].u_pipe.u_sf.row_write && !g_copy[copy].u_pipe.u_sf.write_last_q.valid
          && !g_copy[copy].u_pipe.u_sf.p5_err_q.valid
          && !g_copy[copy].u_pipe.u_sf.u_repl.p3_valid
          && !g_copy[copy].u_pipe.u_sf.u_repl.p4_valid
          && !g_copy[copy].u_pipe.u_sf.u_repl.p5_valid
          && !g_copy[copy].u_pipe.u_sf.u_repl.p5_bypass_ok
          && !g_copy[copy].u_pipe.u_sf.u_repl.p6_write;
    end
  end

  // Narrow the stored tags to two bits, as the passes' tags are
  localparam int unsigned LlcTagWidth = llc_tag_width(Cfg);
  localparam int unsigned SfTagWidth = sf_tag_width(Cfg);

  logic narrow_rows;

  always_comb begin
    narrow_rows = 1'b1;
    for (int copy = 0; copy < Copies; copy++) begin
      for (int set = 0; set < LlcSets; set++) begin
        for (int way = 0; way < Cfg.LlcWays; way++) begin
          narrow_rows &= llc_rows[copy][set][way*LlcCodeWidth+2+:LlcTagWidth-2] == '0;
        end
      end
      for (int set = 0; set < SfSets; set++) begin
        for (int way = 0; way < Cfg.SfWays; way++) begin
          narrow_rows &= sf_rows[copy][set][way*SfCodeWidth+2+:SfTagWidth-2] == '0;
        end
      end
    end
  end

  // Keep every stored entry a code word, clean or marked uncorrectable as the arrays write it
  localparam int unsigned LlcCheckWidth = LlcCodeWidth - LlcEntryWidth;
  localparam int unsigned SfCheckWidth = SfCodeWidth - SfEntryWidth;
  localparam int unsigned BadCheck = 3;

  logic [Copies-1:0][LlcSets-1:0][Cfg.LlcWays-1:0] llc_coded;
  logic [Copies-1:0][LlcSets-1:0][Cfg.LlcWays-1:0] llc_bad;
  logic [Copies-1:0][ SfSets-1:0][ Cfg.SfWays-1:0] sf_coded;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_coded
    for (genvar set = 0; set < LlcSets; set++) begin : g_llc_set
      for (genvar way = 0; way < Cfg.LlcWays; way++) begin : g_way
        logic [LlcCheckWidth-1:0] check;
        logic [LlcCheckWidth-1:0] stored;

        rl_secded_enc #(
            .DataWidth(LlcEntryWidth)
        ) u_encode (
            .data_i (llc_rows[copy][set][way*LlcCodeWidth+:LlcEntryWidth]),
            .check_o(check)
        );

        assign stored = llc_rows[copy][set][way*LlcCodeWidth+LlcEntryWidth+:LlcCheckWidth];
        assign llc_coded[copy][set][way] = (stored == check)
            || (stored == (check ^ LlcCheckWidth'(BadCheck)));
        assign llc_bad[copy][set][way] = stored != check;
      end
    end
    for (genvar set = 0; set < SfSets; set++) begin : g_sf_set
      for (genvar way = 0; way < Cfg.SfWays; way++) begin : g_way
        logic [SfCheckWidth-1:0] check;
        logic [SfCheckWidth-1:0] stored;

        rl_secded_enc #(
            .DataWidth(SfEntryWidth)
        ) u_encode (
            .data_i (sf_rows[copy][set][way*SfCodeWidth+:SfEntryWidth]),
            .check_o(check)
        );

        assign stored = sf_rows[copy][set][way*SfCodeWidth+SfEntryWidth+:SfCheckWidth];
        assign sf_coded[copy][set][way] = (stored == check)
            || (stored == (check ^ SfCheckWidth'(BadCheck)));
      end
    end
  end

  // Clear B from copy 0: its blocks are free, its slots, map entries, closing bit and marks are
  // cleared, and the ways and replacement bits outside A's blocks are zero, as the sweep leaves
  // them. Every state of copy 1 is compared with this one.
  logic bare;

  always_comb begin
    bare = 1'b1;
    for (int domain = 0; domain < Cfg.NumDomains; domain++) begin
      if (domain != int'(DomainA)) begin
        bare &= !g_copy[0].u_pipe.u_xlate.closing_q[domain]
            && (g_copy[0].u_pipe.u_llc.mark_q[domain] == '0)
            && (g_copy[0].u_pipe.u_sf.mark_q[domain] == '0);
      end
    end
    for (int slot = 0; slot < Cfg.NumSlots; slot++) begin
      if (!g_copy[0].slot_a[slot]) begin
        bare &= g_copy[0].u_pipe.u_xlate.cam_q[slot] == '0;
        for (int chunk = 0; chunk < LlcChunks; chunk++) begin
          bare &= g_copy[0].u_pipe.u_xlate.g_array[0].u_map_ram.g_behavioral
              .memory[slot*LlcChunks+chunk] == '0;
        end
        for (int chunk = 0; chunk < SfChunks; chunk++) begin
          bare &= g_copy[0].u_pipe.u_xlate.g_array[1].u_map_ram.g_behavioral
              .memory[slot*SfChunks+chunk] == '0;
        end
      end
    end
    for (int chunk = 0; chunk < LlcChunks; chunk++) begin
      for (int column = 0; column < LlcColumns; column++) begin
        if (!g_copy[0].llc_a[chunk][column]) begin
          bare &= g_copy[0].u_pipe.u_xlate.g_array[0].owner_q[chunk][column].free
              && !g_copy[0].u_pipe.u_xlate.g_array[0].closed_q[chunk][column];
        end
      end
    end
    for (int chunk = 0; chunk < SfChunks; chunk++) begin
      for (int column = 0; column < SfColumns; column++) begin
        if (!g_copy[0].sf_a[chunk][column]) begin
          bare &= g_copy[0].u_pipe.u_xlate.g_array[1].owner_q[chunk][column].free
              && !g_copy[0].u_pipe.u_xlate.g_array[1].closed_q[chunk][column];
        end
      end
    end
    for (int set = 0; set < LlcSets; set++) begin
      for (int column = 0; column < LlcColumns; column++) begin
        if (!g_copy[0].llc_a[set>>OffsetWidth][column]) begin
          bare &= (llc_rows[0][set][column*LlcColumnBits+:LlcColumnBits] == '0)
              && (llc_plru_rows[0][set][column*PlruBits+:PlruBits] == '0);
        end
      end
    end
    for (int set = 0; set < SfSets; set++) begin
      for (int column = 0; column < SfColumns; column++) begin
        if (!g_copy[0].sf_a[set>>OffsetWidth][column]) begin
          bare &= (sf_rows[0][set][column*SfColumnBits+:SfColumnBits] == '0)
              && (sf_plru_rows[0][set][column*PlruBits+:PlruBits] == '0);
        end
      end
    end
  end

  // Tie the rows that each copy carries from P3 to P6 to its stored rows. Both the LLC tags and
  // the replacement trees write back the whole row that a pass carries, so a carried row that
  // differs from the stored one in A's ways would change them through a pass of B. A stored
  // LLC entry is a clean or marked code word, so a carried way holds it with the
  // uncorrectable flag set exactly for the marked one and the corrected flag clear.
  localparam int unsigned LlcWayBits = LlcCodeWidth + 2;
  localparam int unsigned LlcRowBits = Cfg.LlcWays * LlcWayBits;

  logic [Copies-1:0] carried;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_carried
    logic llc_p5_valid_q = 1'b0;

    always_ff @(posedge clk_i) llc_p5_valid_q <= g_copy[copy].u_pipe.u_llc.p4_valid;

    // Compare one carried LLC row with the stored row of its set
    function automatic logic llc_held(logic [LlcRowBits-1:0] row, logic [SetWidth-1:0] set);
      logic [LlcWayBits-1:0] state;
      logic                  held;
      held = 1'b1;
      for (int way = 0; way < Cfg.LlcWays; way++) begin
        state = row[way*LlcWayBits+:LlcWayBits];
        held &= (state[2+LlcCheckWidth+:LlcEntryWidth]
                 == llc_rows[copy][set][way*LlcCodeWidth+:LlcEntryWidth])
            && (state[2+:LlcCheckWidth]
                == llc_rows[copy][set][way*LlcCodeWidth+LlcEntryWidth+:LlcCheckWidth])
            && !state[1] && (state[0] == llc_bad[copy][set][way]);
      end
      return held;
    endfunction

    logic llc_held_all;
    logic llc_plru_held;
    logic sf_plru_held;

    always_comb begin
      llc_held_all = 1'b1;
      if (g_copy[copy].u_pipe.u_llc.p3_valid
          && !(g_copy[copy].u_pipe.u_llc.p6_write
               && (g_copy[copy].u_pipe.u_llc.p6_set == g_copy[copy].u_pipe.u_llc.p3_set))) begin
        llc_held_all &= g_copy[copy].u_pipe.u_llc.ram_rdata
            == llc_rows[copy][g_copy[copy].u_pipe.u_llc.p3_set];
      end
      if (g_copy[copy].u_pipe.u_llc.p4_valid) begin
        llc_held_all &= llc_held(g_copy[copy].u_pipe.u_llc.p4_row_q,
                                 g_copy[copy].u_pipe.u_llc.p4_set);
      end
      if (llc_p5_valid_q) begin
        llc_held_all &= llc_held(g_copy[copy].u_pipe.u_llc.p5_row,
                                 g_copy[copy].u_pipe.u_llc.p5_set);
      end
      if (g_copy[copy].u_pipe.u_llc.p6_write) begin
        llc_held_all &= llc_held(g_copy[copy].u_pipe.u_llc.p6_row,
                                 g_copy[copy].u_pipe.u_llc.p6_set);
      end
    end

    // Replacement trees, which carry no code
    always_comb begin
      llc_plru_held = 1'b1;
      if (g_copy[copy].u_pipe.u_llc.u_repl.p3_valid
          && !(g_copy[copy].u_pipe.u_llc.u_repl.p6_write
               && (g_copy[copy].u_pipe.u_llc.u_repl.p6_set
                   == g_copy[copy].u_pipe.u_llc.u_repl.p3_set))) begin
        llc_plru_held &= g_copy[copy].u_pipe.u_llc.u_repl.ram_row
            == llc_plru_rows[copy][g_copy[copy].u_pipe.u_llc.u_repl.p3_set];
      end
      if (g_copy[copy].u_pipe.u_llc.u_repl.p4_valid) begin
        llc_plru_held &= g_copy[copy].u_pipe.u_llc.u_repl.p4_row
            == llc_plru_rows[copy][g_copy[copy].u_pipe.u_llc.u_repl.p4_set];
      end
      if (g_copy[copy].u_pipe.u_llc.u_repl.p5_valid) begin
        llc_plru_held &= g_copy[copy].u_pipe.u_llc.u_repl.p5_row
            == llc_plru_rows[copy][g_copy[copy].u_pipe.u_llc.u_repl.p5_set];
      end
      if (g_copy[copy].u_pipe.u_llc.u_repl.p6_write) begin
        llc_plru_held &= g_copy[copy].u_pipe.u_llc.u_repl.p6_row
            == llc_plru_rows[copy][g_copy[copy].u_pipe.u_llc.u_repl.p6_set];
      end
    end

    always_comb begin
      sf_plru_held = 1'b1;
      if (g_copy[copy].u_pipe.u_sf.u_repl.p3_valid
          && !(g_copy[copy].u_pipe.u_sf.u_repl.p6_write
               && (g_copy[copy].u_pipe.u_sf.u_repl.p6_set
                   == g_copy[copy].u_pipe.u_sf.u_repl.p3_set))) begin
        sf_plru_held &= g_copy[copy].u_pipe.u_sf.u_repl.ram_row
            == sf_plru_rows[copy][g_copy[copy].u_pipe.u_sf.u_repl.p3_set];
      end
      if (g_copy[copy].u_pipe.u_sf.u_repl.p4_valid) begin
        sf_plru_held &= g_copy[copy].u_pipe.u_sf.u_repl.p4_row
            == sf_plru_rows[copy][g_copy[copy].u_pipe.u_sf.u_repl.p4_set];
      end
      if (g_copy[copy].u_pipe.u_sf.u_repl.p5_valid) begin
        sf_plru_held &= g_copy[copy].u_pipe.u_sf.u_repl.p5_row
            == sf_plru_rows[copy][g_copy[copy].u_pipe.u_sf.u_repl.p5_set];
      end
      if (g_copy[copy].u_pipe.u_sf.u_repl.p6_write) begin
        sf_plru_held &= g_copy[copy].u_pipe.u_sf.u_repl.p6_row
            == sf_plru_rows[copy][g_copy[copy].u_pipe.u_sf.u_repl.p6_set];
      end
    end

    assign carried[copy] = llc_held_all && llc_plru_held && sf_plru_held;
  end

  logic invariant;

  assign invariant = sweeps_alike && tables_legal && (&cam_unique) && a_alike;

  // Start from any state that meets the invariant, with empty stages, narrow code words, B
  // cleared from copy 0 and the harness past its setup. B's state is free in copy 1.
  always_comb begin
    assume (!start_q || (invariant && (&idle) && narrow_rows && (&llc_coded) && (&sf_coded)));
    assume (!start_q || bare);
    assume (!start_q || (!setup_q && (a_stage_q == '0) && (last_valid_q == '0)));
  end

  assert property (@(posedge clk_i) !rst_ni || invariant);

  // Prove the carried rows and the stored LLC code words in the unbounded task only. The setup
  // phase is checked too, because both copies take its free slot operations.
  if (CarriedRows) begin : g_carried_check
    assert property (@(posedge clk_i) !rst_ni || (!setup_q && (&carried) && (&llc_coded)));
  end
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
