// Isolated replacement

module rl_repl
  import rl_pkg::*;
  import rl_onehot_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    parameter int unsigned Sets = Cfg.LlcSets,
    parameter int unsigned Ways = Cfg.LlcWays,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned Columns = Ways / Cfg.ColumnWays,
    localparam int unsigned ColumnSelWidth = (Columns > 1) ? $clog2(Columns) : 1,
    localparam int unsigned LevelCount = $clog2(Cfg.ColumnWays),
    localparam int unsigned PlruBits = Cfg.ColumnWays - 1,
    localparam int unsigned RowWidth = Columns * PlruBits,
    localparam int unsigned DomainWidth = domain_width(Cfg),
    localparam int unsigned LfsrWidth = 16
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // A smaller array leaves the upper bits of the shared field types unused
    /* verilator lint_off UNUSEDSIGNAL */

    // Row read (P2)
    input logic       rd_valid_i,
    input set_idx_t   rd_set_i,
    input domain_id_t rd_domain_i,

    // Victim pick (P4)
    input  way_mask_t pick_eligible_i,
    input  way_mask_t pick_free_i,
    output logic      victim_ok_o,
    output way_idx_t  victim_way_o,
    output way_mask_t victim_ways_o,

    // Updates (P5)
    input logic       touch_valid_i,
    input way_idx_t   touch_way_i,
    input logic       step_valid_i,
    input domain_id_t step_domain_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef logic [PlruBits-1:0] plru_t;
  typedef plru_t [Columns-1:0] plru_row_t;
  typedef logic [LfsrWidth-1:0] lfsr_t;
  typedef logic [Cfg.ColumnWays-1:0] column_ways_t;
  typedef logic [LevelCount-1:0] column_way_t;
  typedef logic [Ways-1:0] ways_t;

  localparam lfsr_t LfsrSeed = 16'hACE1;

  // Way of the column that the tree points at
  function automatic column_way_t plru_victim(plru_t bits);
    column_way_t way;
    int unsigned node;
    way  = '0;
    node = 0;
    for (int unsigned level = 0; level < LevelCount; level++) begin
      way  = column_way_t'({way, bits[node]});
      node = 2 * node + 1 + int'(bits[node]);
    end
    return way;
  endfunction

  // Point every node on the path away from the touched way
  function automatic plru_t plru_touch(plru_t bits, column_way_t way);
    plru_t result;
    int unsigned node;
    logic branch;
    result = bits;
    node   = 0;
    for (int unsigned level = 0; level < LevelCount; level++) begin
      branch       = way[LevelCount-1-level];
      result[node] = !branch;
      node         = 2 * node + 1 + int'(branch);
    end
    return result;
  endfunction

  function automatic lfsr_t lfsr_next(lfsr_t value);
    return {value[LfsrWidth-2:0], value[15] ^ value[13] ^ value[12] ^ value[10]};
  endfunction

  function automatic column_ways_t column_onehot(column_way_t way);
    return column_ways_t'(1) << way;
  endfunction

  // The shared lowest-bit helper is not called inside the generate loop below, because the
  // formal front end fails on a class function called there
  function automatic column_ways_t column_lowest(column_ways_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  // Initialization sweep
  logic                init_active;
  logic [SetWidth-1:0] init_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active <= 1'b1;
      init_set    <= '0;
    end else if (init_active) begin
      init_set <= init_set + 1'b1;
      if (init_set == SetWidth'(Sets - 1)) begin
        init_active <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_active;

  // Stage registers
  logic                     p3_valid;
  logic                     p4_valid;
  logic                     p5_valid;
  logic                     p5_bypass_ok;
  logic      [SetWidth-1:0] p3_set;
  logic      [SetWidth-1:0] p4_set;
  logic      [SetWidth-1:0] p5_set;
  plru_row_t                p4_row;
  plru_row_t                p5_row;

  // Write of the last cycle, kept for the bypass of the read issued with it
  logic                     p6_write;
  logic      [SetWidth-1:0] p6_set;
  plru_row_t                p6_row;

  plru_row_t                ram_row;
  plru_row_t                p3_row;
  plru_row_t                p4_row_bypassed;
  plru_row_t                write_row;
  logic                     write_valid;
  logic                     bypass;

  rl_ram_1r1w #(
      .Depth(Sets),
      .Width(RowWidth)
  ) u_plru_ram (
      .clk_i  (clk_i),
      .re_i   (rd_valid_i),
      .raddr_i(rd_set_i[SetWidth-1:0]),
      .rdata_o(ram_row),
      .we_i   (write_valid || init_active),
      .waddr_i(init_active ? init_set : p5_set),
      .wdata_i(init_active ? '0 : write_row),
      .wmask_i(1'b1)
  );

  // Bypass the writes that the RAM read missed
  always_comb begin
    p3_row = ram_row;
    if (p6_write && p6_set == p3_set) begin
      p3_row = p6_row;
    end
    if (write_valid && p5_set == p3_set) begin
      p3_row = write_row;
    end
  end

  always_comb begin
    p4_row_bypassed = p4_row;
    if (bypass) begin
      p4_row_bypassed = write_row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid <= 1'b0;
      p4_valid <= 1'b0;
      p5_valid <= 1'b0;
      p5_bypass_ok <= 1'b0;
      p6_write <= 1'b0;
    end else begin
      p3_valid <= rd_valid_i;
      p4_valid <= p3_valid;
      p5_valid <= p4_valid;
      p6_write <= write_valid;

      // Find a cycle early whether a touch at P5 would update the row at P4
      p5_bypass_ok <= p4_valid && p4_set == p3_set
          && !(init_active && init_set != SetWidth'(Sets - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    p3_set <= rd_set_i[SetWidth-1:0];
    p4_set <= p3_set;
    p5_set <= p4_set;
    p4_row <= p3_row;
    p5_row <= p4_row_bypassed;
    p6_set <= p5_set;
    p6_row <= write_row;
  end

  // Touch the one block that holds the way
  logic        [ColumnSelWidth-1:0] touch_column;
  column_way_t                      touch_column_way;

  if (Columns > 1) begin : g_touch_column
    assign touch_column = touch_way_i[LevelCount+:ColumnSelWidth];
  end else begin : g_touch_single
    assign touch_column = '0;
  end
  assign touch_column_way = touch_way_i[LevelCount-1:0];

  always_comb begin
    write_row = p5_row;
    write_row[touch_column] = plru_touch(p5_row[touch_column], touch_column_way);
  end

  assign write_valid = touch_valid_i && p5_valid && !init_active;

  // Domain LFSRs
  lfsr_t [Cfg.NumDomains-1:0] lfsr_q;
  lfsr_t                      pick_lfsr;

  for (genvar domain = 0; domain < Cfg.NumDomains; domain++) begin : g_lfsr
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lfsr_q[domain] <= LfsrSeed ^ lfsr_t'(domain);
      end else if (step_valid_i && step_domain_i[DomainWidth-1:0] == DomainWidth'(domain)) begin
        lfsr_q[domain] <= lfsr_next(lfsr_q[domain]);
      end
    end
  end

  // Read the domain's LFSR at P3 with the step of the miss then at P5. The miss at P5 in the
  // next cycle is of another domain, because the home never issues two passes of one domain in
  // adjacent cycles, so the pick needs no later step.
  logic  [DomainWidth-1:0] p3_domain;
  logic  [DomainWidth-1:0] p4_domain;
  lfsr_t                   read_lfsr;

  always_comb begin
    read_lfsr = lfsr_q[p3_domain];
    if (step_valid_i && step_domain_i[DomainWidth-1:0] == p3_domain) begin
      read_lfsr = lfsr_next(read_lfsr);
    end
  end

  always_ff @(posedge clk_i) begin
    p3_domain <= rd_domain_i[DomainWidth-1:0];
    p4_domain <= p3_domain;
    pick_lfsr <= read_lfsr;
  end

  // The row carried to P5 takes the touch at P5, because the whole row is written back
  assign bypass = touch_valid_i && p5_bypass_ok;

  // Offer one way a column. The pick reads the stored trees alone: a touch at P5 of this set
  // belongs to another domain's column, because the home never issues two passes of one domain
  // in adjacent cycles.
  logic         [Columns-1:0] offer_valid;
  column_ways_t [Columns-1:0] offer_ways;
  column_ways_t [Columns-1:0] column_eligible;

  for (genvar column = 0; column < Columns; column++) begin : g_offer
    column_ways_t tree_ways;

    assign tree_ways = column_onehot(plru_victim(p4_row[column]));
    assign column_eligible[column] = pick_eligible_i[column*Cfg.ColumnWays+:Cfg.ColumnWays];
    assign offer_valid[column] = |column_eligible[column];

    // Fall back to the lowest eligible way when the tree points at a busy or bad way
    always_comb begin
      offer_ways[column] = tree_ways;
      if (offer_valid[column] && (tree_ways & column_eligible[column]) == '0) begin
        offer_ways[column] = column_lowest(column_eligible[column]);
      end
    end
  end

  // Pick a victim
  logic  [ColumnSelWidth-1:0] start_column;
  logic  [ColumnSelWidth-1:0] chosen_column;
  ways_t                      free_ways;
  ways_t                      victim_ways;

  assign start_column = pick_lfsr[ColumnSelWidth-1:0];

  always_comb begin
    chosen_column = start_column;
    for (int step = Columns - 1; step >= 0; step--) begin
      if (offer_valid[ColumnSelWidth'(start_column+ColumnSelWidth'(step))]) begin
        chosen_column = ColumnSelWidth'(start_column + ColumnSelWidth'(step));
      end
    end
  end

  assign free_ways = rl_onehot#(Ways)::lowest(pick_free_i[Ways-1:0]);

  always_comb begin
    victim_ways = free_ways;
    if (free_ways == '0) begin
      if (Columns > 1) begin
        for (int column = 0; column < Columns; column++) begin
          if (chosen_column == ColumnSelWidth'(column)) begin
            victim_ways[column*Cfg.ColumnWays+:Cfg.ColumnWays] = offer_ways[column];
          end
        end
      end else begin
        victim_ways[Cfg.ColumnWays-1:0] = offer_ways[0];
      end
    end
  end

  assign victim_way_o = way_idx_t'(rl_onehot#(Ways)::index(victim_ways));

  assign victim_ok_o   = |pick_eligible_i[Ways-1:0];
  assign victim_ways_o = way_mask_t'(victim_ways);

`ifndef SYNTHESIS
  // The reset only disables these assertions, so its synchronous use is intended
  // verilator lint_off SYNCASYNCNET

  // Free ways are eligible ways
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick_free_i & ~pick_eligible_i) == '0)
  else $error("rl_repl: free way outside the eligible mask");

  // The pick is one of the eligible ways
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_ok_o |-> pick_eligible_i[victim_way_o])
  else $error("rl_repl: victim outside the eligible mask");

  // The pick reads the domain's LFSR with every older step, and no step at P5 is of its domain
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p4_valid && !init_active |-> pick_lfsr == lfsr_q[p4_domain])
  else $error("rl_repl: LFSR read at P3 differs from the domain's LFSR at P4");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p4_valid && step_valid_i |-> step_domain_i[DomainWidth-1:0] != p4_domain)
  else $error("rl_repl: step at P5 of the domain of the pick at P4");

  // The early bypass flag matches the late compare
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p5_bypass_ok == (p5_valid && !init_active && p5_set == p4_set))
  else $error("rl_repl: early bypass flag differs");

  // One victim way, and one candidate a column
  assert property (@(posedge clk_i) disable iff (!rst_ni) p4_valid && victim_ok_o |-> $onehot(
      victim_ways
  ))
  else $error("rl_repl: victim mask not one-hot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p4_valid && victim_ok_o && free_ways == '0 |-> (victim_ways & ~ways_t'(offer_ways)) == '0)
  else $error("rl_repl: victim is neither free nor a candidate");

  // Only ways of the array are offered
  if (Ways < MaxWays) begin : g_upper_ways
    assert property (@(posedge clk_i) disable iff (!rst_ni) pick_eligible_i[MaxWays-1:Ways] == '0)
    else $error("rl_repl: eligible way beyond the array");
  end

  // Updates come only after the sweep
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_active |-> !touch_valid_i && !step_valid_i)
  else $error("rl_repl: update during the initialization sweep");

  // A touch at P5 of the set at P4 falls outside the columns that the pick may choose
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bypass |-> column_eligible[touch_column] == '0)
  else $error("rl_repl: touch at P5 in a column that the pick at P4 reads");

  // A touch belongs to a pass that read its row
  assert property (@(posedge clk_i) disable iff (!rst_ni) touch_valid_i |-> p5_valid)
  else $error("rl_repl: touch without a row read at P2");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
