// Migration window schedule

module rl_migrate_window
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned OffsetWidth = offset_width(Cfg),
    localparam int unsigned ColumnWays = Cfg.ColumnWays,
    localparam int unsigned ColumnWayWidth = (ColumnWays > 1) ? $clog2(ColumnWays) : 1,
    localparam int unsigned StepWidth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Block pair, held by the caller while busy_o
    input logic        start_i,
    input logic        sf_i,
    input logic        sweep_i,
    input logic        release_i,
    input domain_id_t  domain_i,
    input chunk_idx_t  lchunk_i,
    input chunk_idx_t  src_chunk_i,
    input column_idx_t src_column_i,
    input chunk_idx_t  dst_chunk_i,
    input column_idx_t dst_column_i,
    input mig_op_t     close_op_i,
    input mig_op_t     commit_op_i,

    // Slot sequencing
    output logic    busy_o,
    output mig_op_t op_o,
    output logic    op_close_o,
    output logic    op_commit_o,
    input  logic    slot_taken_i,
    output logic    done_o,

    // Pipeline returns
    input logic      mig_row_valid_i,
    input mig_row_t  mig_row_i,
    input logic      mig_line_valid_i,
    input mig_line_t mig_line_i,

    // Data for write slots
    output mig_line_t mig_line_o,
    output mig_row_t  mig_wrow_o,

    // Displaced lines and filter entries
    output logic       evb_push_o,
    output line_addr_t evb_push_addr_o,
    output domain_id_t evb_push_domain_o,
    output mig_line_t  evb_push_line_o,
    output logic       binv_push_valid_o,
    output binv_push_t binv_push_o
);

  localparam int unsigned LlcSetWidth = llc_set_width(Cfg);
  localparam int unsigned LlcChunkWidth = llc_chunk_width(Cfg);
  localparam int unsigned LlcTagWidth = llc_tag_width(Cfg);
  localparam int unsigned SfSetWidth = sf_set_width(Cfg);
  localparam int unsigned SfChunkWidth = sf_chunk_width(Cfg);
  localparam int unsigned SfTagWidth = sf_tag_width(Cfg);
  localparam int unsigned LlcSteps = 2 + 2 * ColumnWays;
  localparam int unsigned SfSteps = 4;
  localparam logic [OffsetWidth-1:0] LastOffset = OffsetWidth'(Cfg.BlockSets - 1);

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseClose,
    PhaseBody,
    PhaseCommit
  } phase_e;

  typedef logic [ColumnWayWidth-1:0] column_way_t;
  typedef logic [ColumnWays-1:0] column_mask_t;
  typedef mig_entry_t [ColumnWays-1:0] column_row_t;

  // Track slot position
  phase_e                         phase_q;
  logic         [OffsetWidth-1:0] offset_q;
  logic         [  StepWidth-1:0] step_q;
  logic         [  StepWidth-1:0] last_step;
  logic                           last_offset;

  // Keep rows of the current offset
  column_row_t                    src_row_q;
  column_row_t                    dst_row_q;
  logic                           row_is_dst_q;

  // Plan each way of the offset
  column_mask_t                   plan_move;
  column_mask_t                   plan_remove;
  column_mask_t                   plan_writeback;
  column_mask_t                   plan_push;
  column_way_t  [ ColumnWays-1:0] plan_dst_way;
  column_mask_t                   dst_fill_mask;
  column_mask_t                   src_clear;
  column_row_t                    dst_fill_row;
  column_row_t                    dst_fill_row_q;
  column_mask_t                   plan_move_q;
  column_mask_t                   plan_remove_q;
  column_way_t  [ ColumnWays-1:0] plan_dst_way_q;
  column_mask_t                   dst_fill_mask_q;
  mig_row_t                       dst_wrow;

  // Hold a line between its move read and write
  logic                           line_move_q;
  logic                           line_writeback_q;
  line_addr_t                     line_addr_q;
  mig_line_t                      line_q;

  // Queue filter pushes of the offset
  column_mask_t                   push_pending_q;
  logic                           plan_ready_q;
  logic                           wrow_dst_q;

  set_idx_t                       src_set;
  set_idx_t                       dst_set;
  way_idx_t                       src_way_base;
  way_idx_t                       dst_way_base;
  column_way_t                    step_way;
  logic                           step_is_write;

  assign src_clear = plan_move_q | plan_remove_q;
  assign last_step = sf_i ? StepWidth'(SfSteps - 1) : StepWidth'(LlcSteps - 1);
  assign last_offset = (offset_q == LastOffset);
  assign busy_o = (phase_q != PhaseIdle);

  // Form physical sets and way bases
  assign src_set = (set_idx_t'(src_chunk_i) << OffsetWidth) | set_idx_t'(offset_q);
  assign dst_set = (set_idx_t'(dst_chunk_i) << OffsetWidth) | set_idx_t'(offset_q);
  assign src_way_base = way_idx_t'(src_column_i) * way_idx_t'(ColumnWays);
  assign dst_way_base = way_idx_t'(dst_column_i) * way_idx_t'(ColumnWays);

  // Decode LLC body step into way and half
  always_comb begin
    logic [StepWidth-1:0] way_step;
    way_step      = step_q - StepWidth'(2);
    step_way      = column_way_t'(way_step >> 1);
    step_is_write = way_step[0];
  end

  // Line address of a stored entry at this offset. Only the tag and chunk bits are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_addr_t entry_addr(mig_entry_t entry, logic sf,
                                            logic [OffsetWidth-1:0] offset);
    line_addr_t llc_addr;
    line_addr_t sf_addr;
    llc_addr = (line_addr_t'(entry.tag[LlcTagWidth-1:0]) << LlcSetWidth)
             | (line_addr_t'(entry.lchunk[LlcChunkWidth-1:0]) << OffsetWidth)
             | line_addr_t'(offset);
    sf_addr = (line_addr_t'(entry.tag[SfTagWidth-1:0]) << SfSetWidth)
            | (line_addr_t'(entry.lchunk[SfChunkWidth-1:0]) << OffsetWidth)
            | line_addr_t'(offset);
    return sf ? sf_addr : llc_addr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Plan moves and displacements
  always_comb begin
    column_mask_t free;
    logic         wanted;
    logic         usable;
    plan_move      = '0;
    plan_remove    = '0;
    plan_writeback = '0;
    plan_push      = '0;
    plan_dst_way   = '0;
    dst_fill_mask  = '0;
    dst_fill_row   = '0;
    for (int unsigned way = 0; way < ColumnWays; way++) begin
      free[way] = !sweep_i && !dst_row_q[way].valid && !dst_row_q[way].uncorrectable;
    end
    for (int unsigned way = 0; way < ColumnWays; way++) begin
      usable = src_row_q[way].valid && !src_row_q[way].uncorrectable;
      wanted = !sweep_i && usable && (src_row_q[way].lchunk == lchunk_i);
      if (wanted && (free != '0)) begin
        plan_move[way] = 1'b1;
        for (int unsigned target = ColumnWays; target > 0; target--) begin
          if (free[target-1]) begin
            plan_dst_way[way] = column_way_t'(target - 1);
          end
        end
        free[plan_dst_way[way]] = 1'b0;
        dst_fill_mask[plan_dst_way[way]] = 1'b1;
        dst_fill_row[plan_dst_way[way]] = src_row_q[way];
      end else if (wanted || ((sweep_i || release_i) &&
                              (src_row_q[way].valid || src_row_q[way].uncorrectable))) begin
        plan_remove[way]    = 1'b1;
        // A sweep writes clean lines too, because the domain's write-backs can still update
        // a line in place between the row read and the move read of a block that stays open.
        plan_writeback[way] = !sf_i && usable && (src_row_q[way].dirty || sweep_i);
        plan_push[way]      = sf_i && usable;
      end
    end
  end

  // Drive the operation of the current slot
  always_comb begin
    op_o        = '0;
    op_close_o  = 1'b0;
    op_commit_o = 1'b0;
    unique case (phase_q)
      PhaseClose: begin
        op_o       = close_op_i;
        op_close_o = 1'b1;
      end
      PhaseCommit: begin
        op_o        = commit_op_i;
        op_commit_o = 1'b1;
      end
      PhaseBody: begin
        op_o.sf     = sf_i;
        op_o.domain = domain_i;
        // Row reads name the block's ways, in which the arrays log and mark errors
        if (step_q == StepWidth'(0)) begin
          op_o.valid    = 1'b1;
          op_o.kind     = MigRowRead;
          op_o.set      = src_set;
          op_o.way_mask = way_mask_t'({ColumnWays{1'b1}}) << src_way_base;
        end else if (step_q == StepWidth'(1)) begin
          op_o.valid    = !sweep_i;
          op_o.kind     = MigRowRead;
          op_o.set      = dst_set;
          op_o.way_mask = way_mask_t'({ColumnWays{1'b1}}) << dst_way_base;
        end else if (sf_i) begin
          op_o.kind = MigRowWrite;
          if (step_q == StepWidth'(2)) begin
            op_o.valid = (dst_fill_mask_q != '0);
            op_o.set = dst_set;
            op_o.way_mask = way_mask_t'(dst_fill_mask_q) << dst_way_base;
            op_o.entry = dst_fill_row[0];
          end else begin
            op_o.valid = (src_clear != '0);
            op_o.set = src_set;
            op_o.way_mask = way_mask_t'(src_clear) << src_way_base;
          end
        end else if (!step_is_write) begin
          op_o.valid = plan_move_q[step_way] || plan_remove_q[step_way];
          op_o.kind  = MigMoveRead;
          op_o.set   = src_set;
          op_o.way   = src_way_base + way_idx_t'(step_way);
        end else begin
          op_o.valid = plan_move_q[step_way];
          op_o.kind  = MigMoveWrite;
          op_o.set   = dst_set;
          op_o.way   = dst_way_base + way_idx_t'(plan_dst_way_q[step_way]);
          op_o.entry = src_row_q[step_way];
        end
        if (!op_o.valid) begin
          op_o.kind = MigNone;
        end
      end
      default: ;
    endcase
  end

  // Advance the slot position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= PhaseIdle;
      offset_q <= '0;
      step_q   <= '0;
    end else if (phase_q == PhaseIdle) begin
      if (start_i) begin
        phase_q  <= PhaseClose;
        offset_q <= '0;
        step_q   <= '0;
      end
    end else if (slot_taken_i) begin
      unique case (phase_q)
        PhaseClose: phase_q <= PhaseBody;
        PhaseBody: begin
          if (step_q == last_step) begin
            step_q <= '0;
            if (last_offset) begin
              phase_q <= PhaseCommit;
            end else begin
              offset_q <= offset_q + 1'b1;
            end
          end else begin
            step_q <= step_q + 1'b1;
          end
        end
        default: phase_q <= PhaseIdle;
      endcase
    end
  end

  assign done_o = slot_taken_i && (phase_q == PhaseCommit);

  // Capture rows and note which read comes back next
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_is_dst_q <= 1'b0;
      src_row_q    <= '0;
      dst_row_q    <= '0;
      plan_ready_q <= 1'b0;
    end else begin
      plan_ready_q <= 1'b0;
      if (slot_taken_i && (phase_q == PhaseBody) && (step_q <= StepWidth'(1))) begin
        row_is_dst_q <= (step_q == StepWidth'(1));
      end
      if (mig_row_valid_i && busy_o) begin
        for (int unsigned way = 0; way < ColumnWays; way++) begin
          if (row_is_dst_q) begin
            dst_row_q[way] <= mig_row_i[dst_way_base+way_idx_t'(way)];
          end else begin
            src_row_q[way] <= mig_row_i[src_way_base+way_idx_t'(way)];
          end
        end
        plan_ready_q <= row_is_dst_q || sweep_i;
      end
    end
  end

  // Send filter pushes once the offset's plan is known
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_pending_q <= '0;
    end else if (plan_ready_q) begin
      push_pending_q <= plan_push;
    end else begin
      push_pending_q <= push_pending_q & (push_pending_q - 1'b1);
    end
  end

  always_comb begin
    column_way_t push_way;
    push_way = '0;
    for (int unsigned way = ColumnWays; way > 0; way--) begin
      if (push_pending_q[way-1]) begin
        push_way = column_way_t'(way - 1);
      end
    end
    binv_push_valid_o   = (push_pending_q != '0);
    binv_push_o.addr    = entry_addr(src_row_q[push_way], 1'b1, offset_q);
    binv_push_o.domain  = domain_i;
    binv_push_o.sharers = src_row_q[push_way].sharers;
    binv_push_o.reserve = 1'b1;
  end

  // Send the body operations from a registered copy of the plan, which keeps the plan's search
  // off the path to the slot register. The rows settle at least three cycles before the next
  // migration slot, so the copy of the cycle before is the same plan.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_move_q     <= '0;
      plan_remove_q   <= '0;
      plan_dst_way_q  <= '0;
      dst_fill_mask_q <= '0;
    end else begin
      plan_move_q     <= plan_move;
      plan_remove_q   <= plan_remove;
      plan_dst_way_q  <= plan_dst_way;
      dst_fill_mask_q <= dst_fill_mask;
    end
  end

  // Record where a move read's line goes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_move_q      <= 1'b0;
      line_writeback_q <= 1'b0;
      line_addr_q      <= '0;
      line_q           <= '0;
      wrow_dst_q       <= 1'b0;
      dst_fill_row_q   <= '0;
    end else begin
      dst_fill_row_q <= dst_fill_row;
      if (slot_taken_i && (phase_q == PhaseBody) && !sf_i && (step_q >= StepWidth'(2)) &&
          !step_is_write) begin
        line_move_q      <= plan_move[step_way];
        line_writeback_q <= plan_writeback[step_way];
        line_addr_q      <= entry_addr(src_row_q[step_way], 1'b0, offset_q);
      end
      if (mig_line_valid_i && line_move_q) begin
        line_q <= mig_line_i;
      end
      if (slot_taken_i && (phase_q == PhaseBody) && sf_i && (step_q >= StepWidth'(2))) begin
        wrow_dst_q <= (step_q == StepWidth'(2));
      end
    end
  end

  // Send the destination row from a register. The rows and the plan hold from the last row read
  // of the offset to the next migration slot, so the copy of the cycle before is the same row.
  always_comb begin
    dst_wrow = '0;
    for (int unsigned way = 0; way < ColumnWays; way++) begin
      dst_wrow[dst_way_base+way_idx_t'(way)] = dst_fill_row_q[way];
    end
  end

  assign mig_line_o        = line_q;
  assign mig_wrow_o        = wrow_dst_q ? dst_wrow : '0;
  assign evb_push_o        = mig_line_valid_i && line_writeback_q && busy_o;
  assign evb_push_addr_o   = line_addr_q;
  assign evb_push_domain_o = domain_i;
  assign evb_push_line_o   = mig_line_i;

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Start only when idle
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("rl_migrate_window: start while busy");

  // Row returns only while running
  assert property (@(posedge clk_i) disable iff (!rst_ni) mig_row_valid_i |-> busy_o)
  else $error("rl_migrate_window: row without a window");

  // A move never targets a way twice
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> $countones(
      dst_fill_mask
  ) == $countones(
      plan_move
  ))
  else $error("rl_migrate_window: destination way planned twice");

  // The body operation of a slot comes from the plan of its rows. The copy sent in the slot was
  // taken in the cycle before, so it must still equal the plan in the slot cycle itself.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_taken_i && (phase_q == PhaseBody) && (step_q >= StepWidth'(2)) |->
      plan_move_q == plan_move && plan_remove_q == plan_remove &&
      plan_dst_way_q == plan_dst_way && dst_fill_mask_q == dst_fill_mask)
  else $error("rl_migrate_window: plan changed between its copy and its slot");

  // The registered destination row is the row of the plan
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wrow_dst_q |-> dst_fill_row_q == dst_fill_row)
  else $error("rl_migrate_window: destination row changed before its write");

  // Count the slots of each window
  int unsigned slots_seen;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_seen <= 0;
    end else if (start_i) begin
      slots_seen <= 0;
    end else if (busy_o && slot_taken_i) begin
      slots_seen <= slots_seen + 1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_o |-> slots_seen + 1 == (sf_i ? sf_window_slots(
      Cfg
  ) : llc_window_slots(
      Cfg
  )))
  else $error("rl_migrate_window: %0d slots in a window", slots_seen + 1);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
