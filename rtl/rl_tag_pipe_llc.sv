// LLC tag array and lookup

module rl_tag_pipe_llc
  import rl_pkg::*;
  import rl_onehot_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned Ways = Cfg.LlcWays,
    localparam int unsigned SetWidth = llc_set_width(Cfg),
    localparam int unsigned OffsetWidth = offset_width(Cfg),
    localparam int unsigned ChunkWidth = llc_chunk_width(Cfg),
    localparam int unsigned TagWidth = llc_tag_width(Cfg),
    localparam int unsigned EntryWidth = llc_entry_width(Cfg),
    localparam int unsigned CheckWidth = rl_secded_pkg::secded_check_width(EntryWidth),
    localparam int unsigned CodeWidth = EntryWidth + CheckWidth,
    localparam int unsigned DomainWidth = domain_width(Cfg),
    localparam int unsigned WayWidth = way_width(Cfg)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // A smaller build leaves the upper bits of the shared field types unused
    /* verilator lint_off UNUSEDSIGNAL */

    // Row read (P2)
    input logic       p2_read_i,
    input logic       p2_lookup_i,
    input set_idx_t   p2_set_i,
    input domain_id_t p2_domain_i,

    // Lookup (P4)
    input  logic         p4_lookup_i,
    input  domain_id_t   p4_domain_i,
    input  line_addr_t   p4_addr_i,
    input  column_mask_t p4_columns_i,
    input  mig_op_t      p4_mig_i,
    output logic         p4_hit_o,
    output way_idx_t     p4_hit_way_o,
    output logic         p4_hit_dirty_o,
    output logic         p4_victim_ok_o,
    output way_idx_t     p4_victim_way_o,
    output logic         p4_victim_valid_o,
    output logic         p4_victim_dirty_o,
    output line_addr_t   p4_victim_addr_o,
    output logic         p4_marked_o,
    output mig_row_t     p4_mig_row_o,

    // Write (P5), allowed unless the status turns the pass back
    input pipe_action_t p5_action_i,
    input logic         p5_allow_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output occ_set_t   occ_set_o,
    output err_event_t err_o
);

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [CheckWidth-1:0] check_t;

  typedef struct packed {
    logic                  valid;
    logic                  dirty;
    logic [ChunkWidth-1:0] lchunk;
    logic [TagWidth-1:0]   tag;
  } entry_t;

  // One way as the pipeline carries it: corrected entry, stored check bits, error flags
  typedef struct packed {
    entry_t entry;
    check_t check;
    logic   corrected;
    logic   uncorrectable;
  } way_state_t;

  typedef way_state_t [Ways-1:0] row_state_t;
  typedef logic [Ways-1:0][CodeWidth-1:0] code_row_t;
  typedef logic [Ways-1:0] ways_t;

  // Even-weight syndrome, never taken for a single error
  localparam check_t BadPattern = CheckWidth'(3);

  // Expand a column mask to ways
  function automatic ways_t column_ways(column_mask_t columns);
    ways_t result;
    for (int way = 0; way < Ways; way++) begin
      result[way] = columns[way/Cfg.ColumnWays];
    end
    return result;
  endfunction

  function automatic ways_t way_onehot(way_idx_t way);
    return ways_t'(1) << way[WayWidth-1:0];
  endfunction

  function automatic ways_t lowest(ways_t mask);
    return rl_onehot#(Ways)::lowest(mask);
  endfunction

  function automatic way_idx_t way_index(ways_t onehot);
    return way_idx_t'(rl_onehot#(Ways)::index(onehot));
  endfunction

  // Initialization sweep
  logic init_active;
  set_t init_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active <= 1'b1;
      init_set    <= '0;
    end else if (init_active) begin
      init_set <= init_set + 1'b1;
      if (init_set == set_t'(Cfg.LlcSets - 1)) begin
        init_active <= 1'b0;
      end
    end
  end

  // Stage state
  logic       p3_valid;
  set_t       p3_set;
  logic       p4_valid;
  set_t       p4_set;
  row_state_t p4_row_q;
  logic       p5_lookup;
  logic       p5_same_set;
  set_t       p5_set;
  ways_t      p5_hit_ways;
  ways_t      p5_victim_ways;
  ways_t      p5_mig_way;
  ways_t      p5_mig_ways;
  ways_t      p5_single;
  ways_t      p5_bad;
  logic       mig_row_read;
  logic       mig_move_read;
  logic       mig_move_write;
  logic       mig_row_write;
  ways_t      new_ways;
  ways_t      cleared;
  // Only the kind, target, entry and domain of a migration operation are used here
  /* verilator lint_off UNUSEDSIGNAL */
  mig_op_t    p5_mig;
  /* verilator lint_on UNUSEDSIGNAL */
  row_state_t p5_row;
  ways_t      p5_owned;
  way_idx_t   p5_hit_way;
  way_idx_t   p5_victim_way;
  domain_id_t p5_domain;
  // The tag write takes the chunk offset from the set, not from the address
  /* verilator lint_off UNUSEDSIGNAL */
  line_addr_t p5_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       p6_write;
  set_t       p6_set;
  row_state_t p6_row;
  logic       write_valid;
  row_state_t write_row;

  // Tag RAM
  code_row_t  ram_rdata;
  code_row_t  ram_wdata;

  rl_ram_1r1w #(
      .Depth(Cfg.LlcSets),
      .Width(Ways * CodeWidth)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .re_i   (p2_read_i),
      .raddr_i(p2_set_i[SetWidth-1:0]),
      .rdata_o(ram_rdata),
      .we_i   (write_valid || init_active),
      .waddr_i(init_active ? init_set : p5_set),
      .wdata_i(init_active ? '0 : ram_wdata),
      .wmask_i(1'b1)
  );

  // Correct every way of the row
  row_state_t p3_ram_row;

  for (genvar way = 0; way < Ways; way++) begin : g_decode
    logic [EntryWidth-1:0] corrected;

    rl_secded_dec #(
        .DataWidth(EntryWidth)
    ) u_decode (
        .data_i        (ram_rdata[way][EntryWidth-1:0]),
        .check_i       (ram_rdata[way][EntryWidth+:CheckWidth]),
        .data_o        (corrected),
        .single_error_o(p3_ram_row[way].corrected),
        .double_error_o(p3_ram_row[way].uncorrectable)
    );

    assign p3_ram_row[way].entry = entry_t'(corrected);
    assign p3_ram_row[way].check = ram_rdata[way][EntryWidth+:CheckWidth];
  end

  // Bypass the writes that the RAM read missed
  row_state_t p3_row;
  row_state_t p4_row;

  always_comb begin
    p3_row = p3_ram_row;
    if (p6_write && p6_set == p3_set) begin
      p3_row = p6_row;
    end
    if (write_valid && p5_set == p3_set) begin
      p3_row = write_row;
    end
  end

  // The row carried to P5 takes every write at P5, because the whole row is written back
  always_comb begin
    p4_row = p4_row_q;
    if (write_valid && p5_same_set) begin
      p4_row = write_row;
    end
  end

  // The lookup takes only the migration operation's write at P5. A pass at P5 on this set is of
  // another domain and writes none of the ways that the lookup owns, because the home never
  // issues two passes of one domain in adjacent cycles.
  ways_t      mig_new_ways;
  ways_t      mig_cleared;
  ways_t      mig_scrub;
  row_state_t lookup_row;

  assign mig_new_ways = (p5_same_set && mig_move_write) ? p5_mig_way : '0;
  assign mig_cleared = p5_same_set ? ((mig_move_read ? p5_mig_way : '0)
      | (mig_row_write ? p5_mig_ways : '0)) : '0;
  assign mig_scrub = (p5_same_set && mig_row_read) ? (p5_mig_ways & p5_single & ~p5_bad) : '0;

  always_comb begin
    lookup_row = p4_row_q;
    for (int way = 0; way < Ways; way++) begin
      if (mig_new_ways[way]) begin
        lookup_row[way].entry.valid = p5_mig.entry.valid;
        lookup_row[way].entry.dirty = p5_mig.entry.dirty;
        lookup_row[way].entry.lchunk = p5_mig.entry.lchunk[ChunkWidth-1:0];
        lookup_row[way].entry.tag = p5_mig.entry.tag[TagWidth-1:0];
        lookup_row[way].corrected = 1'b0;
        lookup_row[way].uncorrectable = p5_mig.entry.uncorrectable;
      end else if (mig_cleared[way]) begin
        lookup_row[way] = '0;
      end else if (mig_scrub[way]) begin
        lookup_row[way].corrected = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid  <= 1'b0;
      p4_valid  <= 1'b0;
      p5_lookup <= 1'b0;
      p6_write  <= 1'b0;
    end else begin
      p3_valid  <= p2_read_i;
      p4_valid  <= p3_valid;
      p5_lookup <= p4_valid && p4_lookup_i;
      p6_write  <= write_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    p3_set <= p2_set_i[SetWidth-1:0];
    p4_set <= p3_set;
    p4_row_q <= p3_row;
    p5_same_set <= p4_set == p3_set;
    p6_set <= p5_set;
    p6_row <= write_row;
  end

  // Owner-masked compare on the widened tag
  logic  [   TagWidth-1:0] p4_tag;
  logic  [ ChunkWidth-1:0] p4_lchunk;
  logic  [OffsetWidth-1:0] p4_offset;
  ways_t                   owned;
  ways_t                   entry_valid;
  ways_t                   entry_bad;
  ways_t                   match;
  ways_t                   eligible;
  ways_t                   free;

  assign p4_tag    = p4_addr_i[SetWidth+:TagWidth];
  assign p4_lchunk = p4_addr_i[OffsetWidth+:ChunkWidth];
  assign p4_offset = p4_addr_i[OffsetWidth-1:0];
  assign owned     = column_ways(p4_columns_i);

  // Compare the stored row and the entry that a move writes at P5 side by side, and take the
  // move after the compares
  ways_t stored_match;
  logic  moved_match;

  // The dirty bit, check bits and correction flag take no part in the compare
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic entry_match(way_state_t state, logic [TagWidth-1:0] tag,
                                       logic [ChunkWidth-1:0] lchunk);
    return state.entry.valid && !state.uncorrectable && state.entry.tag == tag
        && state.entry.lchunk == lchunk;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign moved_match = p5_mig.entry.valid && !p5_mig.entry.uncorrectable
      && p5_mig.entry.tag[TagWidth-1:0] == p4_tag
      && p5_mig.entry.lchunk[ChunkWidth-1:0] == p4_lchunk;

  for (genvar way = 0; way < Ways; way++) begin : g_compare
    assign entry_valid[way] = lookup_row[way].entry.valid;
    assign entry_bad[way] = lookup_row[way].uncorrectable;
    assign stored_match[way] = entry_match(p4_row_q[way], p4_tag, p4_lchunk);

    always_comb begin
      match[way] = stored_match[way];
      if (mig_new_ways[way]) begin
        match[way] = moved_match;
      end else if (mig_cleared[way]) begin
        match[way] = 1'b0;
      end
      match[way] = match[way] && owned[way];
    end
  end

  // Victims ignore the write queue and allocations in flight. A queued victim is read through
  // the queue, so the pick depends on the domain's own ways alone.
  assign eligible = owned & ~entry_bad;
  assign free     = eligible & ~entry_valid;

  // Victim pick
  logic      pick_ok;
  way_idx_t  pick_way;
  way_mask_t pick_ways;
  way_mask_t pick_eligible;
  way_mask_t pick_free;

  assign pick_eligible = way_mask_t'(p4_lookup_i ? eligible : '0);
  assign pick_free     = way_mask_t'(p4_lookup_i ? free : '0);

  logic     touch_valid;
  way_idx_t touch_way;
  logic     step_valid;
  logic     repl_init_done;

  rl_repl #(
      .Cfg (Cfg),
      .Sets(Cfg.LlcSets),
      .Ways(Ways)
  ) u_repl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (repl_init_done),
      .rd_valid_i     (p2_lookup_i),
      .rd_set_i       (p2_set_i),
      .rd_domain_i    (p2_domain_i),
      .pick_eligible_i(pick_eligible),
      .pick_free_i    (pick_free),
      .victim_ok_o    (pick_ok),
      .victim_way_o   (pick_way),
      .victim_ways_o  (pick_ways),
      .touch_valid_i  (touch_valid),
      .touch_way_i    (touch_way),
      .step_valid_i   (step_valid),
      .step_domain_i  (p5_domain)
  );

  assign init_done_o = !init_active && repl_init_done;

  // Uncorrectable marks of a domain and chunk offset
  logic       [Cfg.NumDomains-1:0][Cfg.BlockSets-1:0] mark_q;
  logic                                               mark_set;
  logic       [   OffsetWidth-1:0]                    mark_offset;
  domain_id_t                                         mark_domain;
  logic                                               mark_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else begin
      if (mark_clear) begin
        mark_q[p5_mig.domain[DomainWidth-1:0]] <= '0;
      end
      if (mark_set) begin
        mark_q[mark_domain[DomainWidth-1:0]][mark_offset] <= 1'b1;
      end
    end
  end

  // Lookup results, selected with one-hot ways
  way_idx_t hit_way;
  way_idx_t victim_way;
  ways_t    hit_ways;
  ways_t    victim_ways;
  ways_t    entry_dirty;
  entry_t   victim_entry;

  assign hit_ways = (match == '0) ? ways_t'(1) : lowest(match);
  assign hit_way = way_index(hit_ways);
  assign victim_ways = pick_ways[Ways-1:0];
  assign victim_way = pick_way;

  always_comb begin
    victim_entry = '0;
    for (int way = 0; way < Ways; way++) begin
      entry_dirty[way] = lookup_row[way].entry.dirty;
      victim_entry |= victim_ways[way] ? lookup_row[way].entry : '0;
    end
  end

  assign p4_hit_o = p4_lookup_i && |match;
  assign p4_hit_way_o = hit_way;
  assign p4_hit_dirty_o = |(hit_ways & entry_dirty);
  assign p4_victim_ok_o = pick_ok;
  assign p4_victim_way_o = victim_way;
  assign p4_victim_valid_o = |(victim_ways & entry_valid);
  assign p4_victim_dirty_o = |(victim_ways & entry_dirty);
  assign p4_victim_addr_o = line_addr_t'({victim_entry.tag, victim_entry.lchunk, p4_offset});

  // Read the mark at P3 with the changes that P5 makes in the same cycle, and take the mark that
  // P5 sets in the next cycle at P4
  logic [DomainWidth-1:0] p3_domain;
  logic                   p3_marked;
  logic                   p4_marked_q;

  always_ff @(posedge clk_i) begin
    p3_domain   <= p2_domain_i[DomainWidth-1:0];
    p4_marked_q <= p3_marked;
  end

  assign p3_marked = (mark_q[p3_domain][p3_set[OffsetWidth-1:0]]
      && !(mark_clear && p5_mig.domain[DomainWidth-1:0] == p3_domain))
      || (mark_set && mark_domain[DomainWidth-1:0] == p3_domain
          && mark_offset == p3_set[OffsetWidth-1:0]);

  assign p4_marked_o = p4_lookup_i && (p4_marked_q
      || |(owned & entry_bad)
      || (mark_set && mark_domain == p4_domain_i && mark_offset == p4_offset));

  // Row for the migration engine
  always_comb begin
    p4_mig_row_o = '0;
    for (int way = 0; way < Ways; way++) begin
      p4_mig_row_o[way].valid         = p4_row[way].entry.valid && !p4_row[way].uncorrectable;
      p4_mig_row_o[way].dirty         = p4_row[way].entry.dirty;
      p4_mig_row_o[way].uncorrectable = p4_row[way].uncorrectable;
      p4_mig_row_o[way].lchunk        = chunk_idx_t'(p4_row[way].entry.lchunk);
      p4_mig_row_o[way].tag           = tag_t'(p4_row[way].entry.tag);
    end
  end

  // Carry the lookup to P5. The error flags come from the carried row, which a row read needs.
  ways_t row_single;
  ways_t row_bad;

  for (genvar way = 0; way < Ways; way++) begin : g_carry
    assign row_single[way] = p4_row[way].corrected;
    assign row_bad[way] = p4_row[way].uncorrectable;
  end

  ways_t p4_mig_ways;

  assign p4_mig_ways = p4_mig_i.way_mask[Ways-1:0];

  // Decode the migration operation and find the row writes a stage early
  logic  p4_mig_llc;
  ways_t p4_watched;
  logic  p5_scrub_any;
  logic  p5_clear_any;

  assign p4_mig_llc = p4_valid && p4_mig_i.valid && !p4_mig_i.sf;
  assign p4_watched = (p4_valid && p4_lookup_i) ? owned
      : ((p4_mig_llc && p4_mig_i.kind == MigRowRead) ? p4_mig_ways : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mig_row_read   <= 1'b0;
      mig_move_read  <= 1'b0;
      mig_move_write <= 1'b0;
      mig_row_write  <= 1'b0;
      p5_scrub_any   <= 1'b0;
      p5_clear_any   <= 1'b0;
    end else begin
      mig_row_read   <= p4_mig_llc && p4_mig_i.kind == MigRowRead;
      mig_move_read  <= p4_mig_llc && p4_mig_i.kind == MigMoveRead;
      mig_move_write <= p4_mig_llc && p4_mig_i.kind == MigMoveWrite;
      mig_row_write  <= p4_mig_llc && p4_mig_i.kind == MigRowWrite;
      p5_scrub_any   <= |(p4_watched & row_single & ~row_bad);
      p5_clear_any   <= p4_mig_llc && p4_mig_i.kind == MigRowWrite && |p4_mig_ways;
    end
  end

  always_ff @(posedge clk_i) begin
    p5_set         <= p4_set;
    p5_row         <= p4_row;
    p5_owned       <= p4_lookup_i ? owned : '0;
    p5_hit_way     <= hit_way;
    p5_victim_way  <= victim_way;
    p5_hit_ways    <= hit_ways;
    p5_victim_ways <= victim_ways;
    p5_mig_way     <= way_onehot(p4_mig_i.way);
    p5_domain      <= p4_domain_i;
    p5_addr        <= p4_addr_i;
    p5_mig         <= p4_mig_i;
    p5_mig_ways    <= p4_mig_ways;
    p5_single      <= row_single;
    p5_bad         <= row_bad;
  end

  // Ways written at P5
  ways_t    watched;
  ways_t    scrub;
  way_idx_t tag_way;
  logic     tag_write;
  logic     tag_victim;
  entry_t   new_entry;
  logic     new_bad;
  logic     alloc;

  // Errors count in the ways of the pass's own domain, or of the migrated blocks
  assign watched = p5_lookup ? p5_owned : (mig_row_read ? p5_mig_ways : '0);

  // A pass that may not write leaves its corrected ways for the next lookup
  assign scrub = watched & p5_single & ~p5_bad & ((p5_lookup && !p5_allow_i) ? '0 : '1);

  assign tag_victim = p5_action_i.llc_way_sel == WaySelVictim;
  assign tag_way = tag_victim ? p5_victim_way : p5_hit_way;
  assign tag_write = p5_lookup && p5_allow_i && p5_action_i.llc_tag_we;

  // Build the written ways from the one-hot ways carried from P4
  always_comb begin
    new_ways  = '0;
    cleared   = '0;
    new_entry = '0;
    new_bad   = 1'b0;
    alloc     = 1'b0;
    if (tag_write) begin
      new_ways = tag_victim ? p5_victim_ways : p5_hit_ways;
      new_entry.valid = p5_action_i.llc_new_valid;
      new_entry.dirty = p5_action_i.llc_new_dirty;
      new_entry.lchunk = p5_addr[OffsetWidth+:ChunkWidth];
      new_entry.tag = p5_addr[SetWidth+:TagWidth];
      alloc = p5_action_i.llc_new_valid && tag_victim;
    end
    if (mig_move_write) begin
      new_ways = new_ways | p5_mig_way;
      new_entry.valid = p5_mig.entry.valid;
      new_entry.dirty = p5_mig.entry.dirty;
      new_entry.lchunk = p5_mig.entry.lchunk[ChunkWidth-1:0];
      new_entry.tag = p5_mig.entry.tag[TagWidth-1:0];
      new_bad = p5_mig.entry.uncorrectable;
    end
    if (mig_move_read) begin
      cleared = p5_mig_way;
    end
    if (mig_row_write) begin
      cleared = p5_mig_ways;
    end
  end

  // Form the written row
  row_state_t write_base;
  check_t [Ways-1:0] written_check;
  ways_t reencode;

  always_comb begin
    write_base = p5_row;
    for (int way = 0; way < Ways; way++) begin
      if (new_ways[way]) begin
        write_base[way].entry = new_entry;
        write_base[way].corrected = 1'b0;
        write_base[way].uncorrectable = new_bad;
      end else if (cleared[way]) begin
        write_base[way].entry = '0;
        write_base[way].corrected = 1'b0;
        write_base[way].uncorrectable = 1'b0;
      end else if (scrub[way]) begin
        write_base[way].corrected = 1'b0;
      end
    end
  end

  // Encode the changed ways and keep the stored code of the others
  assign reencode = new_ways | cleared | scrub;

  for (genvar way = 0; way < Ways; way++) begin : g_encode
    check_t check;

    rl_secded_enc #(
        .DataWidth(EntryWidth)
    ) u_encode (
        .data_i (write_base[way].entry),
        .check_o(check)
    );

    assign written_check[way] = reencode[way]
        ? (write_base[way].uncorrectable ? (check ^ BadPattern) : check) : p5_row[way].check;
    assign ram_wdata[way] = {written_check[way], write_base[way].entry};
  end

  // The bypass copy carries the check bits that the RAM will hold
  always_comb begin
    write_row = write_base;
    for (int way = 0; way < Ways; way++) begin
      write_row[way].check = written_check[way];
    end
  end

  // A tag write and a move always name a way, and the row writes are known from P4
  assign write_valid = tag_write || mig_move_write || mig_move_read || p5_clear_any
      || (p5_scrub_any && !(p5_lookup && !p5_allow_i));

  // Replacement updates
  assign touch_valid = p5_lookup && p5_allow_i && p5_action_i.llc_touch;
  assign touch_way = tag_way;
  assign step_valid = p5_lookup && p5_allow_i && p5_action_i.llc_lfsr_step;

  // Marks
  ways_t p5_bad_watched;

  assign p5_bad_watched = watched & p5_bad;
  assign mark_set       = |p5_bad_watched;
  assign mark_domain    = p5_lookup ? p5_domain : p5_mig.domain;
  assign mark_offset    = p5_set[OffsetWidth-1:0];
  assign mark_clear     = p5_mig.valid && p5_mig.kind == MigDomainClear;

  // Occupancy of the block that receives a line
  always_comb begin
    occ_set_o = '0;
    if (alloc || (mig_move_write && p5_mig.entry.valid)) begin
      occ_set_o.valid        = 1'b1;
      occ_set_o.block.sf     = 1'b0;
      occ_set_o.block.pchunk = chunk_idx_t'(p5_set[SetWidth-1:OffsetWidth]);
      occ_set_o.block.column = column_idx_t'(way_index(new_ways) >> $clog2(Cfg.ColumnWays));
    end
  end

  // Error event, uncorrectable first
  ways_t p5_single_watched;
  ways_t report;

  assign p5_single_watched = watched & p5_single & ~p5_bad;
  assign report = (|p5_bad_watched) ? lowest(p5_bad_watched) : lowest(p5_single_watched);

  // Log a corrected entry of a lookup with its own line. An uncorrectable entry's line is
  // unknown, and the looking-up request may be after another line, so it logs zero.
  way_idx_t   report_way;
  line_addr_t report_addr;

  assign report_way = way_index(report);
  assign report_addr = line_addr_t'({
    p5_row[report_way[WayWidth-1:0]].entry.tag,
    p5_row[report_way[WayWidth-1:0]].entry.lchunk,
    p5_set[OffsetWidth-1:0]
  });

  always_comb begin
    err_o        = '0;
    err_o.valid  = |p5_bad_watched || |p5_single_watched;
    err_o.kind   = (|p5_bad_watched) ? ErrTagUncorrected : ErrTagCorrected;
    err_o.domain = mark_domain;
    err_o.set    = set_idx_t'(p5_set);
    err_o.way    = report_way;
    err_o.addr   = (p5_lookup && !(|p5_bad_watched)) ? report_addr : '0;
  end

