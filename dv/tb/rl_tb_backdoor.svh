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
  row_mask = '0;
  row_mask[way*BdLlcCodeBits+:BdLlcCodeBits] = mask[BdLlcCodeBits-1:0];
  dut.u_tag_pipe.u_llc.u_tag_ram.`RL_TB_STORE.flip_bits(LlcSetBits'(set), row_mask);
  tb_info($sformatf("backdoor: LLC tag set %0d way %0d flipped by 0x%0h", set, way,
                    mask[BdLlcCodeBits-1:0]));
endtask

// Read the stored code word of LLC tag (set, way), uncorrected
task automatic bd_read_llc_tag(int unsigned set, int unsigned way, output bd_llc_code_t code);
  logic [TbCfg.LlcWays*BdLlcCodeBits-1:0] row;
  dut.u_tag_pipe.u_llc.u_tag_ram.`RL_TB_STORE.peek(LlcSetBits'(set), row);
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
  row_mask = '0;
  row_mask[way*BdSfCodeBits+:BdSfCodeBits] = mask[BdSfCodeBits-1:0];
  dut.u_tag_pipe.u_sf.u_array.`RL_TB_STORE.flip_bits(SfSetBits'(set), row_mask);
  tb_info($sformatf("backdoor: filter set %0d way %0d flipped by 0x%0h", set, way,
                    mask[BdSfCodeBits-1:0]));
endtask

// Read the stored code word of filter entry (set, way), uncorrected
task automatic bd_read_sf_entry(int unsigned set, int unsigned way, output bd_sf_code_t code);
  logic [TbCfg.SfWays*BdSfCodeBits-1:0] row;
  dut.u_tag_pipe.u_sf.u_array.`RL_TB_STORE.peek(SfSetBits'(set), row);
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

// Flip or read one line of a data bank. Each way is its own RAM instance, so the way picks a
// constant path.
`define RL_TB_BANK(index) \
  index: \
  if (flip) \
    dut.u_tag_pipe.u_data.g_bank[index].u_bank.`RL_TB_STORE.flip_bits(LlcSetBits'(set), line); \
  else \
    dut.u_tag_pipe.u_data.g_bank[index].u_bank.`RL_TB_STORE.peek(LlcSetBits'(set), line);

task automatic bd_data_bank(bit flip, int unsigned set, int unsigned way,
                            inout logic [WordsPerLine*BdDataCodeBits-1:0] line);
  case (way)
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
    default: fail_now($sformatf("backdoor: no LLC way %0d", way));
  endcase
endtask

`undef RL_TB_BANK
`undef RL_TB_STORE

// Find a written-back line by its stored bits, flip and restore a bit of each array, and read
// the line through the block afterwards
task automatic test_backdoor_access();
  core_done_t done;
  line_addr_t addr;
  line_t expected;
  int unsigned set;
  int llc_way;
  int sf_way;
  bd_llc_code_t tag_before;
  bd_llc_code_t tag_after;
  bd_sf_code_t entry_before;
  bd_sf_code_t entry_after;
  bd_data_code_t word_before;
  bd_data_code_t word_after;

  // Domain 1 maps logical chunk 1 onto physical chunk 1, column 0, in both arrays
  addr = tb_addr(1, 1, 7, 9);
  set  = bd_llc_set(1, addr);
  start_block(1);

  do_request(0, ReqRdUnique, addr, done);
  expect_true(done.state == MesiM, "RD_UNIQUE is granted M");
  bd_find_sf_way(bd_sf_set(1, addr), addr, sf_way);
  expect_true(sf_way >= 0 && sf_way < TbCfg.ColumnWays, $sformatf(
              "filter entry found in the owned column (way %0d)", sf_way));
  if (sf_way >= 0) begin
    bd_read_sf_entry(bd_sf_set(1, addr), sf_way, entry_before);
    expect_true(entry_before[BdSfEntryBits-2] && entry_before[SfChunkBits+BdSfTagBits],
                "filter entry is exclusive with core 0 as its sharer");
    bd_flip_sf_entry(bd_sf_set(1, addr), sf_way, bd_mask_t'(1) << (BdSfEntryBits + 1));
    bd_read_sf_entry(bd_sf_set(1, addr), sf_way, entry_after);
    expect_true(entry_after == (entry_before ^ (bd_sf_code_t'(1) << (BdSfEntryBits + 1))),
                "filter check bit flipped");
    bd_flip_sf_entry(bd_sf_set(1, addr), sf_way, bd_mask_t'(1) << (BdSfEntryBits + 1));
    bd_read_sf_entry(bd_sf_set(1, addr), sf_way, entry_after);
    expect_true(entry_after == entry_before, "filter entry restored");
  end

  do_request(0, ReqWriteback, addr, done);
  expect_true(!done.error, "the write-back completes");
  wait_idle(2000);
  expected = line_value(addr, model.latest_of(addr));

  bd_find_llc_way(set, addr, llc_way);
  expect_true(llc_way >= 0 && llc_way < TbCfg.ColumnWays, $sformatf(
              "LLC line found in the owned column (way %0d)", llc_way));
  if (llc_way >= 0) begin
    bd_read_llc_tag(set, llc_way, tag_before);
    expect_true(tag_before[BdLlcEntryBits-2], "the written-back line is dirty");
    bd_flip_llc_tag(set, llc_way, bd_mask_t'(1) << 2);
    bd_read_llc_tag(set, llc_way, tag_after);
    expect_true(tag_after == (tag_before ^ bd_llc_code_t'(4)), "tag bit 2 flipped");
    bd_flip_llc_tag(set, llc_way, bd_mask_t'(1) << 2);
    bd_read_llc_tag(set, llc_way, tag_after);
    expect_true(tag_after == tag_before, "tag restored");

    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      bd_read_data_word(set, llc_way, word, word_before);
      expect_true(word_before[WordWidth-1:0] == expected[word*WordWidth+:WordWidth], $sformatf(
                  "stored data word %0d holds the written-back value", word));
    end
    bd_read_data_word(set, llc_way, 3, word_before);
    bd_flip_data_word(set, llc_way, 3, bd_mask_t'(1) << 70);
    bd_read_data_word(set, llc_way, 3, word_after);
    expect_true(word_after == (word_before ^ (bd_data_code_t'(1) << 70)),
                "check bit 6 of data word 3 flipped");
    bd_flip_data_word(set, llc_way, 3, bd_mask_t'(1) << 70);
    bd_read_data_word(set, llc_way, 3, word_after);
    expect_true(word_after == word_before, "data word 3 restored");
  end

  // The block still returns the written-back line
  do_request(1, ReqRdShared, addr, done);
  expect_true(!done.error, "the read after the backdoor accesses completes");
  wait_idle(2000);
endtask
