// Migration slot operation and hold timer

module rl_migrate_slot
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned HoldWidth = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic slot_i,

    // Window schedule
    input logic    window_busy_i,
    input mig_op_t window_op_i,
    input logic    window_op_close_i,
    input logic    window_op_commit_i,
    input logic    window_sweep_i,
    input logic    window_sf_i,

    // Sequencer requests
    input logic        owner_start_i,
    input logic        owner_close_i,
    input logic        owner_write_i,
    input logic        flush_close_i,
    input logic        free_i,
    input logic        flush_clear_i,
    input logic        map_read_i,
    input domain_id_t  cmd_domain_i,
    input logic        cmd_sf_i,
    input chunk_idx_t  cmd_lchunk_i,
    input slot_id_t    home_slot_i,
    input logic        scan_sf_i,
    input chunk_idx_t  scan_chunk_i,
    input column_idx_t scan_column_i,

    // Held register-port request
    input tbl_req_t hold_i,
    input logic     hold_owner_write_i,
    input logic     hold_blocked_i,

    // Registered operation and what it carries
    output mig_op_t op_o,
    output logic    from_window_o,
    output logic    from_seq_o,
    output logic    port_tbl_o,
    output logic    engine_tbl_o,
    output logic    owner_sent_o,

    // Hold time
    output logic                 active_o,
    output logic                 active_sf_o,
    output logic [HoldWidth-1:0] hold_cycles_o
);

  localparam owner_entry_t OwnerFree = '{free: 1'b1, domain: '0};

  mig_op_t                 next_op;
  logic                    next_from_window;
  logic                    next_from_seq;
  logic                    next_port_tbl;
  logic                    next_engine_tbl;
  mig_op_t                 op_q;
  logic                    op_from_window_q;
  logic                    op_from_seq_q;
  logic                    op_port_tbl_q;
  logic                    op_engine_tbl_q;
  logic                    op_close_q;
  logic                    op_commit_q;
  logic                    owner_sent_q;
  logic                    active_q;
  logic                    active_sf_q;
  logic                    commit_seen_q;
  logic    [HoldWidth-1:0] hold_count_q;
  logic    [HoldWidth-1:0] hold_last_q;

  // Choose the next slot operation
  always_comb begin
    next_op          = '0;
    next_from_window = 1'b0;
    next_from_seq    = 1'b0;
    next_port_tbl    = 1'b0;
    next_engine_tbl  = 1'b0;
    if (window_busy_i) begin
      next_op          = window_op_i;
      next_from_window = 1'b1;
    end else begin
      unique case (1'b1)
        owner_close_i: begin
          next_op.valid   = 1'b1;
          next_op.kind    = MigClose;
          next_op.sf      = (hold_i.sel == TblSfOwner);
          next_op.block_a = '{sf: next_op.sf, pchunk: hold_i.index, column: hold_i.column};
          next_from_seq   = 1'b1;
        end
        owner_write_i: begin
          next_op.valid   = !owner_sent_q;
          next_op.kind    = MigOwnerWrite;
          next_op.sf      = (hold_i.sel == TblSfOwner);
          next_op.block_a = '{sf: next_op.sf, pchunk: hold_i.index, column: hold_i.column};
          next_op.owner_a = owner_entry_t'(hold_i.wdata[$bits(owner_entry_t)-1:0]);
          next_from_seq   = !owner_sent_q;
        end
        flush_close_i: begin
          next_op.valid  = 1'b1;
          next_op.kind   = MigDomainClose;
          next_op.domain = cmd_domain_i;
          next_from_seq  = 1'b1;
        end
        free_i: begin
          next_op.valid       = 1'b1;
          next_op.kind        = MigCommit;
          next_op.sf          = scan_sf_i;
          next_op.domain      = cmd_domain_i;
          next_op.block_a     = '{sf: scan_sf_i, pchunk: scan_chunk_i, column: scan_column_i};
          next_op.owner_a     = OwnerFree;
          next_op.clear_occ_a = 1'b1;
          next_from_seq       = 1'b1;
        end
        flush_clear_i: begin
          next_op.valid  = 1'b1;
          next_op.kind   = MigDomainClear;
          next_op.domain = cmd_domain_i;
          next_from_seq  = 1'b1;
        end
        default: ;
      endcase
    end

    // Keep register-port map accesses out of a commit that writes the map, because the map RAM
    // has one port, and keep every access out of an owner write, which answers on the same
    // response.
    if (map_read_i) begin
      next_op.tbl.valid = 1'b1;
      next_op.tbl.sel   = cmd_sf_i ? TblSfMap : TblLlcMap;
      next_op.tbl.slot  = home_slot_i;
      next_op.tbl.index = cmd_lchunk_i;
      next_engine_tbl   = 1'b1;
    end else if (hold_i.valid && !hold_owner_write_i && !hold_blocked_i && init_done_i &&
                 !(next_op.valid && (next_op.kind == MigOwnerWrite)) &&
                 !(next_op.valid && (next_op.kind == MigCommit) && next_op.map_write &&
                   ((hold_i.sel == TblLlcMap) || (hold_i.sel == TblSfMap)))) begin
      next_op.tbl   = hold_i;
      next_port_tbl = 1'b1;
    end
  end

  // Register the slot operation every cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q             <= '0;
      op_from_window_q <= 1'b0;
      op_from_seq_q    <= 1'b0;
      op_port_tbl_q    <= 1'b0;
      op_engine_tbl_q  <= 1'b0;
      op_close_q       <= 1'b0;
      op_commit_q      <= 1'b0;
    end else begin
      op_q             <= next_op;
      op_from_window_q <= next_from_window;
      op_from_seq_q    <= next_from_seq;
      op_port_tbl_q    <= next_port_tbl;
      op_engine_tbl_q  <= next_engine_tbl;
      op_close_q       <= next_from_window && window_op_close_i && !window_sweep_i;
      op_commit_q      <= next_from_window && window_op_commit_i && !window_sweep_i;
    end
  end

  assign op_o          = op_q;
  assign from_window_o = op_from_window_q;
  assign from_seq_o    = op_from_seq_q;
  assign port_tbl_o    = op_port_tbl_q;
  assign engine_tbl_o  = op_engine_tbl_q;

  // Note when the slot has taken the register port's owner write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_sent_q <= 1'b0;
    end else if (owner_start_i) begin
      owner_sent_q <= 1'b0;
    end else if (owner_write_i && slot_i && op_from_seq_q) begin
      owner_sent_q <= 1'b1;
    end
  end

  assign owner_sent_o = owner_sent_q;

  // Measure the hold time from the close slot to the end of the commit frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      active_sf_q   <= 1'b0;
      commit_seen_q <= 1'b0;
      hold_count_q  <= '0;
      hold_last_q   <= '0;
    end else if (slot_i && op_close_q) begin
      active_q      <= 1'b1;
      active_sf_q   <= window_sf_i;
      commit_seen_q <= 1'b0;
      hold_count_q  <= HoldWidth'(1);
    end else if (active_q && slot_i && commit_seen_q) begin
      active_q      <= 1'b0;
      commit_seen_q <= 1'b0;
      hold_last_q   <= hold_count_q;
    end else if (active_q) begin
      hold_count_q <= hold_count_q + 1'b1;
      if (slot_i && op_commit_q) begin
        commit_seen_q <= 1'b1;
      end
    end
  end

  assign active_o      = active_q;
  assign active_sf_o   = active_sf_q;
  assign hold_cycles_o = hold_last_q;

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Hold time equals the build's window constant
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_q && slot_i && commit_seen_q |->
                   int'(hold_count_q) == FrameSlots * (active_sf_q ? sf_window_slots(
      Cfg
  ) : llc_window_slots(
      Cfg
  )))
  else $error("rl_migrate_slot: hold time %0d cycles", hold_count_q);

  // A close never lands in the last slot of the previous hold
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_i && op_close_q |-> !active_q)
  else $error("rl_migrate_slot: window closed before the previous hold ended");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
