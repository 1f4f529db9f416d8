// Migration command checks

module rl_migrate_check
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge
) (
    input mig_cmd_t                        cmd_i,
    input owner_entry_t [  MaxColumns-1:0] src_owners_i,
    input owner_entry_t [  MaxColumns-1:0] dst_owners_i,
    input cam_entry_t   [Cfg.NumSlots-1:0] cam_entries_i,

    output logic        resident_o,
    output slot_id_t    home_slot_o,
    output logic        is_flush_o,
    output logic        is_release_o,
    output cmd_status_e status_o,
    output mig_op_t     close_op_o,
    output mig_op_t     commit_op_o
);

  localparam int unsigned LlcChunks = llc_chunks(Cfg);
  localparam int unsigned SfChunks = sf_chunks(Cfg);
  localparam int unsigned LlcColumns = llc_columns(Cfg);
  localparam int unsigned SfColumns = sf_columns(Cfg);
  localparam owner_entry_t OwnerFree = '{free: 1'b1, domain: '0};

  // Find the domain's resident slot
  logic     resident;
  slot_id_t home_slot;
  always_comb begin
    resident  = 1'b0;
    home_slot = '0;
    for (int unsigned index = 0; index < Cfg.NumSlots; index++) begin
      if (cam_entries_i[index].valid && (cam_entries_i[index].domain == cmd_i.domain)) begin
        resident  = 1'b1;
        home_slot = slot_id_t'(index);
      end
    end
  end

  // Check the rules in order, so the first failure names the status
  logic        is_flush;
  logic        is_release;
  logic        in_range;
  logic        src_owned;
  logic        dst_owned;
  logic        same_block;
  logic        single_column;
  cmd_status_e check_status;
  int unsigned array_chunks;
  int unsigned array_columns;
  always_comb begin
    int unsigned owned_columns;
    is_flush      = (cmd_i.kind == CmdFlushDomain);
    is_release    = (cmd_i.kind == CmdMigrateRelease);
    array_chunks  = cmd_i.sf ? SfChunks : LlcChunks;
    array_columns = cmd_i.sf ? SfColumns : LlcColumns;
    in_range      = (int'(cmd_i.domain) < Cfg.NumDomains) && (cmd_i.kind != cmd_kind_e'(2'd3));
    if (!is_flush) begin
      in_range &= (int'(cmd_i.src_chunk) < array_chunks) && (int'(cmd_i.dst_chunk) < array_chunks)
               && (int'(cmd_i.lchunk) < array_chunks)
               && (int'(cmd_i.src_column) < array_columns)
               && (int'(cmd_i.dst_column) < array_columns);
      if (is_release && !cmd_i.free_src) begin
        in_range &= (int'(cmd_i.src_new_owner) < Cfg.NumDomains);
      end
    end
    src_owned = !src_owners_i[cmd_i.src_column].free
             && (src_owners_i[cmd_i.src_column].domain == cmd_i.domain);
    dst_owned = !dst_owners_i[cmd_i.dst_column].free
             && (dst_owners_i[cmd_i.dst_column].domain == cmd_i.domain);
    same_block = (cmd_i.src_chunk == cmd_i.dst_chunk) && (cmd_i.src_column == cmd_i.dst_column);
    owned_columns = 0;
    for (int unsigned column = 0; column < MaxColumns; column++) begin
      if ((column < array_columns) && !src_owners_i[column].free &&
          (src_owners_i[column].domain == cmd_i.domain)) begin
        owned_columns++;
      end
    end
    single_column = (cmd_i.src_chunk == cmd_i.dst_chunk) || (owned_columns == 1);
    if (!in_range) begin
      check_status = CmdErrRule;
    end else if ((is_flush || cmd_i.sf) && !resident) begin
      check_status = CmdErrSlot;
    end else if (is_flush) begin
      check_status = CmdOk;
    end else if (!src_owned || !dst_owned) begin
      check_status = CmdErrOwner;
    end else if (same_block) begin
      check_status = CmdErrRule;
    end else if (!single_column) begin
      check_status = CmdErrColumns;
    end else begin
      check_status = CmdOk;
    end
  end

  // Form the close and commit of the window
  mig_op_t close_op;
  mig_op_t commit_op;
  always_comb begin
    close_op               = '0;
    close_op.valid         = 1'b1;
    close_op.kind          = MigClose;
    close_op.sf            = cmd_i.sf;
    close_op.domain        = cmd_i.domain;
    close_op.block_a       = '{sf: cmd_i.sf, pchunk: cmd_i.src_chunk, column: cmd_i.src_column};
    close_op.block_b       = '{sf: cmd_i.sf, pchunk: cmd_i.dst_chunk, column: cmd_i.dst_column};
    close_op.block_b_valid = 1'b1;

    commit_op              = close_op;
    commit_op.kind         = MigCommit;
    commit_op.owner_a      = '{free: 1'b0, domain: cmd_i.domain};
    commit_op.owner_b      = '{free: 1'b0, domain: cmd_i.domain};
    if (is_release) begin
      commit_op.owner_a = cmd_i.free_src ? OwnerFree : '{free: 1'b0, domain: cmd_i.src_new_owner};
      commit_op.clear_occ_a = 1'b1;
    end
    commit_op.map_write  = resident;
    commit_op.map_slot   = home_slot;
    commit_op.map_lchunk = cmd_i.lchunk;
    commit_op.map_entry  = '{valid: 1'b1, group: cmd_i.group, pchunk: cmd_i.dst_chunk};
  end

  assign resident_o   = resident;
  assign home_slot_o  = home_slot;
  assign is_flush_o   = is_flush;
  assign is_release_o = is_release;
  assign status_o     = check_status;
  assign close_op_o   = close_op;
  assign commit_op_o  = commit_op;

endmodule
