// Register offsets and fields used by the hypervisor driver

`include "rl_tb_regs_map.svh"

// Read and build fields by the header's masks and shifts
function automatic logic [31:0] reg_field(logic [31:0] value, logic [31:0] mask,
                                          logic [31:0] shift);
  return (value & mask) >> shift;
endfunction

function automatic logic [31:0] reg_put(logic [31:0] mask, logic [31:0] shift,
                                        longint unsigned field);
  return 32'(field << shift) & mask;
endfunction

localparam logic [ApbAddrWidth-1:0] RegId = ApbAddrWidth'(RL_LLC_ID_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegStatus = ApbAddrWidth'(RL_LLC_STATUS_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegHold = ApbAddrWidth'(RL_LLC_HOLD_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegIrqStatus = ApbAddrWidth'(RL_LLC_IRQ_STATUS_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegIrqEnable = ApbAddrWidth'(RL_LLC_IRQ_ENABLE_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegTblIndex = ApbAddrWidth'(RL_LLC_TBL_INDEX_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegTblData = ApbAddrWidth'(RL_LLC_TBL_DATA_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegCmdCtrl = ApbAddrWidth'(RL_LLC_CMD_CTRL_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegCmdSrc = ApbAddrWidth'(RL_LLC_CMD_SRC_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegCmdDst = ApbAddrWidth'(RL_LLC_CMD_DST_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegCmdStatus = ApbAddrWidth'(RL_LLC_CMD_STATUS_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegCmdResult = ApbAddrWidth'(RL_LLC_CMD_RESULT_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegProfCtrl = ApbAddrWidth'(RL_LLC_PROF_CTRL_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegProfInterval = ApbAddrWidth'(RL_LLC_PROF_INTERVAL_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegProfStatus = ApbAddrWidth'(RL_LLC_PROF_STATUS_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegErrMask = ApbAddrWidth'(RL_LLC_ERR_MASK_OFFSET);
localparam logic [ApbAddrWidth-1:0] RegErrBase = ApbAddrWidth'(RL_LLC_ERR_COUNT_OFFSET(0));
localparam logic [ApbAddrWidth-1:0] RegBudgetBase = ApbAddrWidth'(RL_LLC_BUDGET_OFFSET(0));
localparam logic [ApbAddrWidth-1:0] RegReserveBase = ApbAddrWidth'(RL_LLC_RESERVE_OFFSET(0));
localparam logic [31:0] RegIdValue = RL_LLC_ID_VALUE;

function automatic logic [ApbAddrWidth-1:0] reg_err(err_kind_e kind, int unsigned word);
  return ApbAddrWidth'(RL_LLC_ERR_COUNT_OFFSET(int'(kind)) + 4 * word);
endfunction

function automatic logic [ApbAddrWidth-1:0] reg_budget(int unsigned domain);
  return ApbAddrWidth'(RL_LLC_BUDGET_OFFSET(domain));
endfunction

function automatic logic [ApbAddrWidth-1:0] reg_reserve(int unsigned domain);
  return ApbAddrWidth'(RL_LLC_RESERVE_OFFSET(domain));
endfunction

function automatic logic [ApbAddrWidth-1:0] reg_snap(int unsigned domain, int unsigned counter);
  return ApbAddrWidth'(RL_LLC_SNAP_OFFSET(domain, counter));
endfunction

function automatic logic [31:0] tbl_index_value(tbl_sel_e sel, int unsigned slot,
                                                int unsigned index, int unsigned column);
  return reg_put(
      RL_LLC_TBL_INDEX_SEL_MASK, RL_LLC_TBL_INDEX_SEL_SHIFT, sel
  ) | reg_put(
      RL_LLC_TBL_INDEX_SLOT_MASK, RL_LLC_TBL_INDEX_SLOT_SHIFT, slot
  ) | reg_put(
      RL_LLC_TBL_INDEX_INDEX_MASK, RL_LLC_TBL_INDEX_INDEX_SHIFT, index
  ) | reg_put(
      RL_LLC_TBL_INDEX_COLUMN_MASK, RL_LLC_TBL_INDEX_COLUMN_SHIFT, column
  );
endfunction

function automatic logic [31:0] map_value(int unsigned pchunk, int unsigned group, bit valid,
                                          int unsigned domain);
  return reg_put(
      RL_LLC_TBL_MAP_PCHUNK_MASK, RL_LLC_TBL_MAP_PCHUNK_SHIFT, pchunk
  ) | reg_put(
      RL_LLC_TBL_MAP_GROUP_MASK, RL_LLC_TBL_MAP_GROUP_SHIFT, group
  ) | reg_put(
      RL_LLC_TBL_MAP_VALID_MASK, RL_LLC_TBL_MAP_VALID_SHIFT, valid
  ) | reg_put(
      RL_LLC_TBL_MAP_RESTORE_MASK, RL_LLC_TBL_MAP_RESTORE_SHIFT, domain
  );
endfunction

function automatic logic [31:0] owner_value(bit free, int unsigned domain);
  return reg_put(
      RL_LLC_TBL_OWNER_DOMAIN_MASK, RL_LLC_TBL_OWNER_DOMAIN_SHIFT, domain
  ) | reg_put(
      RL_LLC_TBL_OWNER_FREE_MASK, RL_LLC_TBL_OWNER_FREE_SHIFT, free
  );
endfunction

function automatic logic [31:0] cam_value(bit valid, int unsigned domain);
  return reg_put(
      RL_LLC_TBL_CAM_DOMAIN_MASK, RL_LLC_TBL_CAM_DOMAIN_SHIFT, domain
  ) | reg_put(
      RL_LLC_TBL_CAM_VALID_MASK, RL_LLC_TBL_CAM_VALID_SHIFT, valid
  );
endfunction

function automatic logic [31:0] cmd_ctrl_value(cmd_kind_e kind, bit sf, bit free_src,
                                               int unsigned domain, int unsigned new_owner,
                                               int unsigned group);
  return reg_put(
      RL_LLC_CMD_CTRL_KIND_MASK, RL_LLC_CMD_CTRL_KIND_SHIFT, kind
  ) | reg_put(
      RL_LLC_CMD_CTRL_SF_MASK, RL_LLC_CMD_CTRL_SF_SHIFT, sf
  ) | reg_put(
      RL_LLC_CMD_CTRL_FREE_SRC_MASK, RL_LLC_CMD_CTRL_FREE_SRC_SHIFT, free_src
  ) | reg_put(
      RL_LLC_CMD_CTRL_DOMAIN_MASK, RL_LLC_CMD_CTRL_DOMAIN_SHIFT, domain
  ) | reg_put(
      RL_LLC_CMD_CTRL_NEW_OWNER_MASK, RL_LLC_CMD_CTRL_NEW_OWNER_SHIFT, new_owner
  ) | reg_put(
      RL_LLC_CMD_CTRL_GROUP_MASK, RL_LLC_CMD_CTRL_GROUP_SHIFT, group
  );
endfunction

// CMD_SRC and CMD_DST share the chunk and column fields
function automatic logic [31:0] cmd_block_value(int unsigned chunk, int unsigned column,
                                                int unsigned lchunk);
  return reg_put(
      RL_LLC_CMD_SRC_CHUNK_MASK, RL_LLC_CMD_SRC_CHUNK_SHIFT, chunk
  ) | reg_put(
      RL_LLC_CMD_SRC_COLUMN_MASK, RL_LLC_CMD_SRC_COLUMN_SHIFT, column
  ) | reg_put(
      RL_LLC_CMD_SRC_LCHUNK_MASK, RL_LLC_CMD_SRC_LCHUNK_SHIFT, lchunk
  );
endfunction