`ifndef SYNTHESIS
  // The reset only disables these assertions, so its synchronous use is intended
  // verilator lint_off SYNCASYNCNET

  // The row writes found at P4 are the ones that P5 makes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(p5_lookup && !p5_allow_i) |-> p5_scrub_any == (scrub != '0))
  else $error("rl_tag_pipe_llc: early scrub flag differs");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p5_clear_any == (mig_row_write && p5_mig_ways != '0))
  else $error("rl_tag_pipe_llc: early clear flag differs");

  // The pass at P5 writes no way that the lookup at P4 owns on the same set
  ways_t pass_ways;

  assign pass_ways = p5_lookup ? (new_ways | scrub) : '0;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p4_valid && p4_lookup_i && p5_same_set |-> (pass_ways & owned) == '0)
  else $error("rl_tag_pipe_llc: pass at P5 writes a way that the lookup at P4 owns");

  // The lookup sees the carried row in every way that it owns, check bits aside
  ways_t lookup_differs;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      lookup_differs[way] = owned[way] && ((lookup_row[way].entry != p4_row[way].entry)
          || (lookup_row[way].corrected != p4_row[way].corrected)
          || (lookup_row[way].uncorrectable != p4_row[way].uncorrectable));
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p4_valid && p4_lookup_i |-> lookup_differs == '0)
  else $error("rl_tag_pipe_llc: lookup row differs from the carried row in an owned way");

  // The mark read at P3 is the one that the table holds at P4
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p4_valid && p4_lookup_i |-> p4_marked_q == mark_q[p4_domain_i[DomainWidth-1:0]][p4_offset])
  else $error("rl_tag_pipe_llc: mark read at P3 differs from the mark at P4");

  // One tag write a way
  assert property (@(posedge clk_i) disable iff (!rst_ni) (new_ways & cleared) == '0)
  else $error("rl_tag_pipe_llc: way both written and cleared");

  // A lookup hits at most one way
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(match & {Ways{p4_lookup_i}}))
  else $error("rl_tag_pipe_llc: two ways hit");

  // An allocation takes an eligible way
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p5_lookup && p5_allow_i && p5_action_i.llc_tag_we && p5_action_i.llc_way_sel == WaySelVictim
      |-> p5_owned[p5_victim_way[WayWidth-1:0]])
  else $error("rl_tag_pipe_llc: allocation outside the owned columns");

  // No access before the sweep ends
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_active |-> !p2_read_i)
  else $error("rl_tag_pipe_llc: read during the initialization sweep");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
