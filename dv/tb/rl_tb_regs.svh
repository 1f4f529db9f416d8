// Register offsets and fields used by the hypervisor driver

localparam logic [ApbAddrWidth-1:0] RegId = 16'h0000;
localparam logic [ApbAddrWidth-1:0] RegStatus = 16'h0020;
localparam logic [ApbAddrWidth-1:0] RegHold = 16'h0024;
localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 16'h0030;
localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 16'h0034;
localparam logic [ApbAddrWidth-1:0] RegTblIndex = 16'h0040;
localparam logic [ApbAddrWidth-1:0] RegTblData = 16'h0044;
localparam logic [ApbAddrWidth-1:0] RegCmdCtrl = 16'h0050;
localparam logic [ApbAddrWidth-1:0] RegCmdSrc = 16'h0054;
localparam logic [ApbAddrWidth-1:0] RegCmdDst = 16'h0058;
localparam logic [ApbAddrWidth-1:0] RegCmdStatus = 16'h005c;
localparam logic [ApbAddrWidth-1:0] RegCmdResult = 16'h0060;
localparam logic [ApbAddrWidth-1:0] RegErrBase = 16'h0100;
localparam logic [ApbAddrWidth-1:0] RegBudgetBase = 16'h0400;
localparam logic [ApbAddrWidth-1:0] RegReserveBase = 16'h0600;
localparam logic [31:0] RegIdValue = 32'h524c_0100;

function automatic logic [ApbAddrWidth-1:0] reg_err(err_kind_e kind, int unsigned word);
  return RegErrBase + 16'(int'(kind) * 16 + word * 4);
endfunction

function automatic logic [31:0] tbl_index_value(tbl_sel_e sel, int unsigned slot,
                                                int unsigned index, int unsigned column);
  logic [31:0] value;
  value = '0;
  value[2:0] = sel;
  value[7:4] = 4'(slot);
  value[14:8] = 7'(index);
  value[17:16] = 2'(column);
  return value;
endfunction

function automatic logic [31:0] map_value(int unsigned pchunk, int unsigned group, bit valid,
                                          int unsigned domain);
  logic [31:0] value;
  value = '0;
  value[6:0] = 7'(pchunk);
  value[8:7] = 2'(group);
  value[9] = valid;
  value[15:10] = 6'(domain);
  return value;
endfunction

function automatic logic [31:0] owner_value(bit free, int unsigned domain);
  logic [31:0] value;
  value = '0;
  value[5:0] = 6'(domain);
  value[6] = free;
  return value;
endfunction

function automatic logic [31:0] cam_value(bit valid, int unsigned domain);
  logic [31:0] value;
  value = '0;
  value[5:0] = 6'(domain);
  value[6] = valid;
  return value;
endfunction

function automatic logic [31:0] cmd_ctrl_value(cmd_kind_e kind, bit sf, bit free_src,
                                               int unsigned domain, int unsigned new_owner,
                                               int unsigned group);
  logic [31:0] value;
  value = '0;
  value[1:0] = kind;
  value[2] = sf;
  value[3] = free_src;
  value[13:8] = 6'(domain);
  value[21:16] = 6'(new_owner);
  value[25:24] = 2'(group);
  return value;
endfunction

function automatic logic [31:0] cmd_block_value(int unsigned chunk, int unsigned column,
                                                int unsigned lchunk);
  logic [31:0] value;
  value = '0;
  value[6:0] = 7'(chunk);
  value[9:8] = 2'(column);
  value[22:16] = 7'(lchunk);
  return value;
endfunction
