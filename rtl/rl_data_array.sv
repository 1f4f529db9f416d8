// LLC data array

module rl_data_array
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned SetWidth = llc_set_width(Cfg),
    localparam int unsigned WayWidth = way_width(Cfg),
    localparam int unsigned CheckWidth = rl_secded_pkg::secded_check_width(WordWidth),
    localparam int unsigned CodeWidth = WordsPerLine * (WordWidth + CheckWidth),
    localparam int unsigned EntryWidth = (Cfg.WqEntries > 1) ? $clog2(Cfg.WqEntries) : 1,
    localparam int unsigned FreeWidth = $clog2(Cfg.WqEntries + 1),
    localparam int unsigned AgeWidth = $clog2(Cfg.WqAgeLimit + 1),
    localparam int unsigned BookedWidth = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // A smaller build leaves the upper bits of the shared field types unused
    /* verilator lint_off UNUSEDSIGNAL */

    // Read at P5
    input logic     rd_valid_i,
    input logic     rd_core_i,
    input logic     rd_take_i,
    input set_idx_t rd_set_i,
    input way_idx_t rd_way_i,

    // Write at P5
    input logic     wr_valid_i,
    input logic     wr_queue_i,
    input set_idx_t wr_set_i,
    input way_idx_t wr_way_i,
    input line_t    wr_data_i,
    input logic     wr_poison_i,
    input logic     wr_tracked_i,
    input home_id_t wr_id_i,

    // Write-queue room: passes at P1 to P4 that booked an entry, and whether a pass that books
    // one may issue next cycle, with none or one booking at P1 then
    input  logic [BookedWidth-1:0] booked_i,
    output logic [  FreeWidth-1:0] wq_free_o,
    output logic                   room_one_o,
    output logic                   room_two_o,
    /* verilator lint_on UNUSEDSIGNAL */

    // Line out at P7
    output logic  rd_valid_o,
    output line_t rd_data_o,
    output logic  rd_poison_o,
    output logic  rd_corrected_o,

    // Queue events
    output logic     bubble_req_o,
    output logic     wq_done_valid_o,
    output home_id_t wq_done_id_o
);

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [CodeWidth-1:0] code_line_t;
  typedef logic [AgeWidth-1:0] age_t;

  // Even-weight syndrome, never taken for a single error
  localparam logic [CheckWidth-1:0] PoisonPattern = CheckWidth'(3);
  localparam int unsigned WordCodeWidth = WordWidth + CheckWidth;
  localparam int unsigned BubbleHoldoff = 6;

  typedef struct packed {
    set_t       set;
    way_t       way;
    logic       tracked;
    home_id_t   id;
    age_t       age;
    code_line_t code;
  } wq_entry_t;

  // Encode the write line
  code_line_t wr_code;

  for (genvar word = 0; word < WordsPerLine; word++) begin : g_encode
    logic [CheckWidth-1:0] check;

    rl_secded_enc #(
        .DataWidth(WordWidth)
    ) u_encode (
        .data_i (wr_data_i[word*WordWidth+:WordWidth]),
        .check_o(check)
    );

    assign wr_code[word*WordCodeWidth+:WordCodeWidth] = {
      wr_poison_i ? (check ^ PoisonPattern) : check, wr_data_i[word*WordWidth+:WordWidth]
    };
  end

  // Queue lookups
  logic       [Cfg.WqEntries-1:0] entry_valid_q;
  wq_entry_t  [Cfg.WqEntries-1:0] queue_q;
  logic       [Cfg.WqEntries-1:0] rd_match;
  logic       [Cfg.WqEntries-1:0] wr_match;
  logic       [Cfg.WqEntries-1:0] entry_free;
  logic                           rd_forward;
  code_line_t                     forward_code;

  for (genvar entry = 0; entry < Cfg.WqEntries; entry++) begin : g_match
    assign rd_match[entry] = entry_valid_q[entry] && queue_q[entry].set == rd_set_i[SetWidth-1:0]
        && queue_q[entry].way == rd_way_i[WayWidth-1:0];
    assign wr_match[entry] = entry_valid_q[entry] && queue_q[entry].set == wr_set_i[SetWidth-1:0]
        && queue_q[entry].way == wr_way_i[WayWidth-1:0];
    assign entry_free[entry] = !entry_valid_q[entry];
  end

  always_comb begin
    rd_forward   = 1'b0;
    forward_code = '0;
    for (int entry = 0; entry < Cfg.WqEntries; entry++) begin
      if (rd_valid_i && rd_match[entry]) begin
        rd_forward   = 1'b1;
        forward_code = queue_q[entry].code;
      end
    end
  end

  // Oldest entry to drain, picked a cycle ahead
  logic [EntryWidth-1:0] drain_entry;
  logic                  drain_any;

  // Arbitrate the RAM port
  logic                  wr_direct;
  logic                  wr_push;
  logic                  drain;

  assign wr_direct = wr_valid_i && !wr_queue_i;
  assign wr_push   = wr_valid_i && wr_queue_i;
  assign drain     = drain_any && !rd_valid_i && !wr_direct;

  set_t       ram_set;
  way_t       ram_way;
  logic       ram_write;
  logic       ram_access;
  code_line_t ram_wdata;

  always_comb begin
    ram_access = 1'b1;
    ram_write  = 1'b0;
    ram_set    = rd_set_i[SetWidth-1:0];
    ram_way    = rd_way_i[WayWidth-1:0];
    ram_wdata  = wr_code;
    if (rd_valid_i) begin
      ram_write = 1'b0;
    end else if (wr_direct) begin
      ram_write = 1'b1;
      ram_set   = wr_set_i[SetWidth-1:0];
      ram_way   = wr_way_i[WayWidth-1:0];
    end else if (drain) begin
      ram_write = 1'b1;
      ram_set   = queue_q[drain_entry].set;
      ram_way   = queue_q[drain_entry].way;
      ram_wdata = queue_q[drain_entry].code;
    end else begin
      ram_access = 1'b0;
    end
  end

  // Way banks
  code_line_t [Cfg.LlcWays-1:0] bank_rdata;

  for (genvar way = 0; way < Cfg.LlcWays; way++) begin : g_bank
    rl_ram_sp #(
        .Depth(Cfg.LlcSets),
        .Width(CodeWidth)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (ram_access && ram_way == way_t'(way)),
        .we_i   (ram_write),
        .addr_i (ram_set),
        .wdata_i(ram_wdata),
        .rdata_o(bank_rdata[way])
    );
  end

  // P6 and P7 read state
  logic       p6_valid;
  logic       p6_core;
  logic       p6_forward;
  logic       p6_killed;
  set_t       p6_set;
  way_t       p6_way;
  code_line_t p6_forward_code;
  logic       p7_valid;
  logic       p7_core;
  logic       p7_killed;
  set_t       p7_set;
  way_t       p7_way;
  code_line_t p7_code;
  logic       p6_write_hit;
  logic       p7_write_hit;

  // A younger write of the line makes the corrected copy stale
  assign p6_write_hit = wr_valid_i && wr_set_i[SetWidth-1:0] == p6_set
      && wr_way_i[WayWidth-1:0] == p6_way;
  assign p7_write_hit = wr_valid_i && wr_set_i[SetWidth-1:0] == p7_set
      && wr_way_i[WayWidth-1:0] == p7_way;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p6_valid <= 1'b0;
      p7_valid <= 1'b0;
    end else begin
      p6_valid <= rd_valid_i;
      p7_valid <= p6_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    p6_core         <= rd_core_i;
    p6_forward      <= rd_forward;
    p6_killed       <= wr_valid_i && wr_set_i == rd_set_i && wr_way_i == rd_way_i;
    p6_set          <= rd_set_i[SetWidth-1:0];
    p6_way          <= rd_way_i[WayWidth-1:0];
    p6_forward_code <= forward_code;
    p7_core         <= p6_core && !p6_forward;
    p7_killed       <= p6_killed || p6_write_hit;
    p7_set          <= p6_set;
    p7_way          <= p6_way;
    p7_code         <= p6_forward ? p6_forward_code : bank_rdata[p6_way];
  end

  // Correct every word
  logic       [WordsPerLine-1:0] word_single;
  logic       [WordsPerLine-1:0] word_double;
  code_line_t                    corrected_code;

  for (genvar word = 0; word < WordsPerLine; word++) begin : g_decode
    logic [CheckWidth-1:0] check;

    rl_secded_dec #(
        .DataWidth(WordWidth)
    ) u_decode (
        .data_i        (p7_code[word*WordCodeWidth+:WordWidth]),
        .check_i       (p7_code[word*WordCodeWidth+WordWidth+:CheckWidth]),
        .data_o        (rd_data_o[word*WordWidth+:WordWidth]),
        .single_error_o(word_single[word]),
        .double_error_o(word_double[word])
    );

    rl_secded_enc #(
        .DataWidth(WordWidth)
    ) u_reencode (
        .data_i (rd_data_o[word*WordWidth+:WordWidth]),
        .check_o(check)
    );

    assign corrected_code[word*WordCodeWidth+:WordCodeWidth] = {
      check, rd_data_o[word*WordWidth+:WordWidth]
    };
  end

  assign rd_valid_o     = p7_valid;
  assign rd_poison_o    = p7_valid && |word_double;
  assign rd_corrected_o = p7_valid && |word_single;

  // Count free entries after the pushes of this cycle
  logic [FreeWidth-1:0] free_count;
  logic                 scrub_push;

  always_comb begin
    free_count = '0;
    for (int entry = 0; entry < Cfg.WqEntries; entry++) begin
      free_count = free_count + FreeWidth'(entry_free[entry]);
    end
  end

  assign wq_free_o = free_count;

  // Write a corrected line back only while it leaves an entry for every booked pass and one more
  // for a pass booked in this cycle
  logic scrub_room;

  assign scrub_room = 32'(free_count) >= 32'(wr_push) + 32'(booked_i) + 2;
  assign scrub_push = p7_valid && p7_core && |word_single && !(|word_double) && !p7_killed
      && !p7_write_hit && scrub_room;

  // Compare next cycle's free entries with its claims at P2 to P5. A corrected write-back may
  // still take an entry in this cycle, and drains and cancels only add room.
  logic [ 1:0] room_q;
  logic [31:0] room_claimed;

  assign room_claimed = 32'(wr_push) + 32'(p7_valid && p7_core) + 32'(booked_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else begin
      room_q <= {32'(free_count) >= room_claimed + 2, 32'(free_count) >= room_claimed + 1};
    end
  end

  assign room_one_o = room_q[0];
  assign room_two_o = room_q[1];

  // Free slots for the two pushes
  logic [EntryWidth-1:0] push_entry;
  logic [EntryWidth-1:0] scrub_entry;

  always_comb begin
    push_entry = '0;
    for (int entry = Cfg.WqEntries - 1; entry >= 0; entry--) begin
      if (entry_free[entry]) begin
        push_entry = EntryWidth'(entry);
      end
    end
  end

  always_comb begin
    scrub_entry = '0;
    for (int entry = 0; entry < Cfg.WqEntries; entry++) begin
      if (entry_free[entry]) begin
        scrub_entry = EntryWidth'(entry);
      end
    end
  end

  // Update the queue
  logic     done_valid;
  home_id_t done_id;

  always_comb begin
    done_valid = 1'b0;
    done_id    = '0;
    for (int entry = 0; entry < Cfg.WqEntries; entry++) begin
      if (entry_valid_q[entry] && queue_q[entry].tracked && ((drain && drain_entry == EntryWidth'(entry))
          || (wr_valid_i && wr_match[entry]) || (rd_valid_i && rd_take_i && rd_match[entry]))) begin
        done_valid = 1'b1;
        done_id    = queue_q[entry].id;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < Cfg.WqEntries; entry++) begin
        entry_valid_q[entry] <= 1'b0;
      end
      wq_done_valid_o <= 1'b0;
    end else begin
      wq_done_valid_o <= done_valid;
      for (int entry = 0; entry < Cfg.WqEntries; entry++) begin
        if ((drain && drain_entry == EntryWidth'(entry)) || (wr_valid_i && wr_match[entry])
            || (rd_valid_i && rd_take_i && rd_match[entry])) begin
          entry_valid_q[entry] <= 1'b0;
        end
        if (wr_push && push_entry == EntryWidth'(entry)) begin
          entry_valid_q[entry] <= 1'b1;
        end else if (scrub_push && scrub_entry == EntryWidth'(entry)) begin
          entry_valid_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wq_done_id_o <= done_id;
    for (int entry = 0; entry < Cfg.WqEntries; entry++) begin
      if (wr_push && push_entry == EntryWidth'(entry)) begin
        queue_q[entry].set     <= wr_set_i[SetWidth-1:0];
        queue_q[entry].way     <= wr_way_i[WayWidth-1:0];
        queue_q[entry].tracked <= wr_tracked_i;
        queue_q[entry].id      <= wr_id_i;
        queue_q[entry].age     <= '0;
        queue_q[entry].code    <= wr_code;
      end else if (scrub_push && scrub_entry == EntryWidth'(entry)) begin
        queue_q[entry].set     <= p7_set;
        queue_q[entry].way     <= p7_way;
        queue_q[entry].tracked <= 1'b0;
        queue_q[entry].id      <= '0;
        queue_q[entry].age     <= '0;
        queue_q[entry].code    <= corrected_code;
      end else if (queue_q[entry].age != age_t'(Cfg.WqAgeLimit)) begin
        queue_q[entry].age <= queue_q[entry].age + 1'b1;
      end
    end
  end

  // Keep the push order in an age matrix: bit j of row i is set while entry i is older than j.
  // Two pushes of one cycle are ordered by index. The pick of the next oldest entry is then one
  // level of gates after the survivors are known, where a compare of ages would be a chain.
  logic [Cfg.WqEntries-1:0][Cfg.WqEntries-1:0] older_q;
  logic [Cfg.WqEntries-1:0]                    pushed;
  logic [Cfg.WqEntries-1:0]                    entry_survives;
  logic [Cfg.WqEntries-1:0]                    survivor_oldest;
  logic [   EntryWidth-1:0]                    survivor_entry;
  logic                                        survivor_any;
  logic [   EntryWidth-1:0]                    next_drain_entry;
  logic                                        next_drain_any;

  for (genvar entry = 0; entry < Cfg.WqEntries; entry++) begin : g_survive
    assign entry_survives[entry] = entry_valid_q[entry]
        && !((drain && drain_entry == EntryWidth'(entry)) || (wr_valid_i && wr_match[entry])
        || (rd_valid_i && rd_take_i && rd_match[entry]));
    assign pushed[entry] = (wr_push && push_entry == EntryWidth'(entry))
        || (scrub_push && scrub_entry == EntryWidth'(entry));
  end

  // Take the survivor that no other survivor is older than
  always_comb begin
    for (int entry = 0; entry < Cfg.WqEntries; entry++) begin
      logic [Cfg.WqEntries-1:0] older_survivors;
      for (int other = 0; other < Cfg.WqEntries; other++) begin
        older_survivors[other] = entry_survives[other] && older_q[other][entry];
      end
      survivor_oldest[entry] = entry_survives[entry] && (older_survivors == '0);
    end
  end

  always_comb begin
    survivor_any   = survivor_oldest != '0;
    survivor_entry = '0;
    for (int entry = 0; entry < Cfg.WqEntries; entry++) begin
      if (survivor_oldest[entry]) begin
        survivor_entry = survivor_entry | EntryWidth'(entry);
      end
    end
  end

  always_comb begin
    next_drain_any   = survivor_any || wr_push || scrub_push;
    next_drain_entry = survivor_entry;
    if (!survivor_any) begin
      if (wr_push && !(scrub_push && scrub_entry < push_entry)) begin
        next_drain_entry = push_entry;
      end else begin
        next_drain_entry = scrub_entry;
      end
    end
  end

  // Make each pushed entry younger than every other
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int entry = 0; entry < Cfg.WqEntries; entry++) begin
        for (int other = 0; other < Cfg.WqEntries; other++) begin
          if (entry == other) begin
            older_q[entry][other] <= 1'b0;
          end else if (pushed[entry] && pushed[other]) begin
            older_q[entry][other] <= entry < other;
          end else if (pushed[other]) begin
            older_q[entry][other] <= 1'b1;
          end else if (pushed[entry]) begin
            older_q[entry][other] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_entry <= '0;
      drain_any   <= 1'b0;
    end else begin
      drain_entry <= next_drain_entry;
      drain_any   <= next_drain_any;
    end
  end

  // Ask for an empty slot when an entry has waited too long
  logic [2:0] holdoff_q;
  logic       aged;

  always_comb begin
    aged = 1'b0;
    for (int entry = 0; entry < Cfg.WqEntries; entry++) begin
      if (entry_valid_q[entry] && queue_q[entry].age == age_t'(Cfg.WqAgeLimit)) begin
        aged = 1'b1;
      end
    end
  end

  assign bubble_req_o = aged && holdoff_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_q <= '0;
    end else if (bubble_req_o) begin
      holdoff_q <= 3'(BubbleHoldoff);
    end else if (holdoff_q != '0) begin
      holdoff_q <= holdoff_q - 1'b1;
    end
  end

`ifndef SYNTHESIS
  // The reset only disables these assertions, so its synchronous use is intended
  // verilator lint_off SYNCASYNCNET

  // The registered pick names a queued entry, none older
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_any == (entry_valid_q != '0))
  else $error("rl_data_array: drain pick out of step with the queue");
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_any |-> entry_valid_q[drain_entry])
  else $error("rl_data_array: drain pick of a free entry %0d", drain_entry);
  for (genvar entry = 0; entry < Cfg.WqEntries; entry++) begin : g_oldest_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid_q[entry] |-> queue_q[entry].age <= queue_q[drain_entry].age)
    else $error("rl_data_array: entry %0d older than the drain pick", entry);
  end

  // The age matrix orders every pair of queued entries one way
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(survivor_oldest))
  else $error("rl_data_array: two oldest write-queue entries");
  for (genvar first = 0; first < Cfg.WqEntries; first++) begin : g_order_check
    for (genvar second = first + 1; second < Cfg.WqEntries; second++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          entry_valid_q[first] && entry_valid_q[second] |->
          older_q[first][second] != older_q[second][first])
      else $error("rl_data_array: entries %0d and %0d have no order", first, second);
    end
  end

  // One RAM access a cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_valid_i && wr_direct))
  else $error("rl_data_array: direct write meets a read at P5");

  // A push finds a free entry
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_push |-> free_count != '0)
  else $error("rl_data_array: write queue overflow");

  // A queued write always has a read beside it
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_push |-> rd_valid_i)
  else $error("rl_data_array: queued write without a read in the same pass");

  // At most one queued write of a line
  for (genvar first = 0; first < Cfg.WqEntries; first++) begin : g_unique
    for (genvar second = first + 1; second < Cfg.WqEntries; second++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(entry_valid_q[first] && entry_valid_q[second]
            && queue_q[first].set == queue_q[second].set
            && queue_q[first].way == queue_q[second].way))
      else $error("rl_data_array: two queued writes of one line");
    end
  end

  // At most one tracked write leaves the queue a cycle, so one completion port is enough
  logic [Cfg.WqEntries-1:0] tracked_leaving;

  for (genvar entry = 0; entry < Cfg.WqEntries; entry++) begin : g_leaving
    assign tracked_leaving[entry] = entry_valid_q[entry] && queue_q[entry].tracked
        && ((drain && drain_entry == EntryWidth'(entry)) || (wr_valid_i && wr_match[entry])
            || (rd_valid_i && rd_take_i && rd_match[entry]));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(tracked_leaving))
  else $error("rl_data_array: two queued writes completed in one cycle");

  // Only a read of the core or of the engine takes a line
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_take_i |-> rd_valid_i && !rd_core_i)
  else $error("rl_data_array: take without a move read");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
