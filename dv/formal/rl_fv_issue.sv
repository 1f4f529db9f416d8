// Issue arbiter wait bound

module rl_fv_issue
  import rl_pkg::*;
#(
    parameter int unsigned FvTrackers = 4,
    parameter int unsigned FvDomains  = 3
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

  logic     [T-1:0] issue_gnt;
  logic     [T-1:0] fresh;
  logic     [T-1:0][IssueFreshCopies-1:0] fresh_copies;
  logic             binv_op_ready;
  logic             op_valid;
  pipe_op_t         op;
  logic             book;

  rl_home_issue #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .issue_req_i      (issue_req_i),
      .issue_fresh_i    (fresh_copies),
      .issue_op_i       (issue_op_i),
      .issue_gnt_o      (issue_gnt),
      .binv_op_valid_i  (binv_op_valid_i),
      .binv_op_i        (binv_op_i),
      .binv_op_ready_o  (binv_op_ready),
      .op_valid_o       (op_valid),
      .op_ready_i       (op_ready_i),
      .room_i           (room_i),
      .op_o             (op),
      .can_book_i       (can_book_i),
      .book_o           (book)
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

  // Take the fresh flags as the trackers make them, the first cycle of each request
  assign fresh = issue_req_i & ~waiting_q;

  // Drive every copy of the fresh flags from the same decode, as the trackers do
  always_comb begin
    for (int t = 0; t < T; t++) begin
      fresh_copies[t] = {IssueFreshCopies{fresh[t]}};
    end
  end

  // Constrain the tracker passes. A tracker leaves its issue phase only on a grant and then waits
  // for its pass's result, and its request and pass kind are loaded in other phases only. A
  // request is loaded only while the tracker is idle, which it never leaves straight for the
  // issue phase, so an asking pass's domain is that of the cycle before.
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

  // Compare the port history with the arbiter's own registers
  logic ports_ok;

  always_comb begin
    ports_ok = waiting_q == dut.waiting_q && granted_q == dut.gnt_q
        && binv_waiting_q == dut.binv_waiting_q && binv_taken_q == dut.binv_gnt_q;
    for (int t = 0; t < T; t++) begin
      if (waiting_q[t] && (op_q[t].books_data != dut.is_read_q[t]
                           || op_q[t].books_room != dut.books_room_q[t]))
        ports_ok = 1'b0;
    end
  end

  // Restate the arbiter's age order, which it asserts under FORMAL, so that the slot job can
  // take it as given
  logic ages_ok;

  always_comb begin
    ages_ok = 1'b1;
    for (int i = 0; i < T; i++) begin
      for (int j = 0; j < T; j++) begin
        if (i != j && dut.waiting_q[i] && dut.waiting_q[j]) begin
          if (dut.older_q[i][j] == dut.older_q[j][i]) ages_ok = 1'b0;
          for (int k = 0; k < T; k++) begin
            if (k != i && k != j && dut.waiting_q[k] && dut.older_q[i][j] && dut.older_q[j][k]
                && !dut.older_q[i][k])
              ages_ok = 1'b0;
          end
        end
      end
    end
  end

  // Relate the arbiter's register copies and its kept-back matrix to the port history, as the
  // cycle before set them. The arbiter keeps four copies of each, and a wider or narrower copy
  // vector fails here.
  localparam int unsigned ArbiterCopies = 4;

  logic [T-1:0] asked_q;
  logic         copies_ok;

  assign asked_q = waiting_q | granted_q;

  always_comb begin
    copies_ok = 1'b1;
    if (dut.gnt_copy_q != {ArbiterCopies{dut.gnt_q}}
        || dut.held_valid_copy_q != {ArbiterCopies{dut.held_valid}}
        || dut.held_domain_copy_q != {ArbiterCopies{dut.held_domain}})
      copies_ok = 1'b0;
    for (int t = 0; t < T; t++) begin
      logic of_domain;
      if (dut.domain_q[t] != op_q[t].domain) copies_ok = 1'b0;
      of_domain = 1'b1;
      for (int p = 0; p < T; p++) begin
        if (dut.urgent_q[p] && asked_q[p] && op_q[p].domain != op_q[t].domain) of_domain = 1'b0;
      end
      // Only the granted tracker's flag is read, and no flag is set up before a grant
      if (granted_q[t] && dut.urgent_of_domain_q[t] != of_domain) copies_ok = 1'b0;
      for (int p = 0; p < T; p++) begin
        logic same;
        logic related;
        same = op_q[t].domain == op_q[p].domain;
        related = same || (op_q[t].books_data && op_q[p].books_data)
            || (op_q[t].books_room && op_q[p].books_room);
        if (dut.keeps_q[t][p] != (dut.urgent_q[p] && asked_q[p]
                                  && (asked_q[t] ? dut.older_q[p][t] && related : same)))
          copies_ok = 1'b0;
      end
    end
  end

  // Prove the three checks in the grant jobs and take them as given in the slot job, as the
  // checker does with its invariants
`ifdef RL_FV_ISSUE_SLOTS
  always_comb if (rst_ni) assume (ports_ok && ages_ok && copies_ok);
`else
  always_comb if (rst_ni) assert (ports_ok && ages_ok && copies_ok);
`endif

  // Constrain the back-invalidation pass. The buffer keeps its pass until it is taken, offers none
  // in the cycle after a take, and its passes book neither data-out cycles nor room.
  always_comb begin
    if (binv_taken_q) assume (!binv_op_valid_i);
    if (binv_waiting_q) begin
      assume (binv_op_valid_i);
      assume (binv_op_i.domain == binv_q.domain);
    end
    assume (binv_op_i.domain < FvDomains);
    assume (!binv_op_i.books_data && !binv_op_i.books_room);
  end

  // Check the bounds and their invariants against the arbiter's state
  rl_check_issue #(
      .Trackers(T)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_req_i    (issue_req_i),
      .issue_op_i     (issue_op_i),
      .issue_gnt_i    (issue_gnt),
      .binv_op_valid_i(binv_op_valid_i),
      .binv_op_ready_i(binv_op_ready),
      .op_valid_i     (op_valid),
      .op_ready_i     (op_ready_i),
      .room_i         (room_i),
      .op_i           (op),
      .can_book_i     ({T{can_book_i}}),
      .book_i         (book),
      .waiting_i      (dut.waiting_q),
      .older_q_i      (dut.older_q),
      .older_i        (dut.older),
      .overtaken_i    (dut.overtaken_q),
      .urgent_q_i     (dut.urgent_q),
      .urgent_i       (dut.urgent),
      .binv_waiting_i (dut.binv_waiting_q),
      .binv_older_q_i (dut.binv_older_q),
      .is_read_q_i    (dut.is_read_q),
      .books_room_q_i (dut.books_room_q),
      .held_valid_i   (dut.held_valid),
      .held_domain_i  (dut.held_domain)
  );

endmodule
