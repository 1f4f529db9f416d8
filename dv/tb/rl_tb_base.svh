// Testbench build settings and helpers

`ifdef RL_SMALL
localparam rl_cfg_t TbCfg = RlCfgSmall;
localparam string BuildName = "small";
`else
localparam rl_cfg_t TbCfg = RlCfgLarge;
localparam string BuildName = "large";
`endif

localparam int unsigned NumCores = TbCfg.NumCores;
localparam int unsigned NumDomains = TbCfg.NumDomains;
localparam int unsigned NumSlots = TbCfg.NumSlots;
localparam int unsigned NumColumns = TbCfg.LlcWays / TbCfg.ColumnWays;
localparam int unsigned LlcChunks = TbCfg.LlcSets / TbCfg.BlockSets;
localparam int unsigned SfChunks = TbCfg.SfSets / TbCfg.BlockSets;
localparam int unsigned OffsetBits = $clog2(TbCfg.BlockSets);
localparam int unsigned LlcSetBits = $clog2(TbCfg.LlcSets);
localparam int unsigned SfSetBits = $clog2(TbCfg.SfSets);
localparam int unsigned LlcChunkBits = LlcSetBits - OffsetBits;
localparam int unsigned SfChunkBits = SfSetBits - OffsetBits;

// Link credits the block hands out, and the read-hit latency
localparam int unsigned SpecReqCredits = 16;
localparam int unsigned SpecRspCredits = 8;
localparam int unsigned SpecDinCredits = 4;
localparam int unsigned SpecMaxOutCredits = 31;
localparam int unsigned SpecHitLatency = 9;

// Longest wait of a line forwarded outside a booking, once it has its two credits
localparam int unsigned SpecForwardWait = 9;

// Initialization sweep: rows of the deepest array
`ifdef RL_SMALL
localparam int unsigned SpecSweep = 1024;
`else
localparam int unsigned SpecSweep = 2048;
`endif

// Window hold times in cycles, the same in both builds
localparam int unsigned SpecLlcWindow = 1296;
localparam int unsigned SpecSfWindow = 528;

// Run state shared by every testbench class
longint unsigned tb_cycle;
int unsigned tb_errors;
string tb_first_error;
int unsigned tb_verbose;

function automatic void tb_error(string msg);
  if (tb_errors == 0) tb_first_error = msg;
  tb_errors++;
  $display("[%0d] ERROR %s", tb_cycle, msg);
endfunction

function automatic void tb_info(string msg);
  $display("[%0d] %s", tb_cycle, msg);
endfunction

function automatic void tb_debug(string msg);
  if (tb_verbose > 0) $display("[%0d] %s", tb_cycle, msg);
endfunction

function automatic string addr_str(line_addr_t addr);
  return $sformatf("0x%0h", {addr, 6'b0});
endfunction

// Xorshift generator, so both simulators draw the same stimulus
class rl_tb_rng;
  bit [31:0] state;

  function new(int unsigned seed);
    state = seed ^ 32'h9e37_79b9;
    if (state == 0) state = 32'h1;
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return next() % limit;
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction
endclass

// Line values carry their own address and version, so a stale or misplaced
// line is told from the right one by its contents alone.
localparam logic [2:0] PatternMark = 3'b101;

function automatic line_t line_value(line_addr_t addr, int unsigned version);
  line_t value;
  for (int word = 0; word < WordsPerLine; word++) begin
    value[word*WordWidth+:WordWidth] = {addr, version[15:0], 3'(word), PatternMark};
  end
  return value;
endfunction

function automatic bit line_decode(line_t value, output line_addr_t addr,
                                   output int unsigned version);
  logic [WordWidth-1:0] first;
  first = value[WordWidth-1:0];
  addr = first[WordWidth-1-:LineAddrWidth];
  version = 32'(first[21:6]);
  return value == line_value(addr, version);
endfunction

function automatic string mesi_str(mesi_e state);
  case (state)
    MesiI:   return "I";
    MesiS:   return "S";
    MesiE:   return "E";
    default: return "M";
  endcase
endfunction

function automatic string req_str(req_op_e op);
  case (op)
    ReqRdShared: return "RD_SHARED";
    ReqRdUnique: return "RD_UNIQUE";
    ReqUpgrade: return "UPGRADE";
    default: return "WRITEBACK";
  endcase
endfunction

function automatic string snp_str(snp_op_e op);
  case (op)
    SnpShared: return "SNP_SHARED";
    SnpInv: return "SNP_INV";
    SnpBackInv: return "BACK_INV";
    default: return "SNP_?";
  endcase
endfunction

// Line address of a domain: tag above both index widths, then chunk and offset
function automatic line_addr_t tb_addr(int unsigned domain, int unsigned lchunk,
                                       int unsigned offset, int unsigned tag);
  line_addr_t addr;
  addr = '0;
  addr[OffsetBits-1:0] = OffsetBits'(offset);
  addr[OffsetBits+:LlcChunkBits] = LlcChunkBits'(lchunk);
  addr[12+:16] = 16'(tag);
  addr[36+:6] = 6'(domain);
  return addr;
endfunction
