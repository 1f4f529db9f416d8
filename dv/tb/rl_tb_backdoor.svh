// Backdoor access to the LLC tag, filter and data arrays

// The behavioural RAM models hold the words unless the macros are built
`ifdef RL_MACROS
`define RL_TB_STORE g_macros.u_tiles
`else
`define RL_TB_STORE g_behavioral
`endif

// Stored word widths: entry in the low bits, SECDED check bits above it
localparam int unsigned BdLlcEntryBits = llc_entry_width(TbCfg);
localparam int unsigned BdLlcCodeBits =
    BdLlcEntryBits + rl_secded_pkg::secded_check_width(BdLlcEntryBits);
localparam int unsigned BdSfEntryBits = sf_entry_width(TbCfg);
localparam int unsigned BdSfCodeBits =
    BdSfEntryBits + rl_secded_pkg::secded_check_width(BdSfEntryBits);
localparam int unsigned BdDataCodeBits = WordWidth + rl_secded_pkg::secded_check_width(WordWidth);
localparam int unsigned BdLlcTagBits = llc_tag_width(TbCfg);
localparam int unsigned BdSfTagBits = sf_tag_width(TbCfg);

// A netlist keeps no array hierarchy, so there every backdoor access fails its test
localparam string BdNoArrays = "backdoor: the RAM arrays cannot be reached in a netlist";

typedef logic [127:0] bd_mask_t;
typedef logic [BdLlcCodeBits-1:0] bd_llc_code_t;
typedef logic [BdSfCodeBits-1:0] bd_sf_code_t;
typedef logic [BdDataCodeBits-1:0] bd_data_code_t;

// Physical LLC set of a line that sits in physical chunk pchunk
function automatic int unsigned bd_llc_set(int unsigned pchunk, line_addr_t addr);
  return pchunk * TbCfg.BlockSets + int'(addr[OffsetBits-1:0]);
endfunction

// Physical filter set of a line whose filter map entry points at pchunk
function automatic int unsigned bd_sf_set(int unsigned pchunk, line_addr_t addr);
  return pchunk * TbCfg.BlockSets + int'(addr[OffsetBits-1:0]);
endfunction

// Flip bits of the stored code word of LLC tag (set, way). Bit 0 is the low tag bit, the entry
// ends with lchunk, dirty and valid, and the check bits follow from BdLlcEntryBits up. One bit
// gives a correctable error, two bits an uncorrectable one.
task automatic bd_flip_llc_tag(int unsigned set, int unsigned way, bd_mask_t mask);
  logic [TbCfg.LlcWays*BdLlcCodeBits-1:0] row_mask;
  // Errors can make ways unusable and lines unplaceable, which the model does not follow
  model.check_fills = 1'b0;
  row_mask = '0;
  row_mask[way*BdLlcCodeBits+:BdLlcCodeBits] = mask[BdLlcCodeBits-1:0];
`ifdef RL_NETLIST
  fail_now(BdNoArrays);
