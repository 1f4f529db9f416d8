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
  logic [   Domains-1:0]                 under_next;

  // The allocation comes late in the cycle, from the request pick, so it is only registered here
  // and counted a cycle later. The counts hold every event but the last allocation, and the rule
  // adds that one from registers. Only the domain's decode is made after the pick. Whether the
  // allocation took a tracker of the pool is found a cycle later from the registered terms.
  logic                  alloc_q;
  logic [DomainBits-1:0] alloc_domain_q;
  logic [   Domains-1:0] alloc_here_q;
  logic                  alloc_pool;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q        <= 1'b0;
      alloc_domain_q <= '0;
      alloc_here_q   <= '0;
    end else begin
      alloc_q        <= alloc_i;
      alloc_domain_q <= alloc_domain_i;
      for (int d = 0; d < Domains; d++) begin
        alloc_here_q[d] <= alloc_i && (alloc_domain_i == DomainBits'(d));
      end
    end
  end

  assign alloc_pool = (alloc_here_q & ~under) != '0;

  // ---------------------------------------------------------------------------
  // Allocation rule
  // ---------------------------------------------------------------------------

  // A domain under its reservation may always allocate. Any other domain takes only
  // trackers that no domain's unused reservation holds. The last allocation used a unit of
  // its domain's reservation if it was under it, and otherwise a tracker of the pool. The rule
  // is registered for each of the three cases, so that the pick starts one gate from registers.
  logic [Domains-1:0] rule_kept;
  logic [Domains-1:0] rule_own;
  logic [Domains-1:0] rule_pool;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      if (alloc_here_q[d]) begin
        can_alloc_o[d] = rule_own[d];
      end else if (alloc_pool) begin
        can_alloc_o[d] = rule_pool[d];
      end else begin
        can_alloc_o[d] = rule_kept[d];
      end
      domain_busy_o[d] = (used[d] != '0) || alloc_here_q[d];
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

  // Apply it two cycles later, unless that domain's count changes in the same cycle. The cycle
  // between registers the change it makes to the unused total, which keeps the domain's select
  // and the subtractions off the rule's path.
  logic                  pending_ready;
  logic [TotalWidth-1:0] pending_delta;

  assign pending_apply = pending_valid && pending_ready && !alloc_here_q[pending_domain] &&
      !(retire_i && retire_domain_i == pending_domain);

  // Unused part of a reservation
  function automatic logic [CountWidth-1:0] unused(logic [CountWidth-1:0] reservation,
                                                   logic [CountWidth-1:0] count);
    return (reservation > count) ? reservation - count : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  logic                                  same_domain;
  logic [   Domains-1:0][CountWidth-1:0] used_next;
  logic [   Domains-1:0][CountWidth-1:0] reserved_next;
  logic [CountWidth-1:0]                 free_next;
  logic [TotalWidth-1:0]                 unused_kept;
  logic [TotalWidth-1:0]                 unused_applied;
  logic [TotalWidth-1:0]                 unused_next;

  // An allocation and a retirement of one domain cancel out
  assign same_domain = alloc_q && retire_i && (alloc_domain_q == retire_domain_i);

  always_comb begin
    used_next     = used;
    reserved_next = reserved;
    free_next     = free;
    unused_kept   = unused_total;

    if (alloc_q && !same_domain) begin
      used_next[alloc_domain_q] = used[alloc_domain_q] + 1'b1;
      if (!alloc_pool) begin
        unused_kept = unused_kept - 1'b1;
      end
    end
    if (retire_i && !same_domain) begin
      used_next[retire_domain_i] = used[retire_domain_i] - 1'b1;
      if (not_over[retire_domain_i]) begin
        unused_kept = unused_kept + 1'b1;
      end
    end
    if (alloc_q && !retire_i) begin
      free_next = free - 1'b1;
    end else if (retire_i && !alloc_q) begin
      free_next = free + 1'b1;
    end

    if (pending_apply) begin
      reserved_next[pending_domain] = pending_value;
    end
  end

  assign unused_applied = unused_kept + pending_delta;
  assign unused_next = pending_apply ? unused_applied : unused_kept;

  // Find the pending domain's count after this cycle, for the change of the next cycle
  logic [CountWidth-1:0] pending_used;
  logic [CountWidth-1:0] pending_used_next;
  logic [TotalWidth-1:0] pending_delta_next;

  assign pending_used = used[pending_domain];

  always_comb begin
    pending_used_next = pending_used;
    if (alloc_q && !same_domain && alloc_domain_q == pending_domain) begin
      pending_used_next = pending_used + 1'b1;
    end
    if (retire_i && !same_domain && retire_domain_i == pending_domain) begin
      pending_used_next = pending_used - 1'b1;
    end
  end

  logic [CountWidth-1:0] pending_unused_new;
  logic [CountWidth-1:0] pending_unused_old;

  assign pending_unused_new = unused(pending_value, pending_used_next);
  assign pending_unused_old = unused(reserved[pending_domain], pending_used_next);
  assign pending_delta_next = TotalWidth'(pending_unused_new) - TotalWidth'(pending_unused_old);

  // Prepare the terms of the next cycle's rule, for each choice of the reservation change
  logic               open_next;
  logic               open_tight_next;
  logic [Domains-1:0] under_one_next;

  assign open_next = pending_apply ? (TotalWidth'(free_next) > unused_applied)
      : (TotalWidth'(free_next) > unused_kept);
  assign open_tight_next = pending_apply ? (TotalWidth'(free_next) > unused_applied + 1'b1)
      : (TotalWidth'(free_next) > unused_kept + 1'b1);

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      under_next[d]     = used_next[d] < reserved_next[d];
      under_one_next[d] = used_next[d] + 1'b1 < reserved_next[d];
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
      rule_kept      <= '1;
      rule_own       <= '1;
      rule_pool      <= '1;
      pending_valid  <= 1'b0;
      pending_domain <= '0;
      pending_value  <= '0;
      pending_ready  <= 1'b0;
      pending_delta  <= '0;
    end else begin
      used         <= used_next;
      reserved     <= reserved_next;
      free         <= free_next;
      unused_total <= unused_next;
      for (int d = 0; d < Domains; d++) begin
        under[d]     <= under_next[d];
        not_over[d]  <= used_next[d] <= reserved_next[d];
        rule_kept[d] <= under_next[d] || open_next;
        rule_own[d]  <= under_one_next[d] || (under_next[d] ? open_next : open_tight_next);
        rule_pool[d] <= under_next[d] || open_tight_next;
      end

      pending_delta <= pending_delta_next;
      if (!pending_valid || pending_apply) begin
        pending_valid  <= change_found;
        pending_domain <= change_domain;
        pending_value  <= CountWidth'(reservation_i[change_domain]);
        pending_ready  <= 1'b0;
      end else begin
        pending_ready <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Allocate only as the rule allows, retire only a counted tracker
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> can_alloc_o[alloc_domain_i])
  else
    $error("rl_home_resv: allocation for domain %0d breaks the reservation rule", alloc_domain_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire_i |-> used[retire_domain_i] != '0 || alloc_here_q[retire_domain_i])
  else $error("rl_home_resv: retirement for domain %0d with no tracker", retire_domain_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_i |-> free != CountWidth'(alloc_q) || retire_i)
  else $error("rl_home_resv: allocation with no free tracker");

  // Keep the registered terms equal to the rule
  for (genvar d = 0; d < Domains; d++) begin : gen_rule_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     under[d] == (used[d] < reserved[d]) && not_over[d] == (used[d] <= reserved[d])
                     && rule_kept[d] == (under[d] || (TotalWidth'(free) > unused_total)))
    else $error("rl_home_resv: reservation terms of domain %0d out of date", d);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_q |-> alloc_pool == !under[alloc_domain_q])
  else $error("rl_home_resv: pool use of the last allocation out of date");

  // Keep the unused total equal to the sum over the domains, and the registered change exact
  logic [TotalWidth-1:0] unused_sum;

  always_comb begin
    unused_sum = '0;
    for (int d = 0; d < Domains; d++) begin
      unused_sum += TotalWidth'(unused(reserved[d], used[d]));
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) unused_total == unused_sum)
  else $error("rl_home_resv: unused total %0d differs from the sum %0d", unused_total, unused_sum);
  logic [TotalWidth-1:0] pending_delta_now;

  logic [CountWidth-1:0] unused_applied_now;
  logic [CountWidth-1:0] unused_kept_now;

  assign unused_applied_now = unused(pending_value, used[pending_domain]);
  assign unused_kept_now = unused(reserved[pending_domain], used[pending_domain]);
  assign pending_delta_now = TotalWidth'(unused_applied_now) - TotalWidth'(unused_kept_now);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pending_valid && pending_ready |-> pending_delta == pending_delta_now)
  else $error("rl_home_resv: registered reservation change out of date");

  // Give a domain at or over its reservation only a tracker beyond every unused reservation,
  // counting the allocation that the counters take a cycle late
  logic [CountWidth-1:0] used_now;
  logic [TotalWidth-1:0] free_now;
  logic [TotalWidth-1:0] unused_now;

  assign used_now   = used[alloc_domain_i] + CountWidth'(alloc_here_q[alloc_domain_i]);
  assign free_now   = TotalWidth'(free) - TotalWidth'(alloc_q);
  assign unused_now = unused_total - TotalWidth'(alloc_q && !alloc_pool);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_i && !(used_now < reserved[alloc_domain_i]) |-> free_now > unused_now)
  else $error("rl_home_resv: allocation for domain %0d takes a reserved tracker", alloc_domain_i);

  // Keep the free count in range
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(free) <= Cfg.NumTrackers)
  else $error("rl_home_resv: free count %0d over the tracker count", free);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
