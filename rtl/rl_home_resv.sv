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
    output logic [Domains-1:0]                      domain_busy_o,

    // Terms of the rule, for the request queue to select by domain
    output logic [Domains-1:0] under_o,
    output logic [Domains-1:0] under_one_o,
    output logic [Domains-1:0] alloc_here_o,
    output logic               open_o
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
  logic                                  alloc_q;
  logic [DomainBits-1:0]                 alloc_domain_q;
  logic [   Domains-1:0]                 alloc_here_q;
  logic                                  alloc_pool;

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

  // A domain under its reservation may always allocate. Any other domain takes only trackers
  // that no domain's unused reservation holds, so while the free trackers exceed the unused total,
  // and none while a raise waits for room. The counts miss the last allocation, which moved its
  // domain's count and, if it came from the pool, lowered that margin by one. The rule's terms are
  // registered for the domains and the margin, so that the pick selects them by domain from
  // registers and only then applies the last allocation.
  logic [Domains-1:0] under_one;
  logic               margin_two;
  logic               margin_one;
  logic               increase_waiting;
  logic               open;

  assign open = (alloc_pool ? margin_two : margin_one) && !increase_waiting;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      can_alloc_o[d]   = (alloc_here_q[d] ? under_one[d] : under[d]) || open;
      domain_busy_o[d] = (used[d] != '0) || alloc_here_q[d];
    end
  end

  assign under_o      = under;
  assign under_one_o  = under_one;
  assign alloc_here_o = alloc_here_q;
  assign open_o       = open;

  // ---------------------------------------------------------------------------
  // Reservation changes, one domain at a time
  // ---------------------------------------------------------------------------

  logic                  pending_valid;
  logic [DomainBits-1:0] pending_domain;
  logic [CountWidth-1:0] pending_value;
  logic                  pending_decrease;
  logic                  pending_ready;
  logic                  pending_current;
  logic                  pending_apply;
  logic                  pending_end;
  logic                  decrease_waiting;
  logic [   Domains-1:0] lower;
  logic [   Domains-1:0] higher;
  logic                  decrease_found;
  logic [DomainBits-1:0] decrease_domain;
  logic                  increase_found;
  logic [DomainBits-1:0] increase_domain;
  logic                  change_found;
  logic [DomainBits-1:0] change_domain;

  // Compare every register with the value in use
  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      lower[d]  = CountWidth'(reservation_i[d]) < reserved[d];
      higher[d] = CountWidth'(reservation_i[d]) > reserved[d];
    end
  end

  // Pick the lowest domain with a decrease, or failing that the lowest with an increase
  always_comb begin
    decrease_found  = 1'b0;
    decrease_domain = '0;
    increase_found  = 1'b0;
    increase_domain = '0;
    for (int d = Domains - 1; d >= 0; d--) begin
      if (!(pending_valid && pending_domain == DomainBits'(d))) begin
        if (lower[d]) begin
          decrease_found  = 1'b1;
          decrease_domain = DomainBits'(d);
        end
        if (higher[d]) begin
          increase_found  = 1'b1;
          increase_domain = DomainBits'(d);
        end
      end
    end
    change_found  = decrease_found || increase_found;
    change_domain = decrease_found ? decrease_domain : increase_domain;
  end

  // A pending change ends in the cycle after it is taken, two cycles after its register was read.
  // It is applied only if its register still holds the value taken. An increase is applied only
  // while no register is below its value in use, which is checked from the registers and values
  // of the cycle before, in which nothing was applied, so it never lifts the sum in use above the
  // sum of the registers of that cycle. It also needs as many free trackers beyond the unused total
  // as it adds to that total, so that every domain under its reservation still finds a free tracker.
  // Any other change is dropped and found again.
  logic increase_fits;

  assign pending_end = pending_valid && pending_ready;
  assign pending_apply = pending_end && pending_current &&
      (pending_decrease || (!decrease_waiting && increase_fits));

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
  logic                                  pending_alloc;
  logic                                  pending_retire;
  logic [TotalWidth-1:0]                 pending_delta;
  logic [TotalWidth-1:0]                 pending_delta_less;
  logic [TotalWidth-1:0]                 pending_delta_same;
  logic [TotalWidth-1:0]                 pending_delta_more;

  // An allocation and a retirement of one domain cancel out
  assign same_domain = alloc_q && retire_i && (alloc_domain_q == retire_domain_i);

  // The pending domain's count may change in the cycle of the change, so its change to the unused
  // total is ready for one tracker less, the same count and one tracker more
  assign pending_alloc = alloc_q && !same_domain && alloc_domain_q == pending_domain;
  assign pending_retire = retire_i && !same_domain && retire_domain_i == pending_domain;

  always_comb begin
    if (pending_alloc) begin
      pending_delta = pending_delta_more;
    end else if (pending_retire) begin
      pending_delta = pending_delta_less;
    end else begin
      pending_delta = pending_delta_same;
    end
  end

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

  // Check the fit from registers, against the growth at one tracker less if the domain retires
  // one and at its count otherwise, and against a margin lowered by a last allocation from the
  // pool. The other events of the cycle only raise the margin or lower the growth, so the check
  // can only hold an increase back. The four compares are made side by side and then selected.
  logic growth_less;
  logic fits_same;
  logic fits_less;
  logic fits_same_tight;
  logic fits_less_tight;

  assign growth_less     = retire_i && retire_domain_i == pending_domain;
  assign fits_same       = TotalWidth'(free) >= unused_total + pending_delta_same;
  assign fits_less       = TotalWidth'(free) >= unused_total + pending_delta_less;
  assign fits_same_tight = TotalWidth'(free) > unused_total + pending_delta_same;
  assign fits_less_tight = TotalWidth'(free) > unused_total + pending_delta_less;

  always_comb begin
    if (alloc_pool) begin
      increase_fits = growth_less ? fits_less_tight : fits_same_tight;
    end else begin
      increase_fits = growth_less ? fits_less : fits_same;
    end
  end

  // Find the pending domain's count after this cycle, for the change of the next cycle
  logic [CountWidth-1:0] pending_used;
  logic [CountWidth-1:0] pending_used_next;
  logic [CountWidth-1:0] pending_used_less;
  logic [CountWidth-1:0] pending_used_more;

  assign pending_used = used[pending_domain];

  always_comb begin
    pending_used_next = pending_used;
    if (pending_alloc) begin
      pending_used_next = pending_used + 1'b1;
    end
    if (pending_retire) begin
      pending_used_next = pending_used - 1'b1;
    end
  end

  // A count of zero has no tracker to retire, so its lower choice is never taken
  assign pending_used_less = (pending_used_next != '0) ? pending_used_next - 1'b1 : '0;
  assign pending_used_more = pending_used_next + 1'b1;

  // Change of the unused total that the pending value makes at a count
  function automatic logic [TotalWidth-1:0] change_delta(
      logic [CountWidth-1:0] value, logic [CountWidth-1:0] old_value, logic [CountWidth-1:0] count);
    return TotalWidth'(unused(value, count)) - TotalWidth'(unused(old_value, count));
  endfunction

  logic [CountWidth-1:0] pending_old;
  logic [TotalWidth-1:0] delta_less_next;
  logic [TotalWidth-1:0] delta_same_next;
  logic [TotalWidth-1:0] delta_more_next;

  assign pending_old = reserved[pending_domain];
  assign delta_less_next = change_delta(pending_value, pending_old, pending_used_less);
  assign delta_same_next = change_delta(pending_value, pending_old, pending_used_next);
  assign delta_more_next = change_delta(pending_value, pending_old, pending_used_more);

  // Prepare the terms of the next cycle's rule, for each choice of the reservation change
  logic               margin_two_next;
  logic               margin_one_next;
  logic [Domains-1:0] under_one_next;

  assign margin_two_next = pending_apply ? (TotalWidth'(free_next) > unused_applied + 1'b1)
      : (TotalWidth'(free_next) > unused_kept + 1'b1);
  assign margin_one_next = pending_apply ? (TotalWidth'(free_next) > unused_applied)
      : (TotalWidth'(free_next) > unused_kept);

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      under_next[d]     = used_next[d] < reserved_next[d];
      under_one_next[d] = used_next[d] + 1'b1 < reserved_next[d];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used               <= '0;
      reserved           <= '0;
      free               <= CountWidth'(Cfg.NumTrackers);
      unused_total       <= '0;
      under              <= '0;
      under_one          <= '0;
      not_over           <= '1;
      margin_two         <= 1'b1;
      margin_one         <= 1'b1;
      increase_waiting   <= 1'b0;
      pending_valid      <= 1'b0;
      pending_domain     <= '0;
      pending_value      <= '0;
      pending_decrease   <= 1'b0;
      pending_ready      <= 1'b0;
      pending_current    <= 1'b0;
      decrease_waiting   <= 1'b0;
      pending_delta_less <= '0;
      pending_delta_same <= '0;
      pending_delta_more <= '0;
    end else begin
      used         <= used_next;
      reserved     <= reserved_next;
      free         <= free_next;
      unused_total <= unused_next;
      under        <= under_next;
      under_one    <= under_one_next;
      margin_two   <= margin_two_next;
      margin_one   <= margin_one_next;
      for (int d = 0; d < Domains; d++) begin
        not_over[d] <= used_next[d] <= reserved_next[d];
      end

      pending_delta_less <= delta_less_next;
      pending_delta_same <= delta_same_next;
      pending_delta_more <= delta_more_next;
      pending_current    <= CountWidth'(reservation_i[pending_domain]) == pending_value;
      decrease_waiting   <= lower != '0;
      increase_waiting   <= higher != '0;
      if (!pending_valid || pending_end) begin
        pending_valid    <= change_found;
        pending_domain   <= change_domain;
        pending_value    <= CountWidth'(reservation_i[change_domain]);
        pending_decrease <= decrease_found;
        pending_ready    <= 1'b0;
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

  // Keep the registered terms equal to the counts
  for (genvar d = 0; d < Domains; d++) begin : gen_rule_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     under[d] == (used[d] < reserved[d]) && not_over[d] == (used[d] <= reserved[d])
                     && under_one[d] == (used[d] + 1'b1 < reserved[d]))
    else $error("rl_home_resv: reservation terms of domain %0d out of date", d);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   margin_two == (TotalWidth'(free) > unused_total + 1'b1)
                   && margin_one == (TotalWidth'(free) > unused_total))
  else $error("rl_home_resv: margin of free trackers out of date");

  // Keep a free tracker for every unit of unused reservation, also after an increase
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pending_apply && !pending_decrease |-> TotalWidth'(free_next) >= unused_applied)
  else $error("rl_home_resv: increase of domain %0d applied without room", pending_domain);
  assert property (@(posedge clk_i) disable iff (!rst_ni) TotalWidth'(free) >= unused_total)
  else $error("rl_home_resv: %0d free trackers for %0d unused reservations", free, unused_total);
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

  assign pending_delta_now = change_delta(pending_value, pending_old, used_next[pending_domain]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pending_apply |-> pending_delta == pending_delta_now)
  else $error("rl_home_resv: registered reservation change out of date");

  // Keep the reservations in use within the tracker count while the registers have stayed within
  // it since reset
  logic [TotalWidth-1:0] register_sum;
  logic [TotalWidth-1:0] reserved_sum;
  logic                  registers_over;

  always_comb begin
    register_sum = '0;
    reserved_sum = '0;
    for (int d = 0; d < Domains; d++) begin
      register_sum += TotalWidth'(reservation_i[d]);
      reserved_sum += TotalWidth'(reserved[d]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      registers_over <= 1'b0;
    end else if (int'(register_sum) > Cfg.NumTrackers) begin
      registers_over <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !registers_over |-> int'(reserved_sum) <= Cfg.NumTrackers)
  else
    $error("rl_home_resv: reservations in use add up to %0d, over the tracker count", reserved_sum);

  // Keep the kind of a pending change, which only its own apply can alter
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pending_valid |-> pending_decrease == (pending_value < pending_old))
  else
    $error("rl_home_resv: pending change of domain %0d is not of the kind taken", pending_domain);

  // Give a domain at or over its reservation only a tracker beyond every unused reservation,
  // counting the allocation and the retirement that the counters take a cycle late
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_i && !(used_next[alloc_domain_i] < reserved[alloc_domain_i])
                   |-> TotalWidth'(free_next) > unused_kept)
  else $error("rl_home_resv: allocation for domain %0d takes a reserved tracker", alloc_domain_i);

  // Keep the free count in range
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(free) <= Cfg.NumTrackers)
  else $error("rl_home_resv: free count %0d over the tracker count", free);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
