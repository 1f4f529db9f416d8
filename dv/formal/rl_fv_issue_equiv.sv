// Issue arbiter equivalence with its earlier form

module rl_fv_issue_equiv
  import rl_pkg::*;
#(
    parameter int unsigned FvTrackers = 3,
    // Let the domains take every value of their field, where the wait bound harness takes three
    parameter int unsigned FvDomains  = 2 ** $bits(domain_id_t)
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic     [FvTrackers-1:0] issue_req_i,
    input pipe_op_t [FvTrackers-1:0] issue_op_i,
    input logic                      binv_op_valid_i,
    input pipe_op_t                  binv_op_i,
    input logic                      op_ready_i,
    input logic                      room_i,
    input logic                      can_book_i
);

  function automatic rl_cfg_t fv_cfg();
    rl_cfg_t cfg;
    cfg = RlCfgSmall;
    cfg.NumTrackers = FvTrackers;
    return cfg;
  endfunction

  localparam rl_cfg_t Cfg = fv_cfg();
  localparam int unsigned T = FvTrackers;

  logic     [T-1:0]                       fresh;
  logic     [T-1:0][IssueFreshCopies-1:0] fresh_copies;

  logic     [T-1:0]                       issue_gnt;
  logic                                   binv_op_ready;
  logic                                   op_valid;
  pipe_op_t                               op;
  logic                                   book;

  logic     [T-1:0]                       prev_issue_gnt;
  logic                                   prev_binv_op_ready;
  logic                                   prev_op_valid;
  pipe_op_t                               prev_op;
  logic                                   prev_book;

  // Restructured arbiter
  rl_home_issue #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_req_i    (issue_req_i),
      .issue_fresh_i  (fresh_copies),
      .issue_op_i     (issue_op_i),
      .issue_gnt_o    (issue_gnt),
      .binv_op_valid_i(binv_op_valid_i),
      .binv_op_i      (binv_op_i),
      .binv_op_ready_o(binv_op_ready),
      .op_valid_o     (op_valid),
      .op_ready_i     (op_ready_i),
      .room_i         (room_i),
      .op_o           (op),
      .can_book_i     (can_book_i),
      .book_o         (book)
  );

  // Earlier arbiter, with every tracker's credit bit tied to the one bit
  rl_home_issue_prev #(
      .Cfg(Cfg)
  ) prev (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_req_i    (issue_req_i),
      .issue_fresh_i  (fresh_copies),
      .issue_op_i     (issue_op_i),
      .issue_gnt_o    (prev_issue_gnt),
      .binv_op_valid_i(binv_op_valid_i),
      .binv_op_i      (binv_op_i),
      .binv_op_ready_o(prev_binv_op_ready),
      .op_valid_o     (prev_op_valid),
      .op_ready_i     (op_ready_i),
      .room_i         (room_i),
      .op_o           (prev_op),
      .can_book_i     ({T{can_book_i}}),
      .book_o         (prev_book)
  );

  // Hold reset in the first cycle only
  logic init = 1'b1;

  always_ff @(posedge clk_i) init <= 1'b0;

  always_comb begin
    if (init)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // Track what the inputs must keep
  logic     [T-1:0] waiting_q;
  logic     [T-1:0] granted_q;
  logic             binv_taken_q;
  logic             binv_waiting_q;
  pipe_op_t [T-1:0] op_q;
  pipe_op_t         binv_q;

  always_ff @(posedge clk_i) begin
    waiting_q      <= rst_ni ? (issue_req_i & ~issue_gnt) : '0;
    granted_q      <= rst_ni ? issue_gnt : '0;
    binv_taken_q   <= rst_ni && binv_op_ready;
    binv_waiting_q <= rst_ni && binv_op_valid_i && !binv_op_ready;
    op_q           <= issue_op_i;
    binv_q         <= binv_op_i;
  end

  // Drive every copy of the fresh flags from the first cycle of each request
  assign fresh = issue_req_i & ~waiting_q;

  always_comb begin
    for (int t = 0; t < T; t++) begin
      fresh_copies[t] = {IssueFreshCopies{fresh[t]}};
    end
  end

  // Constrain the tracker passes as the wait bound harness does
  always_comb begin
    for (int t = 0; t < T; t++) begin
      if (granted_q[t]) assume (!issue_req_i[t]);
      if (issue_req_i[t]) assume (issue_op_i[t].domain == op_q[t].domain);
      if (waiting_q[t]) begin
        assume (issue_req_i[t]);
        assume (issue_op_i[t].kind == op_q[t].kind);
        assume (issue_op_i[t].books_data == op_q[t].books_data);
        assume (issue_op_i[t].books_room == op_q[t].books_room);
      end
      assume (issue_op_i[t].domain < FvDomains);
      assume (issue_op_i[t].books_data == (issue_op_i[t].kind inside {PopRead, PopUpgrade}));
      assume (!issue_op_i[t].books_data || !issue_op_i[t].books_room);
      if (issue_op_i[t].kind inside {PopWriteback, PopFill}) assume (issue_op_i[t].books_room);
    end
  end

  // Take the room flag from the kind as well, as the tracker loads it. The earlier arbiter read
  // flags decoded in the same cycle, and the later one reads registers asserted equal to them.
