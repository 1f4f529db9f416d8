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
    input logic     [FvTrackers-1:0] can_book_i
);

  function automatic rl_cfg_t fv_cfg();
    rl_cfg_t cfg;
    cfg = RlCfgSmall;
    cfg.NumTrackers = FvTrackers;
    return cfg;
  endfunction

  localparam rl_cfg_t Cfg = fv_cfg();
  localparam int unsigned T = FvTrackers;
  localparam int unsigned UrgentAfter = T - 1;
  localparam int unsigned GrantBound = (T - 1) + (UrgentAfter + 1);
  localparam int unsigned SlotBound = 2 * (T + UrgentAfter + 1) + 1;
  localparam int unsigned CountWidth = $clog2(SlotBound + 2);

  logic     [T-1:0] issue_gnt;
  logic             binv_op_ready;
  logic             op_valid;
  pipe_op_t         op;
  logic             book;

  rl_home_issue #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_req_i    (issue_req_i),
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

  // Constrain the tracker passes. A tracker leaves its issue phase only on a grant and then waits
  // for its pass's result, and its request and pass kind are loaded in other phases only.
  always_comb begin
    for (int t = 0; t < T; t++) begin
      if (granted_q[t]) assume (!issue_req_i[t]);
      if (waiting_q[t]) begin
        assume (issue_req_i[t]);
        assume (issue_op_i[t].domain == op_q[t].domain);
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

  // Find the slots of each waiting pass. A pass has its resources when it books no room or room
  // is high, and books no data-out cycles or its tracker's booking input is high. It is held in
  // the cycle after a pass of its domain issued.
  logic               issued_q;
  domain_id_t         issued_domain_q;
  logic       [T-1:0] fresh;
  logic       [T-1:0] resourced;
  logic       [T-1:0] held;
  logic       [T-1:0] binv_before;
  logic       [T-1:0] binv_before_q;
  logic       [T-1:0] other_grant;
  logic       [T-1:0] kept_back;

  always_ff @(posedge clk_i) begin
    issued_q        <= rst_ni && op_valid && op_ready_i;
    issued_domain_q <= op.domain;
    binv_before_q   <= binv_before;
  end

  assign fresh = issue_req_i & ~waiting_q;

  // A back-invalidation pass is older than a tracker pass when it waited in the cycle before
  // the tracker pass came fresh
  always_comb begin
    for (int t = 0; t < T; t++) begin
      resourced[t] = (room_i || !issue_op_i[t].books_room)
          && (!issue_op_i[t].books_data || can_book_i[t]);
      held[t] = issued_q && (issue_op_i[t].domain == issued_domain_q);
      if (fresh[t]) binv_before[t] = binv_waiting_q;
      else if (!binv_waiting_q) binv_before[t] = 1'b0;
      else binv_before[t] = binv_before_q[t];
      other_grant[t] = ((issue_gnt & ~(T'(1) << t)) != '0) || (binv_op_ready && !binv_before[t]);
    end
  end

  // Find the passes that wait on an older urgent pass. An urgent pass keeps back the younger
  // passes of its own domain, and the younger bookings or room bookings when it books them, in
  // every cycle, and an urgent booking pass that is not held blocks every younger pass while it
  // waits for credits. While it lacks its resources those cycles count toward its own wait, and
  // while it is held they count as held cycles of the passes that it keeps back.
  logic [T-1:0][T-1:0] keeps;
  logic [T-1:0][T-1:0] blocks;
  logic [T-1:0]        held_behind;

  always_comb begin
    for (int t = 0; t < T; t++) begin
      for (int p = 0; p < T; p++) begin
        keeps[p][t] = p != t && dut.urgent[p] && dut.older[p][t]
            && ((issue_op_i[p].domain == issue_op_i[t].domain)
                || (issue_op_i[p].books_data && issue_op_i[t].books_data)
                || (issue_op_i[p].books_room && issue_op_i[t].books_room));
        blocks[p][t] = keeps[p][t]
            || (p != t && dut.urgent[p] && dut.older[p][t] && issue_op_i[p].books_data && !held[p]);
      end
    end
    kept_back   = '0;
    held_behind = held;
    for (int round = 0; round < T; round++) begin
      for (int t = 0; t < T; t++) begin
        for (int p = 0; p < T; p++) begin
          if (blocks[p][t] && (!resourced[p] || kept_back[p])) kept_back[t] = 1'b1;
          if (keeps[p][t] && held_behind[p]) held_behind[t] = 1'b1;
        end
      end
    end
  end

  // Count the grants and the slots of each waiting pass, saturating
  logic [T-1:0][CountWidth-1:0] grants;
  logic [T-1:0][CountWidth-1:0] slots;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < T; t++) begin
      if (!rst_ni || !issue_req_i[t] || issue_gnt[t]) begin
        grants[t] <= '0;
        slots[t]  <= '0;
      end else begin
        automatic logic [CountWidth-1:0] grant_base = fresh[t] ? '0 : grants[t];
        automatic logic [CountWidth-1:0] slot_base = fresh[t] ? '0 : slots[t];
        grants[t] <= grant_base + CountWidth'(resourced[t] && !kept_back[t] && !held_behind[t] && other_grant[t]
            && grant_base != '1);
        slots[t] <= slot_base + CountWidth'(resourced[t] && !kept_back[t] && op_ready_i
            && slot_base != '1);
      end
    end
  end

  // Check both bounds of every pass
  always_comb begin
    if (rst_ni) begin
      for (int t = 0; t < T; t++) begin
        assert (grants[t] <= GrantBound);
        assert (slots[t] <= SlotBound);
      end
    end
  end

endmodule
