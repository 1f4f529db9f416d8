// Snoop filter array

module rl_snoop_filter
  import rl_pkg::*;
  import rl_onehot_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Shared field types are sized for the large build, and the operations carry fields that
    // belong to other units
    /* verilator lint_off UNUSEDSIGNAL */

    // Row read
    input logic       p2_valid_i,
    input set_idx_t   p2_set_i,
    input domain_id_t p2_domain_i,
    input logic       p2_mig_row_read_i,

    // Translation
    input xlate_res_t p3_res_i,

    // Lookup
    input  pipe_op_t   p4_op_i,
    input  mig_op_t    p4_mig_op_i,
    output logic       p4_hit_o,
    output way_idx_t   p4_hit_way_o,
    output logic       p4_hit_excl_o,
    output sharers_t   p4_hit_sharers_o,
    output logic       p4_victim_ok_o,
    output way_idx_t   p4_victim_way_o,
    output logic       p4_victim_valid_o,
    output logic       p4_victim_excl_o,
    output line_addr_t p4_victim_addr_o,
    output sharers_t   p4_victim_sharers_o,
    output logic       p4_marked_o,
    output logic       mig_row_valid_o,
    output mig_row_t   mig_row_o,

    // Active trackers and their lines
    input logic       [Cfg.NumTrackers-1:0] tracker_active_i,
    input line_addr_t [Cfg.NumTrackers-1:0] tracker_addr_i,

    // Write
    input  pipe_op_t     p5_op_i,
    input  pipe_action_t p5_action_i,
    input  logic         p5_allow_i,
    input  mig_op_t      p5_mig_op_i,
    input  mig_row_t     p5_mig_row_i,
    output logic         binv_push_valid_o,
    output binv_push_t   binv_push_o,
    output occ_set_t     sf_occ_set_o,
    output err_event_t   err_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Sets = Cfg.SfSets;
  localparam int unsigned Ways = Cfg.SfWays;
  localparam int unsigned Cores = Cfg.NumCores;
  localparam int unsigned SetWidth = sf_set_width(Cfg);
  localparam int unsigned OffsetWidth = offset_width(Cfg);
  localparam int unsigned ChunkWidth = sf_chunk_width(Cfg);
  localparam int unsigned TagWidth = sf_tag_width(Cfg);
  localparam int unsigned ColumnWays = Cfg.ColumnWays;
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned DomainWidth = domain_width(Cfg);
  localparam int unsigned EntryWidth = sf_entry_width(Cfg);
  localparam int unsigned CheckWidth = rl_secded_pkg::secded_check_width(EntryWidth);
  localparam int unsigned StoredWidth = EntryWidth + CheckWidth;
  localparam int unsigned Trackers = Cfg.NumTrackers;

  typedef struct packed {
    logic                  valid;
    logic                  excl;
    logic [Cores-1:0]      sharers;
    logic [ChunkWidth-1:0] lchunk;
    logic [TagWidth-1:0]   tag;
  } entry_t;

  typedef struct packed {
    logic [CheckWidth-1:0] check;
    entry_t                entry;
  } stored_t;

  typedef entry_t [Ways-1:0] row_t;
  typedef logic [Ways-1:0] ways_t;

  // A write of one cycle as the bypass sees it
  typedef struct packed {
    logic                valid;
    logic [SetWidth-1:0] set;
    ways_t               mask;
    ways_t               bad;
    row_t                entries;
  } write_t;

  // Two flipped check bits make a syndrome that no single error gives
  localparam logic [CheckWidth-1:0] BadCheckPattern = CheckWidth'(2'b11);

  // Each function below reads only some fields of its arguments
  /* verilator lint_off UNUSEDSIGNAL */

  // Replace the ways that a write covers
  function automatic row_t apply_write(row_t row, logic [SetWidth-1:0] set, write_t write);
    row_t result;
    result = row;
    if (write.valid && (write.set == set)) begin
      for (int way = 0; way < Ways; way++) begin
        if (write.mask[way]) begin
          result[way] = write.entries[way];
        end
      end
    end
    return result;
  endfunction

  function automatic ways_t covered_ways(logic [SetWidth-1:0] set, write_t write);
    return (write.valid && (write.set == set)) ? write.mask : '0;
  endfunction

  function automatic ways_t apply_bad(ways_t bad, logic [SetWidth-1:0] set, write_t write);
    ways_t covered;
    covered = covered_ways(set, write);
    return (bad & ~covered) | (covered & write.bad);
  endfunction

  // Narrow an entry of the migration engine to this array
  function automatic entry_t from_mig_entry(mig_entry_t entry);
    entry_t result;
    result.valid   = entry.valid;
    result.excl    = entry.excl;
    result.sharers = entry.sharers[Cores-1:0];
    result.lchunk  = entry.lchunk[ChunkWidth-1:0];
    result.tag     = TagWidth'(entry.tag);
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------

  logic                sweep_active_q;
  logic [SetWidth-1:0] sweep_set_q;
  logic                repl_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_set_q    <= '0;
    end else if (sweep_active_q) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_set_q == SetWidth'(Sets - 1)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweep_active_q && repl_init_done;

  // ---------------------------------------------------------------------------
  // P2 read and P3 correction
  // ---------------------------------------------------------------------------

  logic   [Ways*StoredWidth-1:0] ram_rdata;
  logic   [Ways*StoredWidth-1:0] ram_wdata;
  ways_t                         ram_wmask;
  logic                          ram_we;
  logic   [        SetWidth-1:0] ram_waddr;

  logic                          p3_valid_q;
  logic                          p3_row_read_q;
  logic   [        SetWidth-1:0] p3_set_q;
  write_t                        write_now;
  write_t                        write_last_q;
  logic                          row_write;
  logic                          fix_write;
  ways_t                         p5_fix_ways_q;
  entry_t                        p5_fix_entry_q;
  ways_t                         write_mask;
  ways_t                         write_bad;
  row_t                          write_entries;
  ways_t                         pass_mask;
  ways_t                         mig_bad;
  row_t                          pass_entries;

  rl_ram_1r1w #(
      .Depth(Sets),
      .Width(Ways * StoredWidth),
      .MaskWidth(Ways)
  ) u_array (
      .clk_i  (clk_i),
      .re_i   (p2_valid_i || p2_mig_row_read_i),
      .raddr_i(p2_set_i[SetWidth-1:0]),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .wmask_i(ram_wmask),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q    <= 1'b0;
      p3_row_read_q <= 1'b0;
    end else begin
      p3_valid_q    <= p2_valid_i;
      p3_row_read_q <= p2_mig_row_read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    p3_set_q <= p2_set_i[SetWidth-1:0];
  end

  // Correct every way
  row_t  p3_ram_row;
  ways_t p3_single;
  ways_t p3_double;

  for (genvar way = 0; way < Ways; way++) begin : g_correct
    stored_t stored;

    assign stored = stored_t'(ram_rdata[way*StoredWidth+:StoredWidth]);

    rl_secded_dec #(
        .DataWidth(EntryWidth)
    ) u_decode (
        .data_i        (stored.entry),
        .check_i       (stored.check),
        .data_o        (p3_ram_row[way]),
        .single_error_o(p3_single[way]),
        .double_error_o(p3_double[way])
    );
  end

  // Take the writes of the two older passes that the read missed
  row_t  p3_row;
  ways_t p3_covered;
  ways_t p3_bad;

  assign p3_row = apply_write(apply_write(p3_ram_row, p3_set_q, write_last_q), p3_set_q, write_now);
  assign p3_covered = covered_ways(p3_set_q, write_last_q) | covered_ways(p3_set_q, write_now);
  assign p3_bad = apply_bad(apply_bad(p3_double, p3_set_q, write_last_q), p3_set_q, write_now);

  // Spread the owned columns over their ways
  ways_t p3_owned;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      p3_owned[way] = p3_res_i.sf_columns[way/ColumnWays];
    end
  end

  // A migration row write at P5 replaces the ways of its mask when this lookup is at P4. Its
  // row is known a stage early, because the window unit holds it steady from P4 to P5, so the
  // lookup's row takes it here and P4 starts from registers.
  logic  p3_row_write;
  ways_t p3_mig_ways;
  ways_t p3_mig_bad;
  row_t  p3_lookup_row;

  assign p3_row_write = p4_mig_op_i.valid && (p4_mig_op_i.kind == MigRowWrite) &&
      p4_mig_op_i.sf && (p4_mig_op_i.set[SetWidth-1:0] == p3_set_q);
  assign p3_mig_ways = p3_row_write ? p4_mig_op_i.way_mask[Ways-1:0] : '0;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      p3_lookup_row[way] = p3_mig_ways[way] ? from_mig_entry(p5_mig_row_i[way]) : p3_row[way];
      p3_mig_bad[way] = p5_mig_row_i[way].uncorrectable;
    end
  end

  // ---------------------------------------------------------------------------
  // P4 compare and victim
  // ---------------------------------------------------------------------------

  logic                 p4_valid_q;
  logic                 p4_row_read_q;
  logic  [SetWidth-1:0] p4_set_q;
  row_t                 p4_row_q;
  ways_t                p4_owned_q;
  ways_t                p4_single_q;
  ways_t                p4_double_q;
  ways_t                p4_bad_q;
  ways_t                p4_mig_covered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q       <= 1'b0;
      p4_row_read_q    <= 1'b0;
      p4_mig_covered_q <= '0;
    end else begin
      p4_valid_q       <= p3_valid_q;
      p4_row_read_q    <= p3_row_read_q;
      p4_mig_covered_q <= p3_mig_ways;
    end
  end

  // Compare the set of the write at P5 with the set at P4 a cycle early
  logic p5_same_set_q;

  always_ff @(posedge clk_i) begin
    p4_set_q    <= p3_set_q;
    p5_same_set_q <= p4_set_q == p3_set_q;
    p4_row_q    <= p3_lookup_row;
    p4_owned_q  <= p3_owned;
    p4_single_q <= p3_single & ~p3_covered & ~p3_mig_ways;
    p4_double_q <= p3_double & ~p3_covered & ~p3_mig_ways;
    p4_bad_q    <= (p3_bad & ~p3_mig_ways) | (p3_mig_ways & p3_mig_bad);
  end

  // The lookup takes no write of the pass now at P5, which is of another domain and writes none
  // of the ways that the lookup owns, because the home never issues two passes of one domain in
  // adjacent cycles. The migration row write now at P5 is already in the registered row, and a
  // pass and a row write never meet at P5.
  row_t                    p4_lookup_row;
  ways_t                   p4_lookup_bad;
  ways_t                   p4_lookup_broken;
  logic  [   TagWidth-1:0] p4_tag;
  logic  [ ChunkWidth-1:0] p4_lchunk;
  logic  [OffsetWidth-1:0] p4_offset;

  assign p4_lookup_row = p4_row_q;
  assign p4_lookup_bad = p4_bad_q;
  assign p4_tag = p4_op_i.addr[SetWidth+:TagWidth];
  assign p4_lchunk = p4_op_i.addr[OffsetWidth+:ChunkWidth];
  assign p4_offset = p4_set_q[OffsetWidth-1:0];
  assign p4_lookup_broken = p4_double_q & p4_owned_q & {Ways{p4_valid_q}};

  // The row read of a migration takes the pass at P5 as well, since a flush sweeps open blocks
  row_t  p4_row;
  ways_t p4_pass_covered;
  ways_t p4_covered;
  ways_t p4_bad;
  ways_t p4_scope;
  ways_t p4_fixable;
  ways_t p4_broken;

  assign p4_pass_covered = (!sweep_active_q && p5_same_set_q) ? pass_mask : '0;
  assign p4_covered = p4_mig_covered_q | p4_pass_covered;
  assign p4_bad = p4_lookup_bad & ~p4_pass_covered;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      p4_row[way] = p4_pass_covered[way] ? pass_entries[way] : p4_lookup_row[way];
    end
  end

  // A row read looks for errors in the migrating domain's ways, a lookup in its owned ways
  assign p4_scope   = p4_row_read_q ? p4_mig_op_i.way_mask[Ways-1:0] : p4_owned_q;
  assign p4_fixable = p4_single_q & ~p4_covered & p4_scope & {Ways{p4_valid_q || p4_row_read_q}};
  assign p4_broken  = p4_double_q & ~p4_covered & p4_scope & {Ways{p4_valid_q || p4_row_read_q}};

  // Compare the owned ways
  ways_t p4_match;
  ways_t p4_eligible;
  ways_t p4_free;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      p4_match[way] = p4_owned_q[way] && !p4_lookup_bad[way] && p4_lookup_row[way].valid &&
          (p4_lookup_row[way].tag == p4_tag) && (p4_lookup_row[way].lchunk == p4_lchunk);
      p4_eligible[way] = p4_owned_q[way] && !p4_lookup_bad[way];
      p4_free[way] = p4_eligible[way] && !p4_lookup_row[way].valid;
    end
  end

  logic [WayWidth-1:0] hit_way;

  always_comb begin
    hit_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (p4_match[way]) begin
        hit_way = WayWidth'(way);
      end
    end
  end

  // Select the hit entry with the match vector itself, which has at most one bit set
  logic             hit_excl;
  logic [Cores-1:0] hit_sharers;

  always_comb begin
    hit_excl    = 1'b0;
    hit_sharers = '0;
    for (int way = 0; way < Ways; way++) begin
      hit_excl |= p4_match[way] && p4_lookup_row[way].excl;
      hit_sharers |= p4_lookup_row[way].sharers & {Cores{p4_match[way]}};
    end
  end

  assign p4_hit_o = p4_valid_q && (p4_match != '0);
  assign p4_hit_way_o = way_idx_t'(hit_way);
  assign p4_hit_excl_o = hit_excl;
  assign p4_hit_sharers_o = sharers_t'(hit_sharers);

  // Pick the victim with the filter's own replacement state
  logic      victim_ok;
  way_idx_t  victim_way;
  way_mask_t victim_mask;
  logic      repl_touch;
  way_idx_t  repl_touch_way;
  logic      repl_step;

  rl_repl #(
      .Cfg (Cfg),
      .Sets(Sets),
      .Ways(Ways)
  ) u_repl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (repl_init_done),
      .rd_valid_i     (p2_valid_i),
      .rd_set_i       (p2_set_i),
      .rd_domain_i    (p2_domain_i),
      .pick_eligible_i(way_mask_t'(p4_eligible)),
      .pick_free_i    (way_mask_t'(p4_free)),
      .victim_ok_o    (victim_ok),
      .victim_way_o   (victim_way),
      .victim_ways_o  (victim_mask),
      .touch_valid_i  (repl_touch),
      .touch_way_i    (repl_touch_way),
      .step_valid_i   (repl_step),
      .step_domain_i  (p5_op_i.domain)
  );

  ways_t  victim_ways;
  entry_t p4_victim;

  assign victim_ways = victim_mask[Ways-1:0];

  always_comb begin
    p4_victim = '0;
    for (int way = 0; way < Ways; way++) begin
      p4_victim |= victim_ways[way] ? p4_lookup_row[way] : '0;
    end
  end

  // Compare every way of the lookup row with the active trackers beside the pick, which only
  // selects the answer. The row takes no write of the pass at P5, so the compare starts from
  // registers.
  logic  [Ways-1:0][Trackers-1:0] way_trackers;
  ways_t                          busy_ways;
  logic                           victim_busy;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      for (int tracker = 0; tracker < Trackers; tracker++) begin
        way_trackers[way][tracker] = tracker_active_i[tracker] && (tracker_addr_i[tracker] ==
            line_addr_t'({p4_lookup_row[way].tag, p4_lookup_row[way].lchunk, p4_offset}));
      end
      busy_ways[way] = p4_lookup_row[way].valid && (way_trackers[way] != '0);
    end
  end

  assign victim_busy = |(victim_ways & busy_ways);

  // Refuse a valid victim whose line has an active tracker, so that no shared entry waits for one
  assign p4_victim_ok_o = p4_valid_q && victim_ok && !victim_busy;
  assign p4_victim_way_o = victim_way;
  assign p4_victim_valid_o = p4_victim.valid;
  assign p4_victim_excl_o = p4_victim.excl;
  assign p4_victim_addr_o = line_addr_t'({p4_victim.tag, p4_victim.lchunk, p4_offset});
  assign p4_victim_sharers_o = sharers_t'(p4_victim.sharers);

  // Uncorrectable marks of each domain and chunk offset
  logic       [Cfg.BlockSets-1:0] mark_q       [Cfg.NumDomains];
  domain_id_t                     mark_domain;
  logic                           mark_set;
  logic                           mark_clear;
  logic                           mark_cleared;

  assign mark_domain = p4_row_read_q ? p4_mig_op_i.domain : p4_op_i.domain;
  assign mark_set = p4_broken != '0;
  assign mark_clear = p5_mig_op_i.valid && (p5_mig_op_i.kind == MigDomainClear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int domain = 0; domain < Cfg.NumDomains; domain++) begin
        mark_q[domain] <= '0;
      end
    end else begin
      if (mark_clear) begin
        mark_q[p5_mig_op_i.domain[DomainWidth-1:0]] <= '0;
      end
      if (mark_set) begin
        mark_q[mark_domain[DomainWidth-1:0]][p4_offset] <= 1'b1;
      end
    end
  end

  // Read the mark at P3 with the changes that P4 and P5 make in the same cycle. A clear at P5
  // in the next cycle still comes before the lookup at P4.
  logic [DomainWidth-1:0] p3_domain_q;
  logic                   p3_marked;
  logic                   p4_marked_q;

  always_ff @(posedge clk_i) begin
    p3_domain_q <= p2_domain_i[DomainWidth-1:0];
    p4_marked_q <= p3_marked;
  end

  assign p3_marked = (mark_q[p3_domain_q][p3_set_q[OffsetWidth-1:0]]
      && !(mark_clear && p5_mig_op_i.domain[DomainWidth-1:0] == p3_domain_q))
      || (mark_set && mark_domain[DomainWidth-1:0] == p3_domain_q
          && p4_offset == p3_set_q[OffsetWidth-1:0]);
  assign mark_cleared = mark_clear &&
      (p5_mig_op_i.domain[DomainWidth-1:0] == p4_op_i.domain[DomainWidth-1:0]);
  assign p4_marked_o = p4_valid_q && ((p4_marked_q && !mark_cleared) || (p4_lookup_broken != '0));

  // Hand the corrected row to the migration engine
  always_comb begin
    mig_row_o = '0;
    for (int way = 0; way < Ways; way++) begin
      mig_row_o[way] = '{
          valid: p4_row[way].valid,
          dirty: 1'b0,
          excl: p4_row[way].excl,
          uncorrectable: p4_bad[way],
          sharers: sharers_t'(p4_row[way].sharers),
          lchunk: chunk_idx_t'(p4_row[way].lchunk),
          tag: tag_t'(p4_row[way].tag)
      };
    end
  end

  assign mig_row_valid_o = p4_row_read_q;

  // Choose the way to correct and the ways to report. A lookup corrects a way of its own, which
  // the pass at P5 never writes, so the corrected entry and its line take no part of that write.
  ways_t                p4_lookup_fixable;
  logic  [WayWidth-1:0] fix_way;
  logic  [WayWidth-1:0] report_way;
  logic  [WayWidth-1:0] broken_way;

  assign p4_lookup_fixable = p4_single_q & p4_owned_q & {Ways{p4_valid_q}};

  always_comb begin
    fix_way    = '0;
    report_way = '0;
    broken_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (p4_lookup_fixable[way]) begin
        fix_way = WayWidth'(way);
      end
      if (p4_fixable[way]) begin
        report_way = WayWidth'(way);
      end
      if (p4_broken[way]) begin
        broken_way = WayWidth'(way);
      end
    end
  end

  // Log a lookup's corrected entry with its own line, as the LLC does. An uncorrectable entry's
  // line is unknown, and a window row read logs none.
  line_addr_t broken_addr;
  line_addr_t fix_addr;

  assign broken_addr = '0;
  assign fix_addr = p4_row_read_q ? '0
      : {p4_lookup_row[fix_way].tag, p4_lookup_row[fix_way].lchunk, p4_offset};

  // ---------------------------------------------------------------------------
  // P5 write
  // ---------------------------------------------------------------------------

  logic                      p5_valid_q;
  logic       [SetWidth-1:0] p5_set_q;
  logic       [WayWidth-1:0] p5_hit_way_q;
  logic       [WayWidth-1:0] p5_victim_way_q;
  logic                      p5_victim_valid_q;
  logic       [   Cores-1:0] p5_victim_sharers_q;
  line_addr_t                p5_victim_addr_q;
  logic                      p5_fix_valid_q;
  logic                      p5_fix_hit_q;
  logic                      p5_fix_victim_q;
  ways_t                     p5_hit_ways_q;
  ways_t                     p5_victim_ways_q;
  err_event_t                p5_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_valid_q     <= 1'b0;
      p5_fix_valid_q <= 1'b0;
      row_write      <= 1'b0;
      p5_err_q       <= '0;
    end else begin
      p5_valid_q     <= p4_valid_q;
      p5_fix_valid_q <= p4_lookup_fixable != '0;
      row_write      <= p4_mig_op_i.valid && (p4_mig_op_i.kind == MigRowWrite) && p4_mig_op_i.sf;
      p5_err_q       <= '0;
      if (p4_broken != '0) begin
        p5_err_q <= '{
            valid: 1'b1,
            kind: ErrSfUncorrected,
            domain: mark_domain,
            set: set_idx_t'(p4_set_q),
            way: way_idx_t'(broken_way),
            addr: broken_addr
        };
      end else if (p4_fixable != '0) begin
        p5_err_q <= '{
            valid: 1'b1,
            kind: ErrSfCorrected,
            domain: mark_domain,
            set: set_idx_t'(p4_set_q),
            way: way_idx_t'(report_way),
            addr: fix_addr
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    p5_set_q            <= p4_set_q;
    p5_hit_way_q        <= hit_way;
    p5_victim_way_q     <= victim_way[WayWidth-1:0];
    p5_victim_valid_q   <= p4_victim.valid;
    p5_victim_sharers_q <= p4_victim.sharers;
    p5_victim_addr_q    <= p4_victim_addr_o;
    p5_fix_entry_q      <= p4_lookup_row[fix_way];
    p5_fix_hit_q        <= fix_way == hit_way;
    p5_fix_victim_q     <= fix_way == victim_way[WayWidth-1:0];
    p5_hit_ways_q       <= ways_t'(1) << hit_way;
    p5_victim_ways_q    <= victim_ways;
    p5_fix_ways_q       <= ways_t'(1) << fix_way;
  end

  assign err_o = p5_err_q;

  // Decide what the pass writes, with the ways carried one-hot from P4
  logic                  allowed;
  logic                  entry_write;
  logic                  entry_hit;
  logic   [WayWidth-1:0] entry_way;
  ways_t                 entry_ways;
  entry_t                new_entry;
  logic   [SetWidth-1:0] write_set;

  assign allowed = p5_allow_i;
  assign entry_hit = p5_action_i.sf_way_sel == WaySelHit;
  assign entry_way = entry_hit ? p5_hit_way_q : p5_victim_way_q;
  assign entry_ways = entry_hit ? p5_hit_ways_q : p5_victim_ways_q;
  assign entry_write = allowed && p5_action_i.sf_we && (p5_action_i.sf_way_sel != WaySelNone);
  assign fix_write = allowed && p5_fix_valid_q
      && !(entry_write && (entry_hit ? p5_fix_hit_q : p5_fix_victim_q));

  assign new_entry = '{
          valid: p5_action_i.sf_new_valid,
          excl: p5_action_i.sf_new_excl,
          sharers: p5_action_i.sf_new_sharers[Cores-1:0],
          lchunk: p5_op_i.addr[OffsetWidth+:ChunkWidth],
          tag: p5_op_i.addr[SetWidth+:TagWidth]
      };

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      pass_entries[way] = (fix_write && p5_fix_ways_q[way]) ? p5_fix_entry_q : new_entry;
      mig_bad[way] = p5_mig_op_i.way_mask[way] && p5_mig_row_i[way].uncorrectable;
    end
  end

  assign pass_mask = (fix_write ? p5_fix_ways_q : '0) | (entry_write ? entry_ways : '0);

  always_comb begin
    write_mask    = pass_mask;
    write_bad     = '0;
    write_set     = p5_set_q;
    write_entries = pass_entries;
    if (row_write) begin
      write_set = p5_mig_op_i.set[SetWidth-1:0];
      for (int way = 0; way < Ways; way++) begin
        write_entries[way] = from_mig_entry(p5_mig_row_i[way]);
      end
      write_mask = p5_mig_op_i.way_mask[Ways-1:0];
      write_bad  = mig_bad;
    end
  end

  assign write_now = '{
          valid: !sweep_active_q && (write_mask != '0),
          set: write_set,
          mask: write_mask,
          bad: write_bad,
          entries: write_entries
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_last_q <= '0;
    end else begin
      write_last_q <= write_now;
    end
  end

  // Encode every written way, and keep a bad entry bad
  for (genvar way = 0; way < Ways; way++) begin : g_encode
    logic [CheckWidth-1:0] check;

    rl_secded_enc #(
        .DataWidth(EntryWidth)
    ) u_encode (
        .data_i (write_entries[way]),
        .check_o(check)
    );

    assign ram_wdata[way*StoredWidth+:StoredWidth] = sweep_active_q ? '0 : stored_t'{
            check: write_bad[way] ? (check ^ BadCheckPattern) : check,
            entry: write_entries[way]
        };
  end

  // Sweep every way to an invalid entry, whose check bits are zero
  assign ram_we = sweep_active_q || write_now.valid;
  assign ram_waddr = sweep_active_q ? sweep_set_q : write_set;
  assign ram_wmask = sweep_active_q ? '1 : write_mask;

  // Replacement updates
  assign repl_touch = allowed && p5_action_i.sf_touch;
  assign repl_touch_way = way_idx_t'(entry_way);
  assign repl_step = allowed && p5_action_i.sf_lfsr_step;

  // Victim push and block occupancy
  assign binv_push_valid_o = allowed && p5_action_i.sf_victim_binv && p5_victim_valid_q;
  assign binv_push_o = '{
          addr: p5_victim_addr_q,
          domain: p5_op_i.domain,
          sharers: sharers_t'(p5_victim_sharers_q),
          reserve: 1'b0
      };

  ways_t       occupied_ways;
  column_idx_t occupied_column;

  always_comb begin
    occupied_column = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      occupied_ways[way] = write_mask[way] && !write_bad[way] && write_entries[way].valid;
      if (occupied_ways[way]) begin
        occupied_column = column_idx_t'(way / ColumnWays);
      end
    end
  end

  assign sf_occ_set_o = '{
          valid: write_now.valid && (occupied_ways != '0),
          block: '{
              sf: 1'b1,
              pchunk: chunk_idx_t'(write_set[SetWidth-1:OffsetWidth]),
              column: occupied_column
          }
      };

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // One row user per stage
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(p2_valid_i && p2_mig_row_read_i))
  else $error("rl_snoop_filter: lookup and row read both at P2");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(p5_valid_q && row_write))
  else $error("rl_snoop_filter: pass and row write both at P5");

  // Nothing moves during the sweep
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_active_q |-> !p2_valid_i && !p2_mig_row_read_i && !row_write)
  else $error("rl_snoop_filter: access during the initialization sweep");

  // The pass at P5 is the one the lookup saw
  assert property (@(posedge clk_i) disable iff (!rst_ni) p5_op_i.valid |-> p5_valid_q)
  else $error("rl_snoop_filter: pass at P5 without a lookup");
  assert property (@(posedge clk_i) disable iff (!rst_ni) p5_allow_i |-> p5_valid_q)
  else $error("rl_snoop_filter: write allowed without a lookup");

  // A write goes to a way the domain owns and that the lookup could use
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      p4_valid_q
  ) && entry_write && p5_action_i.sf_way_sel == WaySelVictim |-> $past(
      p4_victim_ok_o
  ))
  else $error("rl_snoop_filter: victim write with no victim");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      p4_valid_q
  ) && entry_write && p5_action_i.sf_way_sel == WaySelHit |-> $past(
      p4_hit_o
  ))
  else $error("rl_snoop_filter: hit write without a hit");

  // At most one way hits
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(p4_match))
  else $error("rl_snoop_filter: several ways hit in set %0d", p4_set_q);

  // A victim push carries sharers
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      binv_push_valid_o |-> binv_push_o.sharers != '0)
  else $error("rl_snoop_filter: victim push with no sharer");

  // Stay ready once initialized
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_o |=> init_done_o)
  else $error("rl_snoop_filter: init_done dropped");

  // Match each way with one tracker at most
  for (genvar way = 0; way < Ways; way++) begin : gen_busy_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(way_trackers[way]))
    else $error("rl_snoop_filter: way %0d matches several trackers", way);
  end

  // Hold the migration row from P4 to P5 of its write, as the P3 check assumes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p4_mig_op_i.valid && p4_mig_op_i.kind == MigRowWrite && p4_mig_op_i.sf |=> $stable(
      p5_mig_row_i
  ))
  else $error("rl_snoop_filter: migration row changed before its write");

  // See the row write's ways at P4 as the write at P5 covers them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p4_covered == ((!sweep_active_q && (row_write ? $past(
      p4_mig_op_i.set[SetWidth-1:0] == p3_set_q
  ) : p5_same_set_q)) ? write_mask : '0))
  else $error("rl_snoop_filter: early row-write cover differs from the write at P5");

  // The pass at P5 writes no way that the lookup at P4 owns on the same set
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p4_valid_q && !sweep_active_q |-> (p4_pass_covered & p4_owned_q) == '0)
  else $error("rl_snoop_filter: pass at P5 writes a way that the lookup at P4 owns");

  // A lookup corrects and reports the same ways with and without the write of the pass at P5
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p4_valid_q |-> p4_lookup_fixable == p4_fixable && p4_lookup_broken == p4_broken)
  else $error("rl_snoop_filter: the pass at P5 covers a corrected or broken way of the lookup");

  // The mark read at P3 is the one that the table holds at P4
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p4_valid_q |-> p4_marked_q == mark_q[p4_op_i.domain[DomainWidth-1:0]][p4_offset])
  else $error("rl_snoop_filter: mark read at P3 differs from the mark at P4");

  // Give the same answer as a compare of every way with every active tracker at P4
  ways_t busy_reference;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      busy_reference[way] = 1'b0;
      for (int tracker = 0; tracker < Trackers; tracker++) begin
        busy_reference[way] |= tracker_active_i[tracker] && (tracker_addr_i[tracker] ==
            line_addr_t'({p4_row[way].tag, p4_row[way].lchunk, p4_offset}));
      end
      busy_reference[way] = busy_reference[way] && p4_row[way].valid;
    end
  end

  // Compare the owned ways only, because the victim pick reads no other busy bit and the rows of
  // a pass without a translation are unknown in a four-state simulation
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (p4_valid_q && !sweep_active_q) |-> ((busy_ways ^ busy_reference) & p4_owned_q) == '0)
  else
    $error(
        "rl_snoop_filter: tracker check %h differs from the full compare %h",
        busy_ways,
        busy_reference
    );

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
