// Issue arbiter testbench

module tb_home_issue;
  import rl_pkg::*;

  localparam rl_cfg_t Cfg = RlCfgSmall;
  localparam int unsigned Trackers = Cfg.NumTrackers;
  localparam int unsigned UrgentAfter = Trackers - 1;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned SettleCycles = 6;
  localparam int unsigned GrantWait = 24;
  localparam int unsigned DrainCycles = 40;
  localparam int unsigned LogCycles = 4096;
  localparam int unsigned NoPass = 255;
  localparam int unsigned BinvPass = 254;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL watchdog after %0d cycles", cycle);
    end
  end

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("Error: check failed at cycle %0d: %s", cycle, message);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic     [Trackers-1:0]                       issue_req;
  logic     [Trackers-1:0][IssueFreshCopies-1:0] issue_fresh;
  pipe_op_t [Trackers-1:0]                       issue_op;
  logic     [Trackers-1:0]                       issue_gnt;
  logic                                          binv_valid;
  pipe_op_t                                      binv_op;
  logic                                          binv_ready;
  logic                                          op_valid;
  logic                                          op_ready;
  logic                                          room;
  pipe_op_t                                      op;
  logic                                          can_book;
  logic                                          book;

  rl_home_issue #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .issue_req_i    (issue_req),
      .issue_fresh_i  (issue_fresh),
      .issue_op_i     (issue_op),
      .issue_gnt_o    (issue_gnt),
      .binv_op_valid_i(binv_valid),
      .binv_op_i      (binv_op),
      .binv_op_ready_o(binv_ready),
      .op_valid_o     (op_valid),
      .op_ready_i     (op_ready),
      .room_i         (room),
      .op_o           (op),
      .can_book_i     (can_book),
      .book_o         (book)
  );

  // ---------------------------------------------------------------------------
  // Tracker and back-invalidation models
  // ---------------------------------------------------------------------------

  // A tracker asks until its grant and keeps its pass, and is fresh in its first cycle of asking
  logic [Trackers-1:0] asking;
  logic [Trackers-1:0] asked_last;
  int                  loaded_at [Trackers];
  int                  granted_at[Trackers];
  int                  binv_taken_at;
  bit                  slot_gaps;

  assign issue_req = asking;
  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      issue_fresh[t] = {IssueFreshCopies{asking[t] && !asked_last[t]}};
    end
  end

  function automatic pipe_op_t tracker_pass(int tracker, pipe_kind_e kind, int domain);
    pipe_op_t pass;
    pass            = '0;
    pass.valid      = 1'b1;
    pass.kind       = kind;
    pass.id         = home_id_t'(tracker);
    pass.req        = kind == PopWriteback ? ReqWriteback : ReqRdShared;
    pass.addr       = line_addr_t'(32'h0004_0000) + line_addr_t'(tracker);
    pass.domain     = domain_id_t'(domain);
    pass.first      = kind inside {PopRead, PopWriteback};
    pass.books_data = kind == PopRead;
    pass.books_room = pass_books_room(kind, pass.req);
    pass.data_src   = kind == PopWriteback ? DataSrcTracker : DataSrcNone;
    return pass;
  endfunction

  function automatic pipe_op_t binv_pass(int entry, int domain);
    pipe_op_t pass;
    pass          = '0;
    pass.valid    = 1'b1;
    pass.kind     = PopBinvData;
    pass.id       = home_id_t'(entry) | (home_id_t'(1) << HomeIdBinvBit);
    pass.addr     = line_addr_t'(32'h0008_0000) + line_addr_t'(entry);
    pass.domain   = domain_id_t'(domain);
    pass.data_src = DataSrcBinv;
    return pass;
  endfunction

  // Load a pass while the tracker is idle; it may ask from the next cycle on
  task automatic load(input int tracker, input pipe_op_t pass);
    if (asking[tracker]) begin
      $fatal(1, "FAIL testbench loads tracker %0d while it asks", tracker);
    end
    issue_op[tracker]  = pass;
    loaded_at[tracker] = cycle;
  endtask

  task automatic ask(input int tracker);
    if (asking[tracker] || loaded_at[tracker] >= cycle || granted_at[tracker] == cycle - 1) begin
      $fatal(1, "FAIL testbench: tracker %0d may not ask in cycle %0d", tracker, cycle);
    end
    asking[tracker] = 1'b1;
  endtask

  task automatic offer_binv(input pipe_op_t pass);
    if (binv_valid || binv_taken_at == cycle - 1) begin
      $fatal(1, "FAIL testbench: no back-invalidation pass may be offered in cycle %0d", cycle);
    end
    binv_valid = 1'b1;
    binv_op    = pass;
  endtask

  function automatic bit just_granted(input int tracker);
    return granted_at[tracker] == cycle - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle log and the checks of every cycle
  // ---------------------------------------------------------------------------

  string    case_name;
  int       issued_by     [LogCycles];
  pipe_op_t issued_op     [LogCycles];
  bit       booked        [LogCycles];
  bit       last_issued;
  bit       last_booked;
  int       last_domain;

  int       rule_cycles;
  int       rule_passes;
  int       rule_pairs;
  int       rule_bookings;
  int       rule_room_bookings;
  int       rule_binv_passes;
  int       rule_errors;

  task automatic rule(input bit condition, input string message);
    if (!condition) rule_errors++;
    check(condition, $sformatf("case d, during %s: %s", case_name, message));
  endtask

  // Record the cycle's grant and check the rules that hold in every cycle
  task automatic observe();
    int  grants;
    int  winner;
    bit  binv_take;
    bit  taken;
    int  slot;

    slot               = cycle % LogCycles;
    issued_by[slot]    = NoPass;
    issued_op[slot]    = '0;
    booked[slot]       = 1'b0;
    if (!rst_n) begin
      last_issued = 1'b0;
      last_booked = 1'b0;
      return;
    end

    grants    = $countones(issue_gnt);
    winner    = -1;
    binv_take = binv_valid && binv_ready;
    taken     = op_valid && op_ready;
    for (int t = 0; t < Trackers; t++) begin
      if (issue_gnt[t]) winner = t;
    end
    rule_cycles++;

    rule(grants + int'(binv_take) <= 1, $sformatf("%0d tracker grants and back-invalidation take %0b",
                                                  grants, binv_take));
    rule((issue_gnt & ~issue_req) == '0, "grant to a tracker that does not ask");
    rule((grants != 0 || binv_take) == taken, $sformatf(
         "grant %0b and take %0b, but op_valid %0b with op_ready %0b", grants != 0, binv_take,
         op_valid, op_ready));
    if (winner >= 0) begin
      rule(op == issue_op[winner], $sformatf("operation differs from the pass of tracker %0d", winner));
    end
    if (binv_take) begin
      rule(op == binv_op, "operation differs from the back-invalidation pass");
    end
    rule(book == (taken && op.books_data), $sformatf(
         "book_o %0b for an issued pass with books_data %0b", book, taken && op.books_data));
    rule(!book || can_book, "booking without data-out credits");
    rule(!(book && last_booked), "bookings in adjacent cycles");
    rule(!(taken && op.books_room && !room), "room booking while room_i is low");
    if (taken && last_issued) begin
      rule_pairs++;
      rule(int'(op.domain) != last_domain, $sformatf(
           "two passes of domain %0d in adjacent cycles", last_domain));
    end

    if (taken) begin
      rule_passes++;
      if (op.books_data) rule_bookings++;
      if (op.books_room) rule_room_bookings++;
      if (binv_take) rule_binv_passes++;
      issued_by[slot] = binv_take ? BinvPass : winner;
      issued_op[slot] = op;
      booked[slot]    = book;
    end
    last_issued = taken;
    last_booked = book;
    last_domain = int'(op.domain);

    if (winner >= 0) granted_at[winner] = cycle;
    if (binv_take) binv_taken_at = cycle;
  endtask

  // Close the cycle, then move the models to the next one
  task automatic tick();
    @(negedge clk);
    observe();
    @(posedge clk);
    #1;
    cycle++;
    asked_last = asking;
    for (int t = 0; t < Trackers; t++) begin
      if (granted_at[t] == cycle - 1) asking[t] = 1'b0;
    end
    if (binv_taken_at == cycle - 1) binv_valid = 1'b0;
    op_ready = !(slot_gaps && cycle % FrameSlots == MigrationSlot);
  endtask

  function automatic string slot_text(input int at);
    int    slot;
    string text;
    slot = at % LogCycles;
    if (issued_by[slot] == NoPass) return "empty";
    text = $sformatf("%s of domain %0d from ", issued_op[slot].kind.name(), issued_op[slot].domain);
    if (issued_by[slot] == BinvPass) text = {text, "the back-invalidation buffer"};
    else text = {text, $sformatf("tracker %0d", issued_by[slot])};
    if (issued_op[slot].books_data) text = {text, ", books data-out cycles"};
    if (issued_op[slot].books_room) text = {text, ", books room"};
    return text;
  endfunction

  function automatic bit issued_from(input int at, input int tracker);
    return issued_by[at % LogCycles] == tracker;
  endfunction

  // Start a case from reset with every tracker idle
  task automatic restart(input string name);
    case_name     = name;
    rst_n         = 1'b0;
    asking        = '0;
    asked_last    = '0;
    issue_op      = '0;
    binv_valid    = 1'b0;
    binv_op       = '0;
    room          = 1'b0;
    can_book      = 1'b0;
    slot_gaps     = 1'b0;
    op_ready      = 1'b1;
    binv_taken_at = -10;
    for (int t = 0; t < Trackers; t++) begin
      loaded_at[t]  = -10;
      granted_at[t] = -10;
    end
    repeat (4) tick();
    rst_n = 1'b1;
    tick();
  endtask

  // Grant passes of one domain that book nothing, from two trackers in turn, so that every
  // older waiting pass of that domain is overtaken once by each
  task automatic own_domain_ramp(input string tag, input int first, input int second,
                                 input int count, output int grants);
    int tracker;
    int start;

    grants  = 0;
    tracker = first;
    while (grants < count) begin
      ask(tracker);
      start = cycle;
      do tick(); while (!just_granted(tracker) && cycle - start < GrantWait);
      if (!just_granted(tracker)) begin
        check(1'b0, $sformatf("%s: pass %0d of the ramp not granted within %0d cycles", tag,
                              grants + 1, GrantWait));
        return;
      end
      grants++;
      tracker = tracker == first ? second : first;
    end
  endtask

  // Run until every tracker and the back-invalidation buffer are idle
  task automatic drain(input string tag);
    int start;
    start = cycle;
    while ((asking != '0 || binv_valid) && cycle - start < DrainCycles) tick();
    check(asking == '0 && !binv_valid, $sformatf(
          "%s: %0d passes still waiting %0d cycles after the case", tag, $countones(asking) +
          int'(binv_valid), DrainCycles));
  endtask

  task automatic show_window(input string tag, input int from, input int to);
    for (int at = from; at <= to; at++) begin
      $display("[%0d] %s: cycle %0d: %s", cycle, tag, at, slot_text(at));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Case a: urgent write-back held by its domain's read
  // ---------------------------------------------------------------------------

  // An urgent write-back held after its domain's read must leave the held cycle to an allowed
  // room booking of another domain, and issues itself in the cycle after
  task automatic case_held_by_read();
    localparam int Domain = 1;
    localparam int Read = 0, Writeback = 1, RampA = 2, RampB = 3, OtherE = 4, OtherF = 5;
    int ramp_grants;
    int release_cycle;
    int other_grants;

    restart("a");
    $display("[%0d] case a: urgent write-back of domain %0d held by its domain's read", cycle,
             Domain);
    load(Read, tracker_pass(Read, PopRead, Domain));
    load(Writeback, tracker_pass(Writeback, PopWriteback, Domain));
    load(RampA, tracker_pass(RampA, PopSfUpdate, Domain));
    load(RampB, tracker_pass(RampB, PopSfUpdate, Domain));
    load(OtherE, tracker_pass(OtherE, PopWriteback, 2));
    load(OtherF, tracker_pass(OtherF, PopWriteback, 3));
    slot_gaps = 1'b1;
    tick();

    // Queue the read, the write-back and the younger write-backs, none with its resources
    ask(Read);
    tick();
    ask(Writeback);
    tick();
    ask(OtherE);
    ask(OtherF);
    tick();

    // Overtake both passes of domain 1 K times
    own_domain_ramp("case a", RampA, RampB, UrgentAfter, ramp_grants);
    $display("[%0d] case a: %0d passes of domain %0d granted past the waiting read and write-back",
             cycle, ramp_grants, Domain);
    slot_gaps = 1'b0;
    repeat (SettleCycles) tick();
    check(asking[Read] && asking[Writeback] && asking[OtherE] && asking[OtherF],
          "case a: a waiting pass was granted without its resources");

    // Give credits and room together
    release_cycle = cycle;
    can_book      = 1'b1;
    room          = 1'b1;
    repeat (3) tick();
    show_window("case a", release_cycle, release_cycle + 2);

    check(issued_from(release_cycle, Read) && booked[release_cycle % LogCycles], $sformatf(
          "case a: cycle n: %s, expected the older read of domain 1 with a booking",
          slot_text(release_cycle)));
    check(issued_by[(release_cycle + 1) % LogCycles] inside {OtherE, OtherF} &&
          issued_op[(release_cycle + 1) % LogCycles].books_room &&
          int'(issued_op[(release_cycle + 1) % LogCycles].domain) != Domain, $sformatf(
          "case a: cycle n+1: %s, expected a room booking of another domain",
          slot_text(release_cycle + 1)));
    check(issued_from(release_cycle + 2, Writeback), $sformatf(
          "case a: cycle n+2: %s, expected the urgent write-back", slot_text(release_cycle + 2)));

    drain("case a");
    other_grants = int'(granted_at[OtherE] > release_cycle) + int'(granted_at[OtherF] > release_cycle);
    $display("[%0d] case a: read at cycle n = %0d, write-backs of other domains at %0d and %0d, urgent write-back at %0d, %0d of 2 other write-backs granted",
             cycle, release_cycle, granted_at[OtherE], granted_at[OtherF], granted_at[Writeback],
             other_grants);
  endtask

  // ---------------------------------------------------------------------------
  // Case b: urgent write-back held by its domain's back-invalidation pass
  // ---------------------------------------------------------------------------

  // An urgent write-back keeps back every younger pass of its domain, so the back-invalidation
  // pass is offered in the cycle of the write-back's K-th overtake, a younger read of another
  // domain granted while the write-back has room and is not held. That overtake is counted a
  // cycle late, so the back-invalidation pass issues just before the write-back turns urgent
  // and holds it in its first urgent cycle.
  task automatic case_held_by_binv();
    localparam int Domain = 1;
    localparam int Writeback = 0, RampA = 1, RampB = 2, OtherE = 3, OtherF = 4, ReadG = 5;
    int ramp_grants;
    int read_cycle;
    int take_cycle;

    restart("b");
    $display("[%0d] case b: urgent write-back of domain %0d held by its domain's back-invalidation pass",
             cycle, Domain);
    load(Writeback, tracker_pass(Writeback, PopWriteback, Domain));
    load(RampA, tracker_pass(RampA, PopSfUpdate, Domain));
    load(RampB, tracker_pass(RampB, PopSfUpdate, Domain));
    load(OtherE, tracker_pass(OtherE, PopWriteback, 2));
    load(OtherF, tracker_pass(OtherF, PopWriteback, 3));
    load(ReadG, tracker_pass(ReadG, PopRead, 4));
    slot_gaps = 1'b1;
    tick();

    // Queue the write-back and the younger passes, none with its resources
    ask(Writeback);
    tick();
    ask(OtherE);
    ask(OtherF);
    tick();
    ask(ReadG);
    tick();

    // Overtake the write-back K - 1 times with passes of its domain
    own_domain_ramp("case b", RampA, RampB, UrgentAfter - 1, ramp_grants);
    $display("[%0d] case b: %0d passes of domain %0d granted past the waiting write-back", cycle,
             ramp_grants, Domain);
    slot_gaps = 1'b0;
    repeat (SettleCycles) tick();
    check(asking[Writeback] && asking[OtherE] && asking[OtherF] && asking[ReadG],
          "case b: a waiting pass was granted without its resources");

    // Let the read of domain 4 overtake the write-back with room, and offer the
    // back-invalidation pass of domain 1 beside it for the cycle after
    read_cycle = cycle;
    take_cycle = read_cycle + 1;
    room       = 1'b1;
    can_book   = 1'b1;
    offer_binv(binv_pass(0, Domain));
    repeat (4) tick();
    show_window("case b", read_cycle, read_cycle + 3);

    check(issued_from(read_cycle, ReadG), $sformatf(
          "case b: cycle n-1: %s, expected the read of domain 4, so the case was not made",
          slot_text(read_cycle)));
    check(issued_by[take_cycle % LogCycles] == BinvPass, $sformatf(
          "case b: cycle n: %s, expected the back-invalidation pass of domain 1, so the case was not made",
          slot_text(take_cycle)));
    check(!issued_op[(take_cycle + 1) % LogCycles].books_room, $sformatf(
          "case b: cycle n+1: %s, expected no younger room booking", slot_text(take_cycle + 1)));
    check(issued_from(take_cycle + 2, Writeback), $sformatf(
          "case b: cycle n+2: %s, expected the urgent write-back", slot_text(take_cycle + 2)));

    drain("case b");
    $display("[%0d] case b: read of domain 4 at cycle %0d, back-invalidation pass at n = %0d, urgent write-back at %0d, write-backs of other domains at %0d and %0d",
             cycle, read_cycle, binv_taken_at, granted_at[Writeback], granted_at[OtherE],
             granted_at[OtherF]);
  endtask

  // ---------------------------------------------------------------------------
  // Case c: urgent read held by its domain's write-back
  // ---------------------------------------------------------------------------

  // A held urgent read keeps back the younger reads of other domains, while a younger pass of
  // another domain that books nothing takes the held cycle
  task automatic case_held_read();
    localparam int Domain = 1;
    localparam int Writeback = 0, Read = 1, RampA = 2, RampB = 3, ReadE = 4, ReadF = 5;
    localparam int Update = 6;
    int ramp_grants;
    int release_cycle;

    restart("c");
    $display("[%0d] case c: urgent read of domain %0d held by its domain's write-back", cycle,
             Domain);
    load(Writeback, tracker_pass(Writeback, PopWriteback, Domain));
    load(Read, tracker_pass(Read, PopRead, Domain));
    load(RampA, tracker_pass(RampA, PopSfUpdate, Domain));
    load(RampB, tracker_pass(RampB, PopSfUpdate, Domain));
    load(ReadE, tracker_pass(ReadE, PopRead, 2));
    load(ReadF, tracker_pass(ReadF, PopRead, 3));
    load(Update, tracker_pass(Update, PopSfUpdate, 4));
    slot_gaps = 1'b1;
    tick();

    // Queue the write-back, the read and the younger reads without room or credits
    ask(Writeback);
    tick();
    ask(Read);
    tick();
    ask(ReadE);
    tick();
    ask(ReadF);
    tick();

    own_domain_ramp("case c", RampA, RampB, UrgentAfter, ramp_grants);
    $display("[%0d] case c: %0d passes of domain %0d granted past the waiting write-back and read",
             cycle, ramp_grants, Domain);
    slot_gaps = 1'b0;
    repeat (SettleCycles) tick();
    check(asking[Writeback] && asking[Read] && asking[ReadE] && asking[ReadF],
          "case c: a waiting pass was granted without its resources");

    // Give room first, then credits in the held cycle
    release_cycle = cycle;
    room          = 1'b1;
    ask(Update);
    tick();
    can_book = 1'b1;
    repeat (2) tick();
    show_window("case c", release_cycle, release_cycle + 2);

    check(issued_from(release_cycle, Writeback), $sformatf(
          "case c: cycle n: %s, expected the urgent write-back of domain 1",
          slot_text(release_cycle)));
    check(!issued_op[(release_cycle + 1) % LogCycles].books_data &&
          !booked[(release_cycle + 1) % LogCycles], $sformatf(
          "case c: cycle n+1: %s, expected no younger read", slot_text(release_cycle + 1)));
    check(issued_from(release_cycle + 1, Update), $sformatf(
          "case c: cycle n+1: %s, expected the filter update of domain 4",
          slot_text(release_cycle + 1)));
    check(issued_from(release_cycle + 2, Read) && booked[(release_cycle + 2) % LogCycles],
          $sformatf("case c: cycle n+2: %s, expected the urgent read with a booking",
                    slot_text(release_cycle + 2)));

    drain("case c");
    $display("[%0d] case c: write-back at cycle n = %0d, filter update at %0d, urgent read at %0d, reads of other domains at %0d and %0d",
             cycle, release_cycle, granted_at[Update], granted_at[Read], granted_at[ReadE],
             granted_at[ReadF]);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    cycle  = 0;
    errors = 0;
    rst_n  = 1'b0;
    asking = '0;
    asked_last = '0;
    issue_op   = '0;
    binv_valid = 1'b0;
    binv_op    = '0;
    room       = 1'b0;
    can_book   = 1'b0;
    op_ready   = 1'b1;
    slot_gaps  = 1'b0;
    @(posedge clk);
    #1;

    case_held_by_read();
    case_held_by_binv();
    case_held_read();

    // Report the checks of every cycle, which must have seen each kind of pass
    case_name = "the end";
    $display("[%0d] case d: %0d cycles, %0d passes (%0d bookings, %0d room bookings, %0d back-invalidation), %0d adjacent pairs, %0d rule failures",
             cycle, rule_cycles, rule_passes, rule_bookings, rule_room_bookings,
             rule_binv_passes, rule_pairs, rule_errors);
    check(rule_bookings > 0 && rule_room_bookings > 0 && rule_binv_passes > 0 && rule_pairs > 0,
          "case d: the cycle rules did not see every kind of pass");

    if (errors != 0) begin
      $fatal(1, "FAIL %0d checks failed", errors);
    end
    $display("PASS tb_home_issue after %0d cycles", cycle);
    $finish;
  end

endmodule
