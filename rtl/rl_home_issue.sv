// Tracker pass issue arbiter

module rl_home_issue
  import rl_pkg::*;
  import rl_onehot_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned Trackers = Cfg.NumTrackers
) (
    input logic clk_i,
    input logic rst_ni,

    // Tracker passes
    input  logic     [Trackers-1:0] issue_req_i,
    input  pipe_op_t [Trackers-1:0] issue_op_i,
    output logic     [Trackers-1:0] issue_gnt_o,

    // Back-invalidation passes
    input  logic     binv_op_valid_i,
    input  pipe_op_t binv_op_i,
    output logic     binv_op_ready_o,

    // Tag pipeline and data-out booking
    output logic     op_valid_o,
    input  logic     op_ready_i,
    input  logic     room_i,
    output pipe_op_t op_o,
    input  logic     can_book_i,
    output logic     book_o
);

  logic                      booked_last;
  logic                      binv_turn;
  logic                      binv_selected;
  logic       [Trackers-1:0] issue_grant;
  logic                      issue_any;

  logic                      reads_waiting;
  logic                      writebacks_waiting;
  logic                      last_read;
  logic                      read_turn;
  logic                      booking_open;

  // Hold every pass of the domain whose pass issued in the last cycle. The tag pipeline's lookup
  // at P4 then never needs the write of a pass of its own domain at P5. The domain is kept in a
  // register of its own, loaded only at issue, so that the compares do not load the issue path.
  logic                      held_valid;
  domain_id_t                held_domain;
  logic       [Trackers-1:0] issue_held;
  logic       [Trackers-1:0] issue_open;
  logic                      binv_open;

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      issue_held[t] = issue_req_i[t] && held_valid && (issue_op_i[t].domain == held_domain);
    end
  end

  assign issue_open = issue_req_i & ~issue_held;
  assign binv_open  = binv_op_valid_i && !(held_valid && (binv_op_i.domain == held_domain));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid  <= 1'b0;
      held_domain <= '0;
    end else begin
      held_valid <= op_valid_o && op_ready_i;
      if (op_valid_o && op_ready_i) begin
        held_domain <= op_o.domain;
      end
    end
  end

  // Find booking passes and write-back passes that wait to issue
  always_comb begin
    reads_waiting      = 1'b0;
    writebacks_waiting = 1'b0;
    for (int t = 0; t < Trackers; t++) begin
      if (issue_open[t] && issue_op_i[t].books_data) reads_waiting = 1'b1;
      if (issue_open[t] && issue_op_i[t].kind == PopWriteback) writebacks_waiting = 1'b1;
    end
  end

  // Find the passes of each class that can issue in a cycle of their class. Reads and upgrades
  // book data-out cycles and the other passes take the cycles between them. A pass that can
  // place a line waits for buffer room.
  localparam int unsigned Classes = 2;
  localparam int unsigned ClassOther = 0;
  localparam int unsigned ClassBooking = 1;

  logic [ Classes-1:0][Trackers-1:0] class_req;
  logic [ Classes-1:0][Trackers-1:0] class_held;
  logic [ Classes-1:0][Trackers-1:0] class_ready;
  logic [Trackers-1:0]               room_ready;

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      class_req[ClassBooking][t] = issue_req_i[t] && issue_op_i[t].books_data;
      class_req[ClassOther][t]   = issue_req_i[t] && !issue_op_i[t].books_data;
      room_ready[t]              = room_i || !issue_op_i[t].books_room;
    end
  end

  for (genvar c = 0; c < Classes; c++) begin : gen_class_ready
    assign class_held[c]  = class_req[c] & issue_held;
    assign class_ready[c] = class_req[c] & ~issue_held & room_ready;
  end

  // Give a cycle that could book to the other passes when the last tracker pass was a read
  // and a write-back waits. Slot 7 never books, so reads alone would take every first slot of a
  // frame and leave write-backs three slots in seven. Fills and snoop data keep yielding to
  // reads, which start the misses. A write-back that waits for buffer room does not hold the
  // reads back.
  //
  // Also give it to them when a back-invalidation pass has issued since that read. Otherwise
  // reads and back-invalidation passes of other domains alternate with no cycle between them,
  // and a waiting fill, snoop-data or filter-update pass never issues.
  logic binv_after_read;
  logic others_ready;

  assign others_ready = (class_ready[ClassOther] != '0);
  assign read_turn = !last_read || !((writebacks_waiting && room_i) ||
      (binv_after_read && others_ready));
  assign booking_open = reads_waiting && can_book_i && !booked_last && read_turn;

  // Grant round robin within each class, with a pointer for each class that moves only on a
  // grant of its class. A held pass that the pointer moves past is kept in the class's kept
  // mask. Kept passes are granted ahead of the round-robin order, lowest index first, and the
  // pointer stays where it is on such a grant. A kept bit is cleared when its pass issues or
  // goes away.
  //
  // The pickers see no booking_open term. It only selects between the two class grants, so the
  // cycle class stays off the picker's prefix chains. Both candidate pointers are registered with
  // the choice between them, which is made in the next cycle, off the grant.
  logic [Classes-1:0][Trackers-1:0] class_pointer;
  logic [Classes-1:0][Trackers-1:0] base_pointer_q;
  logic [Classes-1:0][Trackers-1:0] masked_pointer_q;
  logic [Classes-1:0][Trackers-1:0] ready_pointer_q;
  logic [Classes-1:0]               pointer_moved_q;
  logic [Classes-1:0]               pointer_masked_q;
  logic [Classes-1:0]               class_masked;
  logic [Classes-1:0][Trackers-1:0] kept_q;
  logic [Classes-1:0][Trackers-1:0] class_grant;
  logic [Classes-1:0][Trackers-1:0] class_masked_above;
  logic [Classes-1:0][Trackers-1:0] class_ready_above;
  logic [Classes-1:0][Trackers-1:0] class_kept_next;
  logic [Classes-1:0]               class_from_kept;
  logic [Classes-1:0]               class_any;
  logic [Classes-1:0]               class_advance;
  logic                             issue_advance;

  for (genvar c = 0; c < Classes; c++) begin : gen_class
    logic [  Trackers-1:0] kept_ready;
    logic [  Trackers-1:0] masked;
    logic [  Trackers-1:0] masked_above;
    logic [  Trackers-1:0] ready_above;
    logic [  Trackers-1:0] passed;

    // Pick a kept pass first, then round robin from the pointer. One lowest-bit search runs
    // over the three candidate sets in priority order, so no select waits on a set being empty.
    logic [3*Trackers-1:0] order;
    logic [3*Trackers-1:0] order_first;

    assign class_pointer[c] = !pointer_moved_q[c] ? base_pointer_q[c]
        : pointer_masked_q[c] ? masked_pointer_q[c] : ready_pointer_q[c];
    assign kept_ready = class_ready[c] & kept_q[c];
    assign masked = class_ready[c] & class_pointer[c];
    assign class_masked[c] = (masked != '0);
    assign class_from_kept[c] = (kept_ready != '0);
    assign class_any[c] = (class_ready[c] != '0);
    assign order = {class_ready[c], masked, kept_ready};
    assign order_first = rl_onehot#(3 * Trackers)::lowest(order);
    assign class_grant[c] = order_first[Trackers-1:0] | order_first[2*Trackers-1:Trackers]
        | order_first[3*Trackers-1:2*Trackers];

    // Move the pointer past a round-robin grant
    assign masked_above = rl_onehot#(Trackers)::above(masked);
    assign ready_above = rl_onehot#(Trackers)::above(class_ready[c]);
    assign class_masked_above[c] = masked_above;
    assign class_ready_above[c] = ready_above;

    // Keep the held passes between the pointer and a round-robin grant
    assign passed = (masked != '0) ? (class_pointer[c] & ~(masked | masked_above))
        : (class_pointer[c] | ~(class_ready[c] | ready_above));
    assign class_kept_next[c] = class_from_kept[c] ? kept_q[c]
        : (kept_q[c] | (class_held[c] & passed));
  end

  assign class_advance[ClassBooking] = issue_advance && booking_open;
  assign class_advance[ClassOther]   = issue_advance && !booking_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_pointer_q   <= '1;
      masked_pointer_q <= '1;
      ready_pointer_q  <= '1;
      pointer_moved_q  <= '0;
      pointer_masked_q <= '0;
      kept_q           <= '0;
    end else begin
      for (int c = 0; c < Classes; c++) begin
        if (class_advance[c]) begin
          base_pointer_q[c]   <= class_pointer[c];
          masked_pointer_q[c] <= class_masked_above[c];
          ready_pointer_q[c]  <= class_ready_above[c];
          pointer_moved_q[c]  <= !class_from_kept[c];
          pointer_masked_q[c] <= class_masked[c];
          kept_q[c]           <= class_kept_next[c] & ~class_grant[c] & class_req[c];
        end else begin
          kept_q[c] <= kept_q[c] & class_req[c];
        end
      end
    end
  end

  assign issue_grant = booking_open ? class_grant[ClassBooking] : class_grant[ClassOther];
  assign issue_any = booking_open ? class_any[ClassBooking] : class_any[ClassOther];
  assign issue_advance = op_ready_i && !binv_selected && issue_any;

  // Select the granted pass with the one-hot grant, which is shorter than a mux by index
  pipe_op_t issue_selected;

  rl_onehot_mux #(
      .Count(Trackers),
      .T    (pipe_op_t)
  ) u_issue_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(issue_grant),
      .data_i  (issue_op_i),
      .data_o  (issue_selected)
  );

  // Alternate with the back-invalidation buffer when both wait
  assign binv_selected = binv_open && (binv_turn || !issue_any);
  assign op_valid_o = binv_open || issue_any;
  assign op_o = binv_selected ? binv_op_i : issue_selected;
  assign binv_op_ready_o = op_ready_i && binv_selected;
  assign issue_gnt_o = (op_ready_i && !binv_selected) ? issue_grant : '0;
  assign book_o = op_valid_o && op_ready_i && op_o.books_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      booked_last     <= 1'b0;
      binv_turn       <= 1'b0;
      last_read       <= 1'b0;
      binv_after_read <= 1'b0;
    end else begin
      booked_last <= book_o;
      if (op_ready_i && op_valid_o) begin
        binv_turn <= !binv_selected && binv_op_valid_i;
      end
      if (issue_gnt_o != '0) begin
        last_read       <= op_o.books_data;
        binv_after_read <= 1'b0;
      end else if (op_ready_i && binv_selected) begin
        binv_after_read <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Never book in two adjacent cycles, and only with two free credits
  assert property (@(posedge clk_i) disable iff (!rst_ni) book_o |=> !book_o)
  else $error("rl_home_issue: bookings in adjacent cycles");
  assert property (@(posedge clk_i) disable iff (!rst_ni) book_o |-> can_book_i)
  else $error("rl_home_issue: booking without data credits");

  // Issue a pass that can place a line only with buffer room booked for it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_o && op_ready_i && op_o.books_room |-> room_i)
  else $error("rl_home_issue: pass that can place a line issued without buffer room");

  // Never issue two passes of one domain in adjacent cycles, checked against the held domain
  // and again against the issued pass itself, so a fault in the held register is seen too
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_o && op_ready_i |-> !(held_valid && (op_o.domain == held_domain)))
  else $error("rl_home_issue: two passes of domain %0d issued in adjacent cycles", op_o.domain);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_o && op_ready_i ##1 op_valid_o && op_ready_i
                   |-> op_o.domain != $past(op_o.domain))
  else $error("rl_home_issue: pass of domain %0d issued right after one of its own", op_o.domain);

  // Grant within each class as the reference does: a kept pass first, lowest index, otherwise
  // the first ready pass at or after the pointer. The pointer moves past a round-robin grant and
  // the kept mask gains the held passes that it moved past.
  logic [Classes-1:0][Trackers-1:0] passed_reference;
  logic [Classes-1:0][Trackers-1:0] pointer_reference;
  logic [Classes-1:0][Trackers-1:0] kept_reference;
  logic [Classes-1:0][Trackers-1:0] grant_from;

  for (genvar c = 0; c < Classes; c++) begin : gen_class_reference
    assign grant_from[c] = class_grant[c] | rl_onehot#(Trackers)::above(class_grant[c]);
    assign passed_reference[c] = ((class_grant[c] & class_pointer[c]) != '0)
        ? (class_pointer[c] & ~grant_from[c]) : (class_pointer[c] | ~grant_from[c]);
    assign pointer_reference[c] = class_from_kept[c] ? class_pointer[c] : rl_onehot#(Trackers)::above(
        class_grant[c]
    );
    assign kept_reference[c] = (kept_q[c] | (class_from_kept[c] ? '0
        : (class_held[c] & passed_reference[c]))) & ~class_grant[c] & class_req[c];

    assert property (@(posedge clk_i) disable iff (!rst_ni) class_any[c] |-> $onehot(
        class_grant[c]
    ) && ((class_grant[c] & ~class_ready[c]) == '0) &&
        ((class_ready[c] & kept_q[c]) != '0 ? (class_grant[c] == rl_onehot#(Trackers)::lowest(
        class_ready[c] & kept_q[c]
    )) : ((class_ready[c] & passed_reference[c]) == '0)))
    else $error("rl_home_issue: class %0d grant %h differs from the reference", c, class_grant[c]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     class_advance[c] |=> class_pointer[c] == $past(
        pointer_reference[c]
    ))
    else $error("rl_home_issue: class %0d pointer differs from the reference", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni) class_advance[c] |=> kept_q[c] == $past(
        kept_reference[c]
    ))
    else $error("rl_home_issue: class %0d kept mask differs from the reference", c);
    assert property (@(posedge clk_i) disable iff (!rst_ni) !class_advance[c] |=> $stable(
        class_pointer[c]
    ) && kept_q[c] == $past(
        kept_q[c] & class_req[c]
    ))
    else $error("rl_home_issue: class %0d pointer or kept mask moved without a grant", c);

    // Keep only passes of the class that waited in the cycle before
    assert property (@(posedge clk_i) disable iff (!rst_ni) (kept_q[c] & ~$past(
        class_req[c]
    )) == '0)
    else $error("rl_home_issue: class %0d kept mask holds no pass (%h)", c, kept_q[c]);
  end

  // Grant one allowed pass at most
  logic [Trackers-1:0] allowed_reference;

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      allowed_reference[t] = issue_open[t] && (room_i || !issue_op_i[t].books_room) &&
          (issue_op_i[t].books_data ? (can_book_i && !booked_last && read_turn) : !booking_open);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      issue_grant
  ) && (issue_grant & ~allowed_reference) == '0 && (issue_any == (allowed_reference != '0)))
  else
    $error(
        "rl_home_issue: issue grant %h outside the allowed passes %h",
        issue_grant,
        allowed_reference
    );

  // Spend a cycle open to bookings on a booking pass or the back-invalidation buffer
  assert property (@(posedge clk_i) disable iff (!rst_ni) booking_open && (issue_gnt_o != '0)
                   |-> op_o.books_data)
  else $error("rl_home_issue: other pass issued while a booking could issue");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
