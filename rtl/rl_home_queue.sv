// Home request queue

module rl_home_queue
  import rl_pkg::*;
  import rl_onehot_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned Depth = Cfg.ReqQueueDepth,
    localparam int unsigned Trackers = Cfg.NumTrackers,
    localparam int unsigned TrackerWidth = tracker_width(Cfg),
    localparam int unsigned DomainBits = domain_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests from the mesh port
    input  logic      req_valid_i,
    input  mesh_req_t req_i,
    output logic      req_free_o,

    // Trackers, for per-address order
    input logic       [    Trackers-1:0] tracker_active_i,
    input line_addr_t [    Trackers-1:0] tracker_addr_i,
    input logic                          retire_i,
    input logic       [TrackerWidth-1:0] retire_index_i,

    // Reservation rule terms, and the rule itself for the assertions
    input logic [Cfg.NumDomains-1:0] under_i,
    input logic [Cfg.NumDomains-1:0] under_one_i,
    input logic [Cfg.NumDomains-1:0] alloc_here_i,
    input logic                      open_i,
    input logic [Cfg.NumDomains-1:0] can_alloc_i,

    // Pick into the free tracker alloc_index_i
    input  logic                         tracker_free_i,
    input  logic      [TrackerWidth-1:0] alloc_index_i,
    output logic                         pick_valid_o,
    output mesh_req_t                    pick_req_o,
    output logic      [  DomainBits-1:0] pick_domain_o
);

  localparam int unsigned EntryWidth = (Depth > 1) ? $clog2(Depth) : 1;

  logic      [       Depth-1:0]            valid;
  mesh_req_t [       Depth-1:0]            entries;
  logic      [       Depth-1:0][Depth-1:0] older;
  logic      [       Depth-1:0][Depth-1:0] same_line;
  logic      [       Depth-1:0]            wait_valid;
  logic      [TrackerWidth-1:0]            wait_tracker[Depth];

  // ---------------------------------------------------------------------------
  // Pick the oldest eligible request
  // ---------------------------------------------------------------------------

  logic      [       Depth-1:0]            blocked;
  logic      [       Depth-1:0]            eligible;
  logic      [       Depth-1:0]            pick;

  // Block a request behind an older one to the same line
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      blocked[i] = 1'b0;
      for (int j = 0; j < Depth; j++) begin
        if (valid[j] && same_line[i][j] && older[j][i]) begin
          blocked[i] = 1'b1;
        end
      end
    end
  end

  // Select each entry's rule terms by its domain from registers, in parallel with the margin of
  // free trackers that the last pick moved, and combine them after the select
  logic [Depth-1:0] entry_here;
  logic [Depth-1:0] entry_under;
  logic [Depth-1:0] entry_under_one;
  logic [Depth-1:0] entry_rule;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      entry_here[i]      = alloc_here_i[entries[i].domain[DomainBits-1:0]];
      entry_under[i]     = under_i[entries[i].domain[DomainBits-1:0]];
      entry_under_one[i] = under_one_i[entries[i].domain[DomainBits-1:0]];
      entry_rule[i]      = (entry_here[i] ? entry_under_one[i] : entry_under[i]) || open_i;
    end
  end

  assign eligible = valid & ~blocked & ~wait_valid & entry_rule & {Depth{tracker_free_i}};

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      pick[i] = eligible[i];
      for (int j = 0; j < Depth; j++) begin
        if (eligible[j] && older[j][i]) begin
          pick[i] = 1'b0;
        end
      end
    end
  end

  assign pick_valid_o = (pick != '0);
  assign req_free_o   = pick_valid_o;

  // Read the picked request and its domain through one-hot selects, which start from the pick
  // without an encoder
  logic [Depth-1:0][DomainBits-1:0] entry_domain;

  for (genvar i = 0; i < Depth; i++) begin : gen_entry_domain
    assign entry_domain[i] = entries[i].domain[DomainBits-1:0];
  end

  rl_onehot_mux #(
      .Count(Depth),
      .T    (mesh_req_t)
  ) u_pick_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(pick),
      .data_i  (entries),
      .data_o  (pick_req_o)
  );

  rl_onehot_mux #(
      .Count(Depth),
      .T    (logic [DomainBits-1:0])
  ) u_pick_domain_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(pick),
      .data_i  (entry_domain),
      .data_o  (pick_domain_o)
  );

  // ---------------------------------------------------------------------------
  // Insert a new request
  // ---------------------------------------------------------------------------

  logic [  EntryWidth-1:0] insert_index;
  logic                    room;
  logic [       Depth-1:0] insert_same;
  logic                    insert_wait;
  logic [TrackerWidth-1:0] insert_tracker;

  always_comb begin
    insert_index = '0;
    room         = 1'b0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        insert_index = EntryWidth'(i);
        room         = 1'b1;
      end
    end
  end

  // Compare the new line with the queue and with the active trackers. A line has one active
  // tracker at most, so the match is encoded with an OR tree and not a priority chain.
  logic [Trackers-1:0] insert_match;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      insert_same[i] = valid[i] && (entries[i].addr == req_i.addr);
    end

    for (int t = 0; t < Trackers; t++) begin
      insert_match[t] = tracker_active_i[t] && (tracker_addr_i[t] == req_i.addr) &&
          !(retire_i && retire_index_i == TrackerWidth'(t));
    end
    insert_wait    = insert_match != '0;
    insert_tracker = rl_onehot#(Trackers)::index(insert_match);

    // The request picked in this cycle becomes a tracker of the same line
    if ((insert_same & pick) != '0) begin
      insert_wait    = 1'b1;
      insert_tracker = alloc_index_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid      <= '0;
      older      <= '0;
      same_line  <= '0;
      wait_valid <= '0;
      for (int i = 0; i < Depth; i++) begin
        wait_tracker[i] <= '0;
      end
    end else begin

      // Release the waiters of a retiring tracker
      for (int i = 0; i < Depth; i++) begin
        if (retire_i && wait_valid[i] && wait_tracker[i] == retire_index_i) begin
          wait_valid[i] <= 1'b0;
        end
      end

      // Hand the waiters of a picked request over to its tracker
      for (int i = 0; i < Depth; i++) begin
        if (pick[i]) begin
          valid[i] <= 1'b0;
        end else if (valid[i] && (same_line[i] & pick) != '0) begin
          wait_valid[i]   <= 1'b1;
          wait_tracker[i] <= alloc_index_i;
        end
      end

      if (req_valid_i && room) begin
        valid[insert_index]        <= 1'b1;
        wait_valid[insert_index]   <= insert_wait;
        wait_tracker[insert_index] <= insert_tracker;
        for (int i = 0; i < Depth; i++) begin
          older[insert_index][i] <= 1'b0;
          older[i][insert_index] <= valid[i] && !pick[i];
          same_line[insert_index][i] <= insert_same[i];
          same_line[i][insert_index] <= insert_same[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i && room) begin
      entries[insert_index] <= req_i;
    end
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Accept a request only with a free entry (the sender holds a credit)
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> room)
  else $error("rl_home_queue: request without a free entry");

  // Match the new line with one tracker at most
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(insert_match))
  else $error("rl_home_queue: new line matches several trackers");

  // Pick at most one entry, and never one blocked by an older request to its line
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick))
  else $error("rl_home_queue: more than one pick");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick & (blocked | wait_valid)) == '0)
  else $error("rl_home_queue: picked a request that must wait");

  // Allow each entry exactly what the reservation rule allows its domain
  for (genvar i = 0; i < Depth; i++) begin : gen_rule_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid[i] |-> entry_rule[i] == can_alloc_i[entries[i].domain[DomainBits-1:0]])
    else $error("rl_home_queue: rule of entry %0d differs from its domain's", i);
  end

  // Keep the age order strict between valid entries
  for (genvar i = 0; i < Depth; i++) begin : gen_age_check
    for (genvar j = i + 1; j < Depth; j++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       valid[i] && valid[j] |-> older[i][j] != older[j][i])
      else $error("rl_home_queue: entries %0d and %0d have no age order", i, j);
    end
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