`ifndef RL_FV_EQUIV_ROOM_FREE
  always_comb begin
    for (int t = 0; t < T; t++) begin
      assume (issue_op_i[t].books_room == pass_books_room(issue_op_i[t].kind, issue_op_i[t].req));
    end
  end
`endif

  // Constrain the back-invalidation pass as the wait bound harness does
  always_comb begin
    if (binv_taken_q) assume (!binv_op_valid_i);
    if (binv_waiting_q) begin
      assume (binv_op_valid_i);
      assume (binv_op_i.domain == binv_q.domain);
    end
    assume (binv_op_i.domain < FvDomains);
    assume (!binv_op_i.books_data && !binv_op_i.books_room);
  end

  // Keep the trackers and the buffer from asking in the reset cycle, as their reset phases do not
  // ask, so the outputs are compared in that cycle too
  always_comb begin
    if (!rst_ni) assume (issue_req_i == '0 && !binv_op_valid_i);
  end

  // Compare every output in every cycle, the reset cycle included
  always_comb begin
    assert (issue_gnt == prev_issue_gnt);
    assert (binv_op_ready == prev_binv_op_ready);
    assert (op_valid == prev_op_valid);
    assert (op == prev_op);
    assert (book == prev_book);
  end

  // Match both arbiters' registers with the port history
  always_comb begin
    if (rst_ni) begin
      assert (waiting_q == dut.waiting_q && granted_q == dut.gnt_q);
      assert (waiting_q == prev.waiting_q && granted_q == prev.gnt_q);
      assert (binv_waiting_q == dut.binv_waiting_q && binv_taken_q == dut.binv_gnt_q);
      assert (binv_waiting_q == prev.binv_waiting_q && binv_taken_q == prev.binv_gnt_q);
      for (int t = 0; t < T; t++) begin
        if (waiting_q[t]) begin
          assert (op_q[t].books_data == dut.is_read_q[t]);
          assert (op_q[t].books_room == dut.books_room_q[t]);
        end
      end
    end
  end

  // Relate the later arbiter's register copies and kept-back matrix to the port history, as the
  // wait bound harness does
  localparam int unsigned ArbiterCopies = 4;

  logic [T-1:0] asked_q;

  assign asked_q = waiting_q | granted_q;

  always_comb begin
    if (rst_ni) begin
      assert (dut.gnt_copy_q == {ArbiterCopies{dut.gnt_q}});
      assert (dut.held_valid_copy_q == {ArbiterCopies{dut.held_valid}});
      assert (dut.held_domain_copy_q == {ArbiterCopies{dut.held_domain}});
      for (int t = 0; t < T; t++) begin
        logic of_domain;
        of_domain = 1'b1;
        for (int p = 0; p < T; p++) begin
          if (dut.urgent_q[p] && (waiting_q[p] || granted_q[p])
              && op_q[p].domain != op_q[t].domain)
            of_domain = 1'b0;
        end
        if (granted_q[t]) assert (dut.urgent_of_domain_q[t] == of_domain);
      end
      for (int t = 0; t < T; t++) begin
        assert (dut.domain_q[t] == op_q[t].domain);
        for (int p = 0; p < T; p++) begin
          logic same;
          logic related;
          same = op_q[t].domain == op_q[p].domain;
          related = same || (op_q[t].books_data && op_q[p].books_data)
              || (op_q[t].books_room && op_q[p].books_room);
          assert (dut.keeps_q[t][p] == (dut.urgent_q[p] && asked_q[p]
                                        && (asked_q[t] ? dut.older_q[p][t] && related : same)));
        end
      end
    end
  end

  // Keep the registers that both arbiters hold equal. The preferred domains differ where the
  // ready passes are of several domains, which is the only case in which neither reads them. The
  // overtake counts differ for a tracker that does not ask, because the later arbiter compares
  // its domain of the cycle before with the hold, and a pass clears its count in its first cycle.
  always_comb begin
    if (rst_ni) begin
      assert (dut.held_valid == prev.held_valid && dut.held_domain == prev.held_domain);
      assert (dut.older_q == prev.older_q && dut.binv_older_q == prev.binv_older_q);
      assert (dut.is_read_q == prev.is_read_q && dut.books_room_q == prev.books_room_q);
      assert (dut.counted_q == prev.counted_q);
      for (int t = 0; t < T; t++) begin
        if (waiting_q[t]) begin
          assert (dut.overtaken_q[t] == prev.overtaken_q[t]);
          assert (dut.urgent_q[t] == prev.urgent_q[t]);
        end
      end
      assert (dut.single_read_q == prev.single_read_q);
      assert (dut.single_other_q == prev.single_other_q);
      if (dut.single_read_q) assert (dut.read_domain_q == prev.read_domain_q);
      if (dut.single_other_q) assert (dut.other_domain_q == prev.other_domain_q);
      assert (dut.booked_last == prev.booked_last && dut.binv_turn == prev.binv_turn);
      assert (dut.last_read == prev.last_read && dut.binv_after_read == prev.binv_after_read);
    end
  end

  // Find a grant that passes a held urgent room booking after a tracker pass's hold
  logic passed_held;

  always_comb begin
    passed_held = 1'b0;
    for (int t = 0; t < T; t++) begin
      for (int p = 0; p < T; p++) begin
        if (issue_gnt[t] && dut.urgent[p] && dut.issue_held[p] && dut.older[p][t]
            && dut.books_room_q[p] && dut.books_room[t] && dut.urgent_all_held[0])
          passed_held = 1'b1;
      end
    end
  end

  // Reach the cases that set the restructured terms apart, so the comparison is not vacuous
  always_comb begin
    if (rst_ni) begin
      cover ((issue_gnt & dut.urgent) != '0);
      cover (book);
      cover (binv_op_ready && (dut.waiting_q & ~dut.binv_older_q) != '0);
      cover ((issue_req_i & dut.kept & ~dut.waiting_q) != '0 && issue_gnt != '0);
      cover ((dut.candidate & ~dut.unblocked_case[room_i]) != '0 && issue_gnt != '0);
      cover ((dut.allowed & ~dut.is_read & ~dut.prefer_other) != '0 && issue_gnt != '0 && !book);
      cover ((dut.allowed & dut.is_read & ~dut.prefer_read) != '0 && book);
      cover (passed_held);
    end
  end

endmodule
