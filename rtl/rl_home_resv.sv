// Tracker reservations and shared pool

module rl_home_resv
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned Domains = Cfg.NumDomains,
    localparam int unsigned DomainBits = domain_width(Cfg),
    localparam int unsigned CountWidth = MaxTrackerWidth + 1,
    localparam int unsigned TotalWidth = MaxTrackerWidth + MaxDomainWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Tracker allocation and retirement, at most one each a cycle
    input logic                  alloc_i,
    input logic [DomainBits-1:0] alloc_domain_i,
    input logic                  retire_i,
    input logic [DomainBits-1:0] retire_domain_i,

    input  logic [Domains-1:0][MaxTrackerWidth-1:0] reservation_i,
    output logic [Domains-1:0]                      can_alloc_o,
    output logic [Domains-1:0]                      domain_busy_o
);

  logic [   Domains-1:0][CountWidth-1:0] used;
  logic [   Domains-1:0][CountWidth-1:0] reserved;
  logic [CountWidth-1:0]                 free;
  logic [TotalWidth-1:0]                 unused_total;
  logic [   Domains-1:0]                 under;
  logic [   Domains-1:0]                 not_over;
  logic                                  pool_open;

  // ---------------------------------------------------------------------------
  // Allocation rule
  // ---------------------------------------------------------------------------

  // A domain under its reservation may always allocate. Any other domain takes only
  // trackers that no domain's unused reservation holds. Both terms are registered
  // from next-state values, so the queue pick sees no compare.
  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      can_alloc_o[d]   = under[d] || pool_open;
      domain_busy_o[d] = (used[d] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Reservation changes, one domain at a time
  // ---------------------------------------------------------------------------

  logic                  pending_valid;
  logic [DomainBits-1:0] pending_domain;
  logic [CountWidth-1:0] pending_value;
  logic                  pending_apply;
  logic                  change_found;
  logic [DomainBits-1:0] change_domain;

  // Find a domain whose register value differs from the one in use
  always_comb begin
    change_found  = 1'b0;
    change_domain = '0;
    for (int d = Domains - 1; d >= 0; d--) begin
      if (CountWidth'(reservation_i[d]) != reserved[d] &&
          !(pending_valid && pending_domain == DomainBits'(d))) begin
        change_found  = 1'b1;
        change_domain = DomainBits'(d);
      end
    end
  end

  // Apply it one cycle later, unless that domain allocates or retires in the same cycle
  assign pending_apply = pending_valid && !(alloc_i && alloc_domain_i == pending_domain) &&
      !(retire_i && retire_domain_i == pending_domain);

  // Unused part of a reservation
  function automatic logic [CountWidth-1:0] unused(logic [CountWidth-1:0] reservation,
                                                   logic [CountWidth-1:0] count);
    return (reservation > count) ? reservation - count : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  // The allocation comes late in the cycle, from the request pick. Every sum and compare below
  // is made from registers for each outcome, and the allocation only selects among them.
  localparam int unsigned MarginWidth = TotalWidth + 1;

  typedef logic signed [MarginWidth-1:0] margin_t;

  logic [Domains-1:0] alloc_here;
  logic [Domains-1:0] retire_here;
  logic [Domains-1:0] count_up;
  logic [Domains-1:0] count_down;
  logic [Domains-1:0] pending_here;

  // Decode the two events per domain
  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      alloc_here[d]   = alloc_i && (alloc_domain_i == DomainBits'(d));
      retire_here[d]  = retire_i && (retire_domain_i == DomainBits'(d));
      count_up[d]     = alloc_here[d] && !retire_here[d];
      count_down[d]   = retire_here[d] && !alloc_here[d];
      pending_here[d] = pending_valid && (pending_domain == DomainBits'(d));
    end
  end

  // Prepare the pending change from registers
  logic [CountWidth-1:0] pending_used;
  logic [CountWidth-1:0] pending_reserved;
  logic [TotalWidth-1:0] unused_applied;
  logic                  pending_under;
  logic                  pending_not_over;

  assign pending_used = used[pending_domain];
  assign pending_reserved = reserved[pending_domain];
  assign unused_applied = unused_total - TotalWidth'(unused(pending_reserved, pending_used))
      + TotalWidth'(unused(pending_value, pending_used));
  assign pending_under = pending_used < pending_value;
  assign pending_not_over = pending_used <= pending_value;

  // Prepare each domain's terms after one more or one fewer tracker
  logic [Domains-1:0][CountWidth-1:0] used_up;
  logic [Domains-1:0][CountWidth-1:0] used_down;
  logic [Domains-1:0]                 under_up;
  logic [Domains-1:0]                 not_over_down;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      used_up[d]       = used[d] + 1'b1;
      used_down[d]     = used[d] - 1'b1;
      under_up[d]      = used_up[d] < reserved[d];
      not_over_down[d] = used_down[d] <= reserved[d];
    end
  end

  // Prepare the pool compare for every small step of the unused total
  margin_t margin_kept;
  margin_t margin_applied;
  logic [2:0] open_kept;
  logic [2:0] open_applied;

  assign margin_kept = margin_t'(free) - margin_t'(unused_total);
  assign margin_applied = margin_t'(free) - margin_t'(unused_applied);

  // Index 0, 1 and 2 are a step of -1, 0 and +1 in free minus unused
  assign open_kept = {margin_kept >= 0, margin_kept > 0, margin_kept > 1};
  assign open_applied = {margin_applied >= 0, margin_applied > 0, margin_applied > 1};

  // Select with the late events
  logic                  same_domain;
  logic                  alloc_under;
  logic                  retire_not_over;
  logic                  unused_down;
  logic                  unused_up;
  logic [           1:0] step;
  logic [CountWidth-1:0] free_next;
  logic [TotalWidth-1:0] unused_base;
  logic [TotalWidth-1:0] unused_next;

  // An allocation and a retirement of one domain cancel out
  assign same_domain = alloc_i && retire_i && (alloc_domain_i == retire_domain_i);
  assign alloc_under = |(alloc_here & under);
  assign retire_not_over = |(retire_here & not_over);
  assign unused_down = alloc_i && !same_domain && alloc_under;
  assign unused_up = retire_i && !same_domain && retire_not_over;

  // Free minus unused moves by at most one: the free count and the unused total move together
  // for a domain under its reservation
  always_comb begin
    step = 2'd1;
    if (alloc_i && !retire_i) begin
      step = alloc_under ? 2'd1 : 2'd0;
    end else if (retire_i && !alloc_i) begin
      step = retire_not_over ? 2'd1 : 2'd2;
    end else if (alloc_i && retire_i && !same_domain) begin
      step = 2'(32'(alloc_under) - 32'(retire_not_over) + 1);
    end
  end

  always_comb begin
    free_next = free;
    if (alloc_i && !retire_i) begin
      free_next = free - 1'b1;
    end else if (retire_i && !alloc_i) begin
      free_next = free + 1'b1;
    end
  end

  assign unused_base = pending_apply ? unused_applied : unused_total;

  always_comb begin
    unused_next = unused_base;
    if (unused_down && !unused_up) begin
      unused_next = unused_base - 1'b1;
    end else if (unused_up && !unused_down) begin
      unused_next = unused_base + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used           <= '0;
      reserved       <= '0;
      free           <= CountWidth'(Cfg.NumTrackers);
      unused_total   <= '0;
      under          <= '0;
      not_over       <= '1;
      pool_open      <= 1'b1;
      pending_valid  <= 1'b0;
      pending_domain <= '0;
      pending_value  <= '0;
    end else begin
      free         <= free_next;
      unused_total <= unused_next;
      pool_open    <= pending_apply ? open_applied[step] : open_kept[step];

      // A pending change applies only to a domain with no event in this cycle
      for (int d = 0; d < Domains; d++) begin
        if (count_up[d]) begin
          used[d]     <= used_up[d];
          under[d]    <= under_up[d];
          not_over[d] <= under[d];
        end else if (count_down[d]) begin
          used[d]     <= used_down[d];
          under[d]    <= not_over[d];
          not_over[d] <= not_over_down[d];
        end else if (pending_here[d] && pending_apply) begin
          reserved[d] <= pending_value;
          under[d]    <= pending_under;
          not_over[d] <= pending_not_over;
        end
      end

      if (!pending_valid || pending_apply) begin
        pending_valid  <= change_found;
        pending_domain <= change_domain;
        pending_value  <= CountWidth'(reservation_i[change_domain]);
      end
    end
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Allocate only not_over the rule, retire only a counted tracker
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> can_alloc_o[alloc_domain_i])
  else
    $error("rl_home_resv: allocation for domain %0d breaks the reservation rule", alloc_domain_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_i |-> used[retire_domain_i] != '0)
  else $error("rl_home_resv: retirement for domain %0d with no tracker", retire_domain_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> free != '0 || retire_i)
  else $error("rl_home_resv: allocation with no free tracker");

  // Keep the registered terms equal to the rule
  for (genvar d = 0; d < Domains; d++) begin : gen_rule_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     under[d] == (used[d] < reserved[d]) && not_over[d] == (used[d] <= reserved[d]))
    else $error("rl_home_resv: reservation terms of domain %0d out of date", d);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pool_open == (TotalWidth'(free) > unused_total))
  else $error("rl_home_resv: pool term out of date");

  // Keep the free count in range
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(free) <= Cfg.NumTrackers)
  else $error("rl_home_resv: free count %0d over the tracker count", free);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
