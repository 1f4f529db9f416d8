// Tracker reservation testbench

module tb_home_resv;
  import rl_pkg::*;

`ifdef RL_LARGE
  localparam rl_cfg_t Cfg = RlCfgLarge;
`else
  localparam rl_cfg_t Cfg = RlCfgSmall;
`endif
  localparam int unsigned Domains = Cfg.NumDomains;
  localparam int unsigned DomainBits = domain_width(Cfg);
  localparam int unsigned Trackers = Cfg.NumTrackers;
  localparam int unsigned Active = 5;
  localparam int unsigned Rounds = 400;
  localparam int unsigned ChangeCycles = 40;
  localparam int unsigned SettleCycles = 2 * Domains + 8;
  localparam int unsigned CheckCycles = 120;
  localparam int unsigned StressCycles = 60;
  localparam int unsigned WatchdogCycles = 400000;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  alloc;
  logic [DomainBits-1:0]                 alloc_domain;
  logic                                  retire;
  logic [DomainBits-1:0]                 retire_domain;
  logic [   Domains-1:0][MaxTrackerWidth-1:0] reservation;
  logic [   Domains-1:0]                 can_alloc;
  logic [   Domains-1:0]                 domain_busy;

  rl_home_resv #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .alloc_i        (alloc),
      .alloc_domain_i (alloc_domain),
      .retire_i       (retire),
      .retire_domain_i(retire_domain),
      .reservation_i  (reservation),
      .can_alloc_o    (can_alloc),
      .domain_busy_o  (domain_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  int unsigned checks;
  int unsigned pool_closed;
  int unsigned used[Domains];
  int unsigned free_count;
  int unsigned domains[Active];
  int unsigned stress_writes;
  int unsigned full_in_flight;
  int unsigned worst_in_use;
  bit          written[Domains];
  int unsigned guarantee_checks;

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "FAIL watchdog after %0d cycles", cycle);
  end

  function automatic int unsigned unused(int unsigned domain);
    return (reservation[domain] > used[domain]) ? reservation[domain] - used[domain] : 0;
  endfunction

  // Take a tracker while under the reservation, or while more trackers are free than
  // the other domains' unused reservations
  function automatic bit rule(int unsigned domain);
    int unsigned others;
    others = 0;
    for (int d = 0; d < Domains; d++) if (d != domain) others += unused(d);
    return (used[domain] < reservation[domain]) || (free_count > others);
  endfunction

  function automatic int unsigned reserved_sum();
    int unsigned sum;
    sum = 0;
    for (int d = 0; d < Domains; d++) sum += reservation[d];
    return sum;
  endfunction

  // Compare the allocation rule of every domain and the busy flags with the model
  task automatic compare(string phase);
    for (int d = 0; d < Domains; d++) begin
      if (can_alloc[d] !== rule(d)) begin
        $fatal(1, "FAIL cycle %0d (%s): domain %0d can_alloc %b, rule gives %b (used %0d, reserved %0d, free %0d)",
               cycle, phase, d, can_alloc[d], rule(d), used[d], reservation[d], free_count);
      end
      if (domain_busy[d] !== (used[d] != 0)) begin
        $fatal(1, "FAIL cycle %0d (%s): domain %0d busy %b with %0d trackers", cycle, phase, d,
               domain_busy[d], used[d]);
      end
      checks++;
    end
  endtask

  // Keep a free tracker for every unit of unused reservation of the domains whose registers were
  // not written since the last settle, whatever the other domains' changes do
  task automatic check_guarantee();
    int unsigned needed;
    needed = 0;
    for (int d = 0; d < Domains; d++) if (!written[d]) needed += unused(d);
    if (free_count < needed) begin
      $fatal(1, "FAIL cycle %0d: %0d free trackers for %0d unused reservations of unchanged domains",
             cycle, free_count, needed);
    end
    guarantee_checks++;
  endtask

  // Drive one cycle of allocations and retirements of the active domains
  task automatic step(int unsigned alloc_percent, int unsigned retire_percent);
    int unsigned pick;
    alloc  = 1'b0;
    retire = 1'b0;
    if ($urandom_range(99) < retire_percent) begin
      pick = domains[$urandom_range(Active - 1)];
      if (used[pick] > 0) begin
        retire = 1'b1;
        retire_domain = DomainBits'(pick);
      end
    end
    if ($urandom_range(99) < alloc_percent) begin
      pick = domains[$urandom_range(Active - 1)];
      if (can_alloc[pick] && (free_count > 0 || retire)) begin
        alloc = 1'b1;
        alloc_domain = DomainBits'(pick);
      end
    end
    @(posedge clk);
    if (alloc) begin
      used[alloc_domain]++;
      free_count--;
    end
    if (retire) begin
      used[retire_domain]--;
      free_count++;
    end
    #1;
    check_guarantee();
  endtask

  // Take and return trackers of one domain only, which changes its count in every cycle
  task automatic step_domain(int unsigned domain);
    alloc = can_alloc[domain] && free_count > 0;
    alloc_domain = DomainBits'(domain);
    retire = used[domain] > 0;
    retire_domain = DomainBits'(domain);
    @(posedge clk);
    if (alloc) begin
      used[domain]++;
      free_count--;
    end
    if (retire) begin
      used[domain]--;
      free_count++;
    end
    #1;
    check_guarantee();
  endtask

  // Change one active domain's reservation, keeping the sum within the tracker count
  task automatic change_reservation();
    int unsigned domain;
    int unsigned room;
    domain = domains[$urandom_range(Active - 1)];
    room = Trackers - (reserved_sum() - reservation[domain]);
    reservation[domain] = MaxTrackerWidth'($urandom_range(room < 16 ? room : 16));
    written[domain] = 1'b1;
  endtask

  // Return the trackers that domains hold beyond their reservations, which a raise may wait for,
  // then let every change apply
  task automatic settle();
    int unsigned over;
    bit found;
    for (int unsigned count = 0; count < Trackers; count++) begin
      found = 1'b0;
      foreach (domains[index]) begin
        if (used[domains[index]] > reservation[domains[index]]) begin
          found = 1'b1;
          over  = domains[index];
        end
      end
      if (!found) break;
      retire = 1'b1;
      retire_domain = DomainBits'(over);
      alloc = 1'b0;
      @(posedge clk);
      used[over]--;
      free_count++;
      #1;
      retire = 1'b0;
    end
    repeat (SettleCycles) step(0, 0);
    foreach (written[d]) written[d] = 1'b0;
  endtask

  // Sum of the reservations that the rule uses now
  function automatic int unsigned in_use_sum();
    int unsigned sum;
    sum = 0;
    for (int d = 0; d < Domains; d++) sum += int'(u_dut.reserved[d]);
    return sum;
  endfunction

  // Check every cycle that the reservations in use fit the trackers, as the registers always do
  always @(posedge clk) begin
    if (rst_n) begin
      if (in_use_sum() > Trackers) begin
        $fatal(1, "FAIL cycle %0d: reservations in use add up to %0d of %0d trackers (registers %0d)",
               cycle, in_use_sum(), Trackers, reserved_sum());
      end
      if (in_use_sum() > worst_in_use) worst_in_use = in_use_sum();
      if (reserved_sum() == Trackers && in_use_sum() != Trackers) full_in_flight++;
    end
  end

  // Write one register, keeping the sum within the tracker count as the register file does
  function automatic void write_reservation(int unsigned domain, int unsigned value);
    int unsigned room;
    room = Trackers - (reserved_sum() - reservation[domain]);
    if (value > room) value = room;
    reservation[domain] = MaxTrackerWidth'(value);
    written[domain] = 1'b1;
    stress_writes++;
  endfunction

  // Lower one domain and raise another by the amount freed, with the sum at the tracker count,
  // rewrite a register before its change can apply, and write at random in between
  task automatic stress_reservations();
    int unsigned from;
    int unsigned to;
    int unsigned amount;
    for (int unsigned count = 0; count < StressCycles; count++) begin
      case ($urandom_range(5))
        0: begin
          from = domains[$urandom_range(Active - 1)];
          to = domains[$urandom_range(Active - 1)];
          amount = $urandom_range(reservation[from]);
          write_reservation(from, reservation[from] - amount);
          if (to != from) write_reservation(to, Trackers);
        end
        1: begin
          from = domains[$urandom_range(Active - 1)];
          write_reservation(from, $urandom_range(Trackers));
        end
        2: begin
          from = domains[$urandom_range(Active - 1)];
          write_reservation(from, Trackers);
        end
        default: ;
      endcase
      step(85, 60);
    end
  endtask

  // The case of the design review: a raise of domain A held back while A allocates, A lowered
  // again, then B raised into the room, all with the registers at the tracker count
  task automatic replay_review_case();
    int unsigned a;
    int unsigned b;
    int unsigned c;
    a = domains[2];
    b = domains[1];
    c = domains[3];
    foreach (reservation[d]) reservation[d] = '0;
    reservation[b] = MaxTrackerWidth'(Trackers / 6);
    reservation[c] = MaxTrackerWidth'(Trackers - Trackers / 3 - Trackers / 6);
    settle();
    written[a] = 1'b1;
    written[b] = 1'b1;
    reservation[a] = MaxTrackerWidth'(Trackers / 3);
    repeat (3) step_domain(a);
    reservation[a] = MaxTrackerWidth'(Trackers / 24);
    repeat (3) step_domain(a);
    reservation[b] = MaxTrackerWidth'(Trackers - Trackers / 24 - reservation[c]);
    repeat (12) step_domain(a);
    settle();
    compare("after the review case");
  endtask

  // The case of the second review: with every tracker but four in use within the reservations,
  // domain A is lowered, which leaves its trackers beyond its reservation, and B is raised. C keeps
  // its reservation and must still get its four trackers while A holds on to its own.
  task automatic replay_raise_case();
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned taken;
    a = domains[2];
    b = domains[1];
    c = domains[3];
    settle_all();
    foreach (reservation[d]) reservation[d] = '0;
    reservation[b] = MaxTrackerWidth'(Trackers / 6);
    reservation[a] = MaxTrackerWidth'(Trackers / 3);
    reservation[c] = MaxTrackerWidth'(Trackers / 2);
    settle();
    take(b, Trackers / 6);
    take(a, Trackers / 3);
    take(c, Trackers / 2 - 4);
    written[a] = 1'b1;
    written[b] = 1'b1;
    reservation[a] = MaxTrackerWidth'(Trackers / 24);
    repeat (4) step(0, 0);
    reservation[b] = MaxTrackerWidth'(Trackers / 6 + 7);
    repeat (4) step(0, 0);

    // B asks first and must wait for room, C then takes its four
    for (int unsigned count = 0; count < 8; count++) begin
      alloc = can_alloc[b] && free_count > 0;
      alloc_domain = DomainBits'(b);
      finish_alloc();
    end
    taken = 0;
    for (int unsigned count = 0; count < 8; count++) begin
      alloc = can_alloc[c] && free_count > 0;
      alloc_domain = DomainBits'(c);
      if (alloc) taken++;
      finish_alloc();
    end
    if (taken != 4) begin
      $fatal(1, "FAIL domain C under its unchanged reservation got %0d of its 4 trackers", taken);
    end
    settle();
    compare("after the raise case");
  endtask

  // Take trackers for one domain within its reservation
  task automatic take(int unsigned domain, int unsigned count);
    repeat (count) begin
      if (!can_alloc[domain] || free_count == 0) begin
        $fatal(1, "FAIL cycle %0d: domain %0d under its reservation refused (used %0d of %0d)",
               cycle, domain, used[domain], reservation[domain]);
      end
      alloc = 1'b1;
      alloc_domain = DomainBits'(domain);
      finish_alloc();
    end
  endtask

  // Count one cycle's allocation
  task automatic finish_alloc();
    retire = 1'b0;
    @(posedge clk);
    if (alloc) begin
      used[alloc_domain]++;
      free_count--;
    end
    #1;
    alloc = 1'b0;
    check_guarantee();
  endtask

  // Return every tracker
  task automatic settle_all();
    alloc = 1'b0;
    foreach (domains[index]) begin
      while (used[domains[index]] > 0) begin
        retire = 1'b1;
        retire_domain = DomainBits'(domains[index]);
        @(posedge clk);
        used[domains[index]]--;
        free_count++;
        #1;
        retire = 1'b0;
      end
    end
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    alloc = 1'b0;
    retire = 1'b0;
    foreach (used[d]) used[d] = 0;
    free_count = Trackers;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  initial begin
    void'($urandom(17));
    alloc = 1'b0;
    alloc_domain = '0;
    retire = 1'b0;
    retire_domain = '0;
    reservation = '0;
    domains = '{0, 1, 2, Domains / 2, Domains - 1};
    $display("home_resv: %0d domains, %0d trackers, %0d rounds", Domains, Trackers, Rounds);
    reset_all();
    compare("after reset");

    for (int unsigned round = 0; round < Rounds; round++) begin
      // Reset in mid-traffic, with the reservations kept in their registers
      if (round == Rounds / 2) begin
        $display("home_resv: reset at cycle %0d", cycle);
        reset_all();
        foreach (written[d]) written[d] = 1'b1;
        settle();
        compare("after the mid-traffic reset");
      end

      // Change reservations while their domains keep taking and returning trackers
      for (int unsigned count = 0; count < ChangeCycles; count++) begin
        if (count % 8 == 0) change_reservation();
        step(85, 60);
      end

      // Write the registers faster than their changes apply
      if (round % 4 == 3) stress_reservations();

      // Let every change apply, then check each cycle under greedy allocation
      settle();
      compare("settled");
      for (int unsigned count = 0; count < CheckCycles; count++) begin
        step(90, 35);
        compare("steady");
        if (!can_alloc[domains[0]] && used[domains[0]] >= reservation[domains[0]]) pool_closed++;
      end
      if (round % 100 == 0)
        $display("home_resv: round %0d, cycle %0d, %0d checks, %0d cycles with the pool closed",
                 round, cycle, checks, pool_closed);
    end

    replay_review_case();
    replay_raise_case();

    if (pool_closed == 0) $fatal(1, "FAIL the shared pool never closed, so the rule was not probed");
    if (full_in_flight == 0) begin
      $fatal(1, "FAIL no change was in flight with the registers at the tracker count");
    end
    $display("home_resv: %0d checks, %0d cycles with the pool closed, %0d checks of the free trackers",
             checks, pool_closed, guarantee_checks);
    $display("home_resv: %0d stress writes, %0d cycles in flight at the tracker count, in use at most %0d of %0d",
             stress_writes, full_in_flight, worst_in_use, Trackers);
    $display("PASS tb_home_resv after %0d cycles", cycle);
    $finish;
  end

endmodule
