// Issue arbiter wait bound

module rl_check_issue
  import rl_pkg::*;
#(
    parameter int unsigned Trackers = 4,
    parameter int unsigned UrgentAfter = Trackers - 1,
    localparam int unsigned OvertakeWidth = $clog2(UrgentAfter + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    // Arbiter ports
    input logic     [Trackers-1:0] issue_req_i,
    input pipe_op_t [Trackers-1:0] issue_op_i,
    input logic     [Trackers-1:0] issue_gnt_i,
    input logic                    binv_op_valid_i,
    input logic                    binv_op_ready_i,
    input logic                    op_valid_i,
    input logic                    op_ready_i,
    input logic                    room_i,
    input pipe_op_t                op_i,
    input logic     [Trackers-1:0] can_book_i,
    input logic                    book_i,

    // Arbiter state
    input logic       [Trackers-1:0]                    waiting_i,
    input logic       [Trackers-1:0][     Trackers-1:0] older_q_i,
    input logic       [Trackers-1:0][     Trackers-1:0] older_i,
    input logic       [Trackers-1:0][OvertakeWidth-1:0] overtaken_i,
    input logic       [Trackers-1:0]                    urgent_q_i,
    input logic       [Trackers-1:0]                    urgent_i,
    input logic                                         binv_waiting_i,
    input logic       [Trackers-1:0]                    binv_older_q_i,
    input logic       [Trackers-1:0]                    is_read_q_i,
    input logic       [Trackers-1:0]                    books_room_q_i,
    input logic                                         held_valid_i,
    input domain_id_t                                   held_domain_i
);

  localparam int unsigned T = Trackers;
  localparam int unsigned K = UrgentAfter;
  localparam int unsigned GrantBound = (T - 1) + (K + 1);
  localparam int unsigned SlotBound = 2 * (T + K + 1) + 1;
  localparam int unsigned CountWidth = $clog2(SlotBound + 2);

  typedef logic [CountWidth-1:0] count_t;

  // Track the port history
  logic       [T-1:0] waiting;
  logic               binv_waiting_q;
  logic               issued_q;
  logic               tracker_issued_q;
  domain_id_t         issued_domain_q;
  logic       [T-1:0] read_q;
  logic       [T-1:0] room_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting          <= '0;
      binv_waiting_q   <= 1'b0;
      issued_q         <= 1'b0;
      tracker_issued_q <= 1'b0;
    end else begin
      waiting          <= issue_req_i & ~issue_gnt_i;
      binv_waiting_q   <= binv_op_valid_i && !binv_op_ready_i;
      issued_q         <= op_valid_i && op_ready_i;
      tracker_issued_q <= issue_gnt_i != '0;
    end
    issued_domain_q <= op_i.domain;
    for (int t = 0; t < T; t++) begin
      read_q[t] <= issue_op_i[t].books_data;
      room_q[t] <= issue_op_i[t].books_room;
    end
  end

  // Find each pass's resources, its hold, and whether the back-invalidation pass is older. The
  // back-invalidation pass is older than a tracker pass when it waited in the cycle before the
  // tracker pass came fresh.
  logic [T-1:0] fresh;
  logic [T-1:0] resourced;
  logic [T-1:0] held;
  logic [T-1:0] binv_before;
  logic [T-1:0] binv_before_q;

  assign fresh = issue_req_i & ~waiting;

  always_comb begin
    for (int t = 0; t < T; t++) begin
      resourced[t] = (room_i || !issue_op_i[t].books_room)
          && (!issue_op_i[t].books_data || can_book_i[t]);
      held[t] = issued_q && (issue_op_i[t].domain == issued_domain_q);
      if (fresh[t]) binv_before[t] = binv_waiting_q;
      else if (!binv_waiting_q) binv_before[t] = 1'b0;
      else binv_before[t] = binv_before_q[t];
    end
  end

  always_ff @(posedge clk_i) binv_before_q <= binv_before;

  // Find the passes that wait on an older urgent pass. An urgent pass keeps back the younger
  // passes of its own domain, and the younger bookings or room bookings when it books them, and
  // an urgent booking pass that is not held blocks every younger pass while it waits for credits.
  // While it lacks its resources those cycles count toward its own wait, and while it is held
  // they count as held cycles of the passes that it keeps back. Row t of each relation lists the
  // passes p that act on pass t, so that each step works on whole rows.
  //
  // When a tracker pass set the hold and every urgent pass is held, the urgent passes let the
  // younger room bookings of other domains go, so those passes neither wait on them nor count
  // their held cycles as their own. After a back-invalidation pass they keep them back as before.
  logic [T-1:0]        books_data;
  logic [T-1:0]        books_room;
  logic [T-1:0][T-1:0] older_than;
  logic [T-1:0][T-1:0] same_domain;
  logic [T-1:0][T-1:0] keeps;
  logic [T-1:0][T-1:0] blocks;
  logic [T-1:0]        room_keepers;
  logic [T-1:0]        kept_back;
  logic [T-1:0]        held_behind;

  always_comb begin
    for (int t = 0; t < T; t++) begin
      books_data[t] = issue_op_i[t].books_data;
      books_room[t] = issue_op_i[t].books_room;
    end
    for (int t = 0; t < T; t++) begin
      for (int p = 0; p < T; p++) begin
        older_than[t][p]  = p != t && older_i[p][t];
        same_domain[t][p] = issue_op_i[p].domain == issue_op_i[t].domain;
      end
    end
    room_keepers = (tracker_issued_q && (urgent_i & ~held) == '0) ? books_room & ~held : books_room;
    for (int t = 0; t < T; t++) begin
      keeps[t] = urgent_i & older_than[t]
          & (same_domain[t] | (books_data[t] ? books_data : '0)
             | (books_room[t] ? room_keepers : '0));
      blocks[t] = keeps[t] | (urgent_i & older_than[t] & books_data & ~held);
    end
    kept_back   = '0;
    held_behind = held;
    if (urgent_i != '0) begin
      for (int round = 0; round < T; round++) begin
        for (int t = 0; t < T; t++) begin
          if ((blocks[t] & (~resourced | kept_back)) != '0) kept_back[t] = 1'b1;
          if ((keeps[t] & held_behind) != '0) held_behind[t] = 1'b1;
        end
      end
    end
  end

  // Sort each cycle's grants by age against each waiting pass
  logic [T-1:0] waits_on;
  logic [T-1:0] slot;
  logic [T-1:0] counted;
  logic [T-1:0] older_grant;
  logic [T-1:0] binv_older_grant;
  logic [T-1:0] younger_grant;

  always_comb begin
    for (int t = 0; t < T; t++) begin
      waits_on[t] = issue_req_i[t] && !issue_gnt_i[t];
      slot[t] = waits_on[t] && resourced[t] && !kept_back[t] && op_ready_i;
      counted[t] = slot[t] && !held_behind[t];
      binv_older_grant[t] = binv_op_ready_i && binv_before[t];
      older_grant[t] = (issue_gnt_i & older_than[t]) != '0;
      younger_grant[t] = (binv_op_ready_i && !binv_before[t])
          || ((issue_gnt_i & older_i[t] & ~(T'(1) << t)) != '0);
    end
  end

  // Sort each slot by what it is charged to. A slot with a grant of another pass is charged to
  // that grant. A slot without one is idle, and it is charged to the grant of the cycle before,
  // which held the pass, or the pass that keeps it back, or booked the data-out cycles. An idle
  // slot is late when that grant was of a younger pass and the arbiter counted no overtake for
  // it. An older pass then turned urgent in the slot, so late slots are charged to those turns,
  // and each older pass turns urgent once at most.
  logic [T-1:0] idle;
  logic [T-1:0] older_last;
  logic [T-1:0] younger_last;
  logic [T-1:0] counted_last;
  logic [T-1:0] resourced_last;
  logic         booked_last;
  logic [T-1:0] urgent_last;
  logic [T-1:0] overtakes;
  logic [T-1:0] charged;
  logic [T-1:0] late;
  logic [T-1:0] turned;
  logic [T-1:0][T-1:0] older_q_than;

  always_comb begin
    for (int t = 0; t < T; t++) begin
      for (int p = 0; p < T; p++) older_q_than[t][p] = p != t && older_q_i[p][t];
    end
    for (int t = 0; t < T; t++) begin
      idle[t] = slot[t] && (held_behind[t] || !(older_grant[t] || younger_grant[t]
                                                || binv_older_grant[t]));
      overtakes[t] = resourced_last[t] || held[t] || (issue_op_i[t].books_data && booked_last);
      charged[t] = !fresh[t] && younger_last[t] && (counted_last[t]
          || (idle[t] && !older_last[t] && overtakes[t] && !urgent_last[t]));
      late[t] = !fresh[t] && idle[t] && !older_last[t] && younger_last[t] && !counted_last[t]
          && (!overtakes[t] || urgent_last[t]);
      turned[t] = (waiting_i & older_q_than[t] & urgent_q_i & ~urgent_last) != '0;
    end
  end

  // Count the grants and the slots of each waiting pass, saturating, and the events that they
  // are charged to: every grant of an older pass, and the grants of younger passes that are
  // charged a slot
  count_t [T-1:0] grants;
  count_t [T-1:0] slots;
  count_t [T-1:0] older_grants;
  count_t [T-1:0] younger_grants;
  count_t [T-1:0] binv_grants;
  count_t [T-1:0] older_any;
  count_t [T-1:0] binv_older_any;
  count_t [T-1:0] idle_older;
  count_t [T-1:0] idle_younger;
  count_t [T-1:0] idle_fresh;
  count_t [T-1:0] younger_charged;
  count_t [T-1:0] idle_late;
  count_t [T-1:0] turns;

  function automatic count_t step(count_t base, logic add);
    return base + count_t'(add && base != '1);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < T; t++) begin
      if (!rst_ni || !waits_on[t]) begin
        grants[t]          <= '0;
        slots[t]           <= '0;
        older_grants[t]    <= '0;
        younger_grants[t]  <= '0;
        binv_grants[t]     <= '0;
        older_any[t]       <= '0;
        binv_older_any[t]  <= '0;
        idle_older[t]      <= '0;
        idle_younger[t]    <= '0;
        idle_fresh[t]      <= '0;
        younger_charged[t] <= '0;
        idle_late[t]       <= '0;
        turns[t]           <= '0;
      end else if (fresh[t]) begin
        grants[t]          <= step('0, counted[t] && (older_grant[t] || younger_grant[t]));
        slots[t]           <= step('0, slot[t]);
        older_grants[t]    <= step('0, counted[t] && older_grant[t]);
        younger_grants[t]  <= step('0, counted[t] && younger_grant[t]);
        binv_grants[t]     <= step('0, counted[t] && binv_older_grant[t]);
        older_any[t]       <= step('0, older_grant[t]);
        binv_older_any[t]  <= step('0, binv_older_grant[t]);
        idle_older[t]      <= '0;
        idle_younger[t]    <= '0;
        idle_fresh[t]      <= step('0, idle[t]);
        younger_charged[t] <= '0;
        idle_late[t]       <= '0;
        turns[t]           <= '0;
      end else begin
        grants[t] <= step(grants[t], counted[t] && (older_grant[t] || younger_grant[t]));
        slots[t] <= step(slots[t], slot[t]);
        older_grants[t] <= step(older_grants[t], counted[t] && older_grant[t]);
        younger_grants[t] <= step(younger_grants[t], counted[t] && younger_grant[t]);
        binv_grants[t] <= step(binv_grants[t], counted[t] && binv_older_grant[t]);
        older_any[t] <= step(older_any[t], older_grant[t]);
        binv_older_any[t] <= step(binv_older_any[t], binv_older_grant[t]);
        idle_older[t] <= step(idle_older[t], idle[t] && older_last[t]);
        idle_younger[t] <= step(
            idle_younger[t], idle[t] && !older_last[t] && younger_last[t] && !late[t]
        );
        idle_fresh[t] <= step(idle_fresh[t], idle[t] && !older_last[t] && !younger_last[t]);
        younger_charged[t] <= step(younger_charged[t], charged[t]);
        idle_late[t] <= step(idle_late[t], late[t]);
        turns[t] <= step(turns[t], turned[t]);
      end
    end
    older_last <= rst_ni ? (older_grant | binv_older_grant) & waits_on : '0;
    younger_last <= rst_ni ? younger_grant & waits_on : '0;
    counted_last <= rst_ni ? counted & younger_grant : '0;
    resourced_last <= rst_ni ? waits_on & resourced & {T{op_ready_i}} : '0;
    booked_last <= rst_ni && book_i;
    urgent_last <= rst_ni ? urgent_q_i & waiting_i : '0;
  end

  // Check the bounds and the invariants that carry them
  logic [T-1:0] grant_ok;
  logic [T-1:0] slot_ok;
  logic [T-1:0] history_ok;
  logic [T-1:0] overtake_ok;
  logic [T-1:0] count_ok;
  logic [T-1:0] older_ok;
  logic [T-1:0] younger_ok;
  logic [T-1:0] binv_ok;
  logic [T-1:0] charge_ok;

  always_comb begin
    for (int t = 0; t < T; t++) begin
      automatic int unsigned ahead = 0;
      automatic int unsigned calm = 0;
      automatic int unsigned older_events = int'(older_any[t]) + int'(binv_older_any[t]);
      for (int s = 0; s < T; s++) begin
        if (waiting_i[s] && older_q_than[t][s]) ahead++;
        if (waiting_i[s] && older_q_than[t][s] && !urgent_last[s]) calm++;
      end
      grant_ok[t] = grants[t] <= GrantBound;
      slot_ok[t] = slots[t] <= SlotBound;
      history_ok[t] = !waiting[t] || (is_read_q_i[t] == read_q[t] && books_room_q_i[t] == room_q[t]);
      overtake_ok[t] = overtaken_i[t] <= K && urgent_q_i[t] == (overtaken_i[t] == K)
          && (!waiting[t] || !urgent_last[t] || urgent_q_i[t]);
      count_ok[t] = waiting[t] ? (grants[t] == older_grants[t] + younger_grants[t]
                                   && older_grants[t] <= older_any[t]
                                   && binv_grants[t] <= binv_older_any[t])
                               : (grants[t] == '0 && slots[t] == '0 && older_any[t] == '0
                                  && binv_older_any[t] == '0 && younger_charged[t] == '0
                                  && !older_last[t] && !younger_last[t] && !counted_last[t]);
      older_ok[t] = !waiting[t] || (int'(older_any[t]) + ahead <= T - 1
          && int'(turns[t]) + calm <= T - 1
          && int'(binv_older_any[t]) + int'(binv_waiting_q && binv_before_q[t]) <= 1);
      younger_ok[t] = !waiting[t] || (younger_grants[t] <= K + 1
          && (urgent_q_i[t] || younger_grants[t] <= overtaken_i[t] + counted_last[t]));
      charge_ok[t] = !waiting[t] || (
          int'(slots[t]) == int'(grants[t]) + int'(binv_grants[t]) + int'(idle_older[t])
                            + int'(idle_younger[t]) + int'(idle_fresh[t]) + int'(idle_late[t])
          && idle_late[t] <= turns[t]
          && idle_fresh[t] <= 1
          && int'(idle_older[t]) + int'(older_last[t]) <= older_events
          && int'(younger_grants[t]) + int'(idle_younger[t])
             <= 2 * int'(younger_charged[t]) + int'(counted_last[t])
          && int'(younger_charged[t]) + int'(counted_last[t]) <= K + 1
          && (urgent_q_i[t] || younger_charged[t] <= overtaken_i[t]));
      binv_ok[t] = !binv_waiting_q || binv_before_q[t] == binv_older_q_i[t];
      for (int p = 0; p < T; p++) begin
        if (binv_waiting_q && waiting[p] && waiting[t] && p != t && older_q_i[p][t]
            && binv_older_q_i[p] && !binv_older_q_i[t])
          binv_ok[t] = 1'b0;
      end
    end
    if (waiting != waiting_i || binv_waiting_q != binv_waiting_i || issued_q != held_valid_i
        || (issued_q && issued_domain_q != held_domain_i))
      history_ok = '0;
  end

`ifdef FORMAL
  // Proof form: one clocked expression each. The slot job assumes the invariants, which the
  // other job proves.
`ifdef RL_FV_ISSUE_SLOTS
  assert property (@(posedge clk_i) !rst_ni || slot_ok == '1);
  always_comb begin
    if (rst_ni) begin
      assume (grant_ok == '1 && history_ok == '1 && overtake_ok == '1 && count_ok == '1);
      assume (older_ok == '1 && younger_ok == '1 && binv_ok == '1 && charge_ok == '1);
    end
  end
`else
  assert property (@(posedge clk_i) !rst_ni || grant_ok == '1);
  assert property (@(posedge clk_i) !rst_ni || history_ok == '1);
  assert property (@(posedge clk_i) !rst_ni || overtake_ok == '1);
  assert property (@(posedge clk_i) !rst_ni || count_ok == '1);
  assert property (@(posedge clk_i) !rst_ni || older_ok == '1);
  assert property (@(posedge clk_i) !rst_ni || younger_ok == '1);
  assert property (@(posedge clk_i) !rst_ni || binv_ok == '1);
  assert property (@(posedge clk_i) !rst_ni || charge_ok == '1);
`endif
`else
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_ok == '1)
  else $error("rl_check_issue: grant bound exceeded by trackers %h", ~grant_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_ok == '1)
  else $error("rl_check_issue: slot bound exceeded by trackers %h", ~slot_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) history_ok == '1)
  else $error("rl_check_issue: arbiter state differs from its port history at %h", ~history_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) overtake_ok == '1)
  else $error("rl_check_issue: overtake count out of range at %h", ~overtake_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_ok == '1)
  else $error("rl_check_issue: grant counts inconsistent at %h", ~count_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) older_ok == '1)
  else $error("rl_check_issue: older grants and older passes exceed their count at %h", ~older_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) younger_ok == '1)
  else $error("rl_check_issue: younger grants not matched by overtakes at %h", ~younger_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) binv_ok == '1)
  else $error("rl_check_issue: back-invalidation age differs at %h", ~binv_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) charge_ok == '1)
  else
    $error("rl_check_issue: slots not matched by the grants they are charged to at %h", ~charge_ok);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