`else
  dut.u_tag_pipe.u_llc.u_tag_ram.`RL_TB_STORE.flip_bits(LlcSetBits'(set), row_mask);
`endif
  tb_info($sformatf("backdoor: LLC tag set %0d way %0d flipped by 0x%0h", set, way,
                    mask[BdLlcCodeBits-1:0]));
endtask

// Read the stored code word of LLC tag (set, way), uncorrected
task automatic bd_read_llc_tag(int unsigned set, int unsigned way, output bd_llc_code_t code);
  logic [TbCfg.LlcWays*BdLlcCodeBits-1:0] row;
`ifdef RL_NETLIST
  fail_now(BdNoArrays);
  row = 'x;
`else
  dut.u_tag_pipe.u_llc.u_tag_ram.`RL_TB_STORE.peek(LlcSetBits'(set), row);
`endif
  code = row[way*BdLlcCodeBits+:BdLlcCodeBits];
endtask

// Find the LLC way of set that holds addr (valid, same logical chunk and tag), or -1. It
// compares the raw stored bits, so call it before flipping any of them.
task automatic bd_find_llc_way(int unsigned set, line_addr_t addr, output int way);
  bd_llc_code_t code;
  logic [BdLlcEntryBits-1:0] expected;
  expected = {1'b1, addr[OffsetBits+:LlcChunkBits], addr[LlcSetBits+:BdLlcTagBits]};
  way = -1;
  for (int unsigned index = 0; index < TbCfg.LlcWays; index++) begin
    bd_read_llc_tag(set, index, code);
    if (code[BdLlcEntryBits-1] && {code[BdLlcEntryBits-1], code[BdLlcEntryBits-3:0]} == expected)
      way = int'(index);
  end
endtask

// Flip bits of the stored code word of filter entry (set, way). Bit 0 is the low tag bit, the
// entry ends with lchunk, sharers, exclusive and valid, and the check bits follow from
// BdSfEntryBits up.
task automatic bd_flip_sf_entry(int unsigned set, int unsigned way, bd_mask_t mask);
  logic [TbCfg.SfWays*BdSfCodeBits-1:0] row_mask;
  model.check_fills = 1'b0;
  row_mask = '0;
  row_mask[way*BdSfCodeBits+:BdSfCodeBits] = mask[BdSfCodeBits-1:0];
`ifdef RL_NETLIST
  fail_now(BdNoArrays);
`else
  dut.u_tag_pipe.u_sf.u_array.`RL_TB_STORE.flip_bits(SfSetBits'(set), row_mask);
`endif
  tb_info($sformatf("backdoor: filter set %0d way %0d flipped by 0x%0h", set, way,
                    mask[BdSfCodeBits-1:0]));
endtask

// Read the stored code word of filter entry (set, way), uncorrected
task automatic bd_read_sf_entry(int unsigned set, int unsigned way, output bd_sf_code_t code);
  logic [TbCfg.SfWays*BdSfCodeBits-1:0] row;
`ifdef RL_NETLIST
  fail_now(BdNoArrays);
  row = 'x;
`else
  dut.u_tag_pipe.u_sf.u_array.`RL_TB_STORE.peek(SfSetBits'(set), row);
`endif
  code = row[way*BdSfCodeBits+:BdSfCodeBits];
endtask

// Find the filter way of set that tracks addr (valid, same logical chunk and tag), or -1
task automatic bd_find_sf_way(int unsigned set, line_addr_t addr, output int way);
  bd_sf_code_t code;
  logic [SfChunkBits+BdSfTagBits-1:0] expected;
  expected = {addr[OffsetBits+:SfChunkBits], addr[SfSetBits+:BdSfTagBits]};
  way = -1;
  for (int unsigned index = 0; index < TbCfg.SfWays; index++) begin
    bd_read_sf_entry(set, index, code);
    if (code[BdSfEntryBits-1] && code[SfChunkBits+BdSfTagBits-1:0] == expected)
      way = int'(index);
  end
endtask

// Flip bits of 64-bit data word (0 to 7) of the line in LLC (set, way). Bits 0 to 63 are data
// and bits 64 to 71 the check bits.
task automatic bd_flip_data_word(int unsigned set, int unsigned way, int unsigned word,
                                 bd_mask_t mask);
  logic [WordsPerLine*BdDataCodeBits-1:0] line_mask;
  model.check_fills = 1'b0;
  line_mask = '0;
  line_mask[word*BdDataCodeBits+:BdDataCodeBits] = mask[BdDataCodeBits-1:0];
  bd_data_bank(1'b1, set, way, line_mask);
  tb_info($sformatf("backdoor: data set %0d way %0d word %0d flipped by 0x%0h", set, way, word,
                    mask[BdDataCodeBits-1:0]));
endtask

// Read the stored code of data word (0 to 7) of the line in LLC (set, way), uncorrected
task automatic bd_read_data_word(int unsigned set, int unsigned way, int unsigned word,
                                 output bd_data_code_t code);
  logic [WordsPerLine*BdDataCodeBits-1:0] line_code;
  bd_data_bank(1'b0, set, way, line_code);
  code = line_code[word*BdDataCodeBits+:BdDataCodeBits];
endtask

// Flip or read one line of a data bank through the bank server below
logic bd_bank_flip;
int unsigned bd_bank_set;
int unsigned bd_bank_way;
logic [WordsPerLine*BdDataCodeBits-1:0] bd_bank_line;
event bd_bank_request;
event bd_bank_served;

task automatic bd_data_bank(bit flip, int unsigned set, int unsigned way,
                            inout logic [WordsPerLine*BdDataCodeBits-1:0] line);
  bd_bank_flip = flip;
  bd_bank_set  = set;
  bd_bank_way  = way;
  bd_bank_line = line;
  ->bd_bank_request;
  @(bd_bank_served);
  line = bd_bank_line;
endtask

// Each way is its own RAM instance, so the way picks a constant path. One process serves every
// access, so the sixteen paths are compiled once instead of into every caller.
`define RL_TB_BANK(index) \
  index: \
  if (bd_bank_flip) \
    dut.u_tag_pipe.u_data.g_bank[index].u_bank.`RL_TB_STORE.flip_bits(LlcSetBits'(bd_bank_set), bd_bank_line); \
  else \
    dut.u_tag_pipe.u_data.g_bank[index].u_bank.`RL_TB_STORE.peek(LlcSetBits'(bd_bank_set), bd_bank_line);

`ifdef RL_NETLIST
always begin
  @(bd_bank_request);
  fail_now(BdNoArrays);
  ->bd_bank_served;
end
`else
always begin
  @(bd_bank_request);
  case (bd_bank_way)
    `RL_TB_BANK(0)
    `RL_TB_BANK(1)
    `RL_TB_BANK(2)
    `RL_TB_BANK(3)
    `RL_TB_BANK(4)
    `RL_TB_BANK(5)
    `RL_TB_BANK(6)
    `RL_TB_BANK(7)
    `RL_TB_BANK(8)
    `RL_TB_BANK(9)
    `RL_TB_BANK(10)
    `RL_TB_BANK(11)
    `RL_TB_BANK(12)
    `RL_TB_BANK(13)
    `RL_TB_BANK(14)
    `RL_TB_BANK(15)
    default: fail_now($sformatf("backdoor: no LLC way %0d", bd_bank_way));
  endcase
  ->bd_bank_served;
end
`endif

`undef RL_TB_BANK
`undef RL_TB_STORE
