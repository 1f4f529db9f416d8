// Per-domain profile counters

module rl_profile
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned NumCounters = NumProfCounters,
    localparam int unsigned CounterWidth = 32,
    localparam int unsigned IntervalWidth = 32,
    localparam int unsigned CounterIndexWidth = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    input prof_event_t prof_event_i,

    // Control
    input logic                     prof_enable_i,
    input logic [IntervalWidth-1:0] prof_interval_i,

    // Snapshot read
    input  logic                               snap_rd_valid_i,
    input  domain_id_t                         snap_rd_domain_i,
    input  logic       [CounterIndexWidth-1:0] snap_rd_counter_i,
    output logic                               snap_rd_ready_o,
    output logic                               snap_rd_rsp_valid_o,
    output logic       [     CounterWidth-1:0] snap_rd_data_o,

    output logic interval_end_o
);

  localparam int unsigned Domains = Cfg.NumDomains;
  localparam int unsigned DomainWidth = domain_width(Cfg);
  localparam int unsigned RowWidth = NumCounters * CounterWidth;
  localparam int unsigned Banks = 2;
  localparam int unsigned SnapIndexes = 2 ** CounterIndexWidth;
  localparam int unsigned SnapRowWidth = SnapIndexes * CounterWidth;

  typedef logic [CounterWidth-1:0] counter_t;
  typedef counter_t [NumCounters-1:0] counter_row_t;
  typedef logic [DomainWidth-1:0] domain_t;

  typedef struct packed {
    logic    valid;
    logic    bank;
    domain_t domain;
    group_t  group;
    logic    miss;
  } count_stage_t;

  // Count one event, holding at the top
  function automatic counter_t bump_counter(counter_t count, logic bump);
    return (bump && (count != '1)) ? count + 1'b1 : count;
  endfunction

  // Sweep position
  logic                                 sweeping_q;
  domain_t                              sweep_domain_q;

  // Banks and lazy-clear tags
  logic                                 current_q;
  logic         [          Domains-1:0] fresh_q          [Banks];
  logic         [    IntervalWidth-1:0] remaining_q;
  logic                                 swap;

  // Counting stages
  count_stage_t                         stage1_q;
  count_stage_t                         stage2_q;
  counter_row_t                         ram_row          [Banks];
  counter_row_t                         ram_base_row;
  counter_row_t                         next_row;
  counter_row_t                         bypass_row_q;

  // Snapshot read stages
  logic                                 snap_bank;
  logic                                 snap_accept;
  logic                                 snap_pending_q;
  logic                                 snap_fresh_q;
  logic         [CounterIndexWidth-1:0] snap_counter_q;
  logic                                 snap_rsp_valid_q;
  counter_t                             snap_data_q;
  counter_t     [      SnapIndexes-1:0] snap_row;

  // RAM ports
  logic         [            Banks-1:0] read_enable;
  domain_t      [            Banks-1:0] read_domain;
  logic         [            Banks-1:0] write_enable;
  domain_t      [            Banks-1:0] write_domain;
  counter_row_t [            Banks-1:0] write_row;

  // Sweep both banks to zero after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q     <= 1'b1;
      sweep_domain_q <= '0;
    end else if (sweeping_q) begin
      sweep_domain_q <= sweep_domain_q + 1'b1;
      if (int'(sweep_domain_q) == Domains - 1) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweeping_q;

  // Run the interval timer and swap banks at its end
  assign swap = init_done_o && prof_enable_i && (remaining_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q   <= 1'b0;
      remaining_q <= '0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        fresh_q[bank] <= '0;
      end
    end else begin
      if (!prof_enable_i) begin
        remaining_q <= prof_interval_i - 1'b1;
      end else if (swap) begin
        remaining_q <= prof_interval_i - 1'b1;
        current_q   <= !current_q;
      end else if (init_done_o) begin
        remaining_q <= remaining_q - 1'b1;
      end
      if (stage2_q.valid) begin
        fresh_q[stage2_q.bank][stage2_q.domain] <= 1'b1;
      end
      if (swap) begin
        fresh_q[!current_q] <= '0;
      end
    end
  end

  assign interval_end_o = swap;

  // Take one event a cycle and read its counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q <= '0;
      stage2_q <= '0;
    end else begin
      stage1_q.valid  <= prof_event_i.valid && prof_enable_i && init_done_o;
      stage1_q.bank   <= current_q;
      stage1_q.domain <= domain_t'(prof_event_i.domain);
      stage1_q.group  <= prof_event_i.group;
      stage1_q.miss   <= prof_event_i.miss;
      stage2_q        <= stage1_q;
    end
  end

  // Take the row from the write of the cycle before, because the RAM still returns the old row.
  // A stale interval tag reads as zero, which clears the new bank lazily.
  // Both choices are made a stage early, so that the wide select waits on no compare. The
  // stage ahead counts as fresh once its write lands, and the swap clears the bank it leaves.
  logic stage2_bypass_q;
  logic stage2_fresh_q;
  logic stage2_bypass_next_fresh;

  assign stage2_bypass_next_fresh = stage2_q.valid && (stage2_q.bank == stage1_q.bank) &&
      (stage2_q.domain == stage1_q.domain);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_bypass_q <= 1'b0;
      stage2_fresh_q  <= 1'b0;
    end else begin
      stage2_bypass_q <= stage2_bypass_next_fresh;
      stage2_fresh_q <= !(swap && (stage1_q.bank == !current_q)) &&
          (fresh_q[stage1_q.bank][stage1_q.domain] || stage2_bypass_next_fresh);
    end
  end

  assign ram_base_row = ram_row[stage2_q.bank];

  // Add the event with saturation to the bypassed row and to the RAM row side by side, and
  // choose between them afterwards, so that the bypass select does not drive the adders
  always_comb begin
    logic [NumCounters-1:0] bump;
    bump = '0;
    bump[0] = 1'b1;
    bump[1] = stage2_q.miss;
    bump[2+2*int'(stage2_q.group)] = 1'b1;
    bump[3+2*int'(stage2_q.group)] = stage2_q.miss;
    for (int unsigned counter = 0; counter < NumCounters; counter++) begin
      if (stage2_bypass_q) begin
        next_row[counter] = bump_counter(bypass_row_q[counter], bump[counter]);
      end else if (stage2_fresh_q) begin
        next_row[counter] = bump_counter(ram_base_row[counter], bump[counter]);
      end else begin
        next_row[counter] = counter_t'(bump[counter]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_row_q <= '0;
    end else begin
      bypass_row_q <= next_row;
    end
  end

  // Serve snapshot reads from the bank not being counted
  assign snap_bank = !current_q;
  assign snap_accept = snap_rd_valid_i && init_done_o && !swap && !snap_pending_q
                    && !(stage1_q.valid && (stage1_q.bank == snap_bank))
                    && !(stage2_q.valid && (stage2_q.bank == snap_bank));
  assign snap_rd_ready_o = snap_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_pending_q   <= 1'b0;
      snap_fresh_q     <= 1'b0;
      snap_counter_q   <= '0;
      snap_rsp_valid_q <= 1'b0;
      snap_data_q      <= '0;
    end else begin
      snap_pending_q   <= snap_accept;
      snap_rsp_valid_q <= snap_pending_q;
      if (snap_accept) begin
        snap_fresh_q   <= (int'(snap_rd_domain_i) < Domains)
                       && fresh_q[snap_bank][domain_t'(snap_rd_domain_i)];
        snap_counter_q <= snap_rd_counter_i;
      end
      if (snap_pending_q) begin
        snap_data_q <= '0;
        if (snap_fresh_q) begin
          snap_data_q <= snap_row[snap_counter_q];
        end
      end
    end
  end

  assign snap_rd_rsp_valid_o = snap_rsp_valid_q;
  assign snap_rd_data_o      = snap_data_q;

  // Pad the row to every counter index, so an unused index reads zero
  assign snap_row            = SnapRowWidth'(ram_row[snap_bank]);

  // Steer RAM ports
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      read_enable[bank] = stage1_q.valid && (stage1_q.bank == bank[0]);
      read_domain[bank] = stage1_q.domain;
      if (snap_accept && (snap_bank == bank[0])) begin
        read_enable[bank] = 1'b1;
        read_domain[bank] = domain_t'(snap_rd_domain_i);
      end
      write_enable[bank] = sweeping_q || (stage2_q.valid && (stage2_q.bank == bank[0]));
      write_domain[bank] = sweeping_q ? sweep_domain_q : stage2_q.domain;
      write_row[bank]    = sweeping_q ? '0 : next_row;
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    rl_ram_1r1w #(
        .Depth(Domains),
        .Width(RowWidth)
    ) u_counters (
        .clk_i  (clk_i),
        .re_i   (read_enable[bank]),
        .raddr_i(read_domain[bank]),
        .rdata_o(ram_row[bank]),
        .we_i   (write_enable[bank]),
        .waddr_i(write_domain[bank]),
        .wdata_i(write_row[bank]),
        .wmask_i(1'b1)
    );
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Snapshot request held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snap_rd_valid_i && !snap_rd_ready_o |=> snap_rd_valid_i)
  else $error("rl_profile: snapshot request withdrawn");

  // One response per accepted read
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_accept |-> ##2 snap_rd_rsp_valid_o)
  else $error("rl_profile: snapshot read not answered");

  // Never read and write one bank row for a snapshot in one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snap_accept |-> !(write_enable[snap_bank] && !sweeping_q))
  else $error("rl_profile: snapshot read meets a counter write");

  // Events only once the sweep is done
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage1_q.valid |-> init_done_o)
  else $error("rl_profile: event counted during the sweep");

  // Domain of an event within the build
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prof_event_i.valid |-> int'(prof_event_i.domain) < Domains)
  else $error("rl_profile: event for domain %0d", prof_event_i.domain);

  // The early row choice matches the bypass and the interval tags
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage2_bypass_q == ($past(stage2_q.valid) && ($past(stage2_q.bank) == stage2_q.bank) &&
      ($past(stage2_q.domain) == stage2_q.domain)) &&
      (stage2_bypass_q || stage2_fresh_q == fresh_q[stage2_q.bank][stage2_q.domain]))
  else $error("rl_profile: early row choice differs from the late one");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
