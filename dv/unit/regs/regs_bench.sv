// Register file bench of one build

module regs_bench
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg  = RlCfgSmall,
    parameter string   Name = "small"
) (
    input  logic clk_i,
    output logic done_o
);

  `include "rl_tb_regs_map.svh"

  localparam int unsigned NumErrSources = 9;
  localparam int unsigned ExpectedWaits = 2;
  localparam int unsigned MaxWaits = 200;
  localparam int unsigned TableLatency = 3;

  // Field bits of the writable registers
  localparam logic [31:0] IrqFields =
      RL_LLC_IRQ_CMD_DONE_MASK | RL_LLC_IRQ_PROF_INTERVAL_MASK | RL_LLC_IRQ_ERROR_MASK;
  localparam logic [31:0] IndexFields = RL_LLC_TBL_INDEX_SEL_MASK | RL_LLC_TBL_INDEX_SLOT_MASK |
      RL_LLC_TBL_INDEX_INDEX_MASK | RL_LLC_TBL_INDEX_COLUMN_MASK;
  localparam logic [31:0] TableDataFields = 32'h0000_FFFF;
  localparam logic [31:0] CmdCtrlFields = RL_LLC_CMD_CTRL_KIND_MASK | RL_LLC_CMD_CTRL_SF_MASK |
      RL_LLC_CMD_CTRL_FREE_SRC_MASK | RL_LLC_CMD_CTRL_DOMAIN_MASK |
      RL_LLC_CMD_CTRL_NEW_OWNER_MASK | RL_LLC_CMD_CTRL_GROUP_MASK;
  localparam logic [31:0] CmdSrcFields =
      RL_LLC_CMD_SRC_CHUNK_MASK | RL_LLC_CMD_SRC_COLUMN_MASK | RL_LLC_CMD_SRC_LCHUNK_MASK;
  localparam logic [31:0] CmdDstFields = RL_LLC_CMD_DST_CHUNK_MASK | RL_LLC_CMD_DST_COLUMN_MASK;
  localparam logic [31:0] ErrMaskFields = RL_LLC_ERR_MASK_RESET;

  // FLUSH_DOMAIN of domain 1 with every reserved bit of CMD_CTRL set
  localparam logic [31:0] FlushWithReserved = 32'hFCC0_C1F2;
  localparam mig_cmd_t FlushCommand = '{
      kind: CmdFlushDomain,
      sf: 1'b0,
      domain: 1,
      lchunk: 7'h7F,
      src_chunk: 7'h7F,
      src_column: 2'd3,
      dst_chunk: 7'h7F,
      dst_column: 2'd3,
      group: '0,
      free_src: 1'b0,
      src_new_owner: '0
  };
  localparam logic [31:0] CamEntry = 32'h0000_0040;

  logic                                                 rst_n;
  logic                                                 init_done;
  apb_req_t                                             apb_req;
  apb_rsp_t                                             apb_rsp;
  logic                                                 irq;
  logic                                                 cmd_valid;
  mig_cmd_t                                             cmd;
  tbl_req_t                                             tbl_req;
  logic                                                 tbl_ready;
  tbl_rsp_t                                             tbl_rsp;
  logic       [Cfg.NumDomains-1:0][MaxTrackerWidth-1:0] reservation;
  logic                                                 prof_enable;
  logic       [              31:0]                      prof_interval;
  logic                                                 snap_valid;
  domain_id_t                                           snap_domain;
  logic       [               3:0]                      snap_counter;
  err_event_t [ NumErrSources-1:0]                      err_events;

  rl_regs #(
      .Cfg          (Cfg),
      .apb_req_t    (apb_req_t),
      .apb_rsp_t    (apb_rsp_t),
      .NumErrSources(NumErrSources)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .init_done_i        (init_done),
      .apb_req_i          (apb_req),
      .apb_rsp_o          (apb_rsp),
      .irq_o              (irq),
      .cmd_valid_o        (cmd_valid),
      .cmd_ready_i        (1'b0),
      .cmd_o              (cmd),
      .cmd_done_i         (1'b0),
      .cmd_status_i       (CmdOk),
      .tbl_req_o          (tbl_req),
      .tbl_ready_i        (tbl_ready),
      .tbl_rsp_i          (tbl_rsp),
      .mig_busy_i         (1'b0),
      .window_active_i    (1'b0),
      .hold_cycles_i      ('0),
      .reservation_o      (reservation),
      .prof_enable_o      (prof_enable),
      .prof_interval_o    (prof_interval),
      .snap_rd_valid_o    (snap_valid),
      .snap_rd_domain_o   (snap_domain),
      .snap_rd_counter_o  (snap_counter),
      .snap_rd_ready_i    (1'b1),
      .snap_rd_rsp_valid_i(snap_valid),
      .snap_rd_data_i     ('0),
      .interval_end_i     (1'b0),
      .err_events_i       (err_events)
  );

  // Table side: every entry reads back what was last written to it, and a free entry otherwise.
  // An access to a slot, chunk or column past the build is refused and answers zero.
  logic        [15:0] table_entries  [int unsigned];
  tbl_req_t           table_writes   [$];
  logic               table_open;
  int unsigned        table_delay;
  logic        [15:0] response_data;
  logic               response_error;

  function automatic int unsigned table_key(tbl_req_t request);
    return {request.sel, request.slot, request.index, request.column};
  endfunction

  function automatic bit table_refuses(tbl_req_t request);
    unique case (request.sel)
      TblCam: return int'(request.slot) >= Cfg.NumSlots;
      TblLlcMap:
      return (int'(request.slot) >= Cfg.NumSlots) ||
          (int'(request.index) >= Cfg.LlcSets / Cfg.BlockSets);
      TblSfMap:
      return (int'(request.slot) >= Cfg.NumSlots) ||
          (int'(request.index) >= Cfg.SfSets / Cfg.BlockSets);
      TblLlcOwner:
      return (int'(request.index) >= Cfg.LlcSets / Cfg.BlockSets) ||
          (int'(request.column) >= Cfg.LlcWays / Cfg.ColumnWays);
      TblSfOwner:
      return (int'(request.index) >= Cfg.SfSets / Cfg.BlockSets) ||
          (int'(request.column) >= Cfg.SfWays / Cfg.ColumnWays);
      default: return 1'b1;
    endcase
  endfunction

  assign tbl_ready = table_open && (table_delay == 0);

  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp     <= '0;
      table_delay <= 0;
    end else begin
      tbl_rsp.valid <= 1'b0;
      if (table_delay > 1) begin
        table_delay <= table_delay - 1;
      end else if (table_delay == 1) begin
        table_delay <= 0;
        tbl_rsp     <= '{valid: 1'b1, error: response_error, rdata: response_data};
      end

      if (tbl_req.valid && tbl_ready) begin
        if (tbl_req.write) begin
          table_writes.push_back(tbl_req);
        end
        response_error <= table_refuses(tbl_req);
        if (table_refuses(tbl_req)) begin
          response_data <= '0;
        end else begin
          if (tbl_req.write) begin
            table_entries[table_key(tbl_req)] = tbl_req.wdata;
          end
          response_data <= table_entries.exists(
              table_key(tbl_req)
          ) ? table_entries[table_key(
              tbl_req
          )] : 16'h0040;
        end
        table_delay <= TableLatency;
      end
    end
  end

  int unsigned errors;

  function automatic void expect_true(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("regs %s: %s", Name, what);
    end
  endfunction

  // Run one APB access and count its wait states, driving and sampling at falling edges
  task automatic apb_access(input bit write, input logic [31:0] offset, input logic [31:0] data,
                            output logic [31:0] rdata, output bit slverr,
                            output int unsigned waits);
    apb_req = '{
        psel: 1'b1,
        penable: 1'b0,
        pwrite: write,
        paddr: ApbAddrWidth'(offset),
        pwdata: data,
        pstrb: 4'hF,
        pprot: 3'd0
    };
    @(negedge clk_i);
    apb_req.penable = 1'b1;
    waits = 0;
    while (!apb_rsp.pready) begin
      waits++;
      if (waits > MaxWaits) begin
        $fatal(1, "regs %s: access to 0x%04h never completed", Name, offset);
      end
      @(negedge clk_i);
    end
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    @(negedge clk_i);
    apb_req = '0;
  endtask

  task automatic reg_write(input logic [31:0] offset, input logic [31:0] data, output bit slverr,
                           output int unsigned waits);
    logic [31:0] unused;
    apb_access(1'b1, offset, data, unused, slverr, waits);
  endtask

  task automatic reg_read(input logic [31:0] offset, output logic [31:0] data);
    bit          slverr;
    int unsigned waits;
    apb_access(1'b0, offset, '0, data, slverr, waits);
    expect_true(!slverr, $sformatf("read of 0x%04h refused", offset));
  endtask

  function automatic logic [31:0] index_value(int unsigned sel, int unsigned chunk,
                                              int unsigned column);
    return ((sel << RL_LLC_TBL_INDEX_SEL_SHIFT) & RL_LLC_TBL_INDEX_SEL_MASK) |
        ((chunk << RL_LLC_TBL_INDEX_INDEX_SHIFT) & RL_LLC_TBL_INDEX_INDEX_MASK) |
        ((column << RL_LLC_TBL_INDEX_COLUMN_SHIFT) & RL_LLC_TBL_INDEX_COLUMN_MASK);
  endfunction

  function automatic logic [31:0] owner_value(bit free, int unsigned domain);
    return ((32'(free) << RL_LLC_TBL_OWNER_FREE_SHIFT) & RL_LLC_TBL_OWNER_FREE_MASK) |
        ((domain << RL_LLC_TBL_OWNER_DOMAIN_SHIFT) & RL_LLC_TBL_OWNER_DOMAIN_MASK);
  endfunction

  // Write one owner entry and check whether the register port refused it
  task automatic owner_write(input int unsigned sel, input bit free, input int unsigned domain,
                             input bit refused, input string what);
    bit                 slverr;
    int unsigned        waits;
    int unsigned        writes_before;
    logic        [31:0] count_before;
    logic        [31:0] count_after;
    logic        [31:0] address;
    logic        [31:0] data_before;
    logic        [31:0] data_after;

    reg_read(RL_LLC_ERR_COUNT_OFFSET(ErrRegister), count_before);
    reg_read(RL_LLC_TBL_DATA_OFFSET, data_before);
    writes_before = table_writes.size();

    // A refused write must not wait for the table, so close it for that write
    table_open = !refused;
    reg_write(RL_LLC_TBL_DATA_OFFSET, owner_value(free, domain), slverr, waits);
    table_open = 1'b1;
    expect_true(slverr == refused, $sformatf("%s: PSLVERR %0b", what, slverr));

    reg_read(RL_LLC_ERR_COUNT_OFFSET(ErrRegister), count_after);
    reg_read(RL_LLC_TBL_DATA_OFFSET, data_after);
    if (refused) begin
      expect_true(waits == ExpectedWaits, $sformatf("%s: %0d wait states", what, waits));
      expect_true(table_writes.size() == writes_before, $sformatf("%s: reached the table", what));
      expect_true(count_after == count_before + 1, $sformatf(
                  "%s: ErrRegister count %0d after %0d", what, count_after, count_before));
      reg_read(RL_LLC_ERR_ADDR_LO_OFFSET(ErrRegister), address);
      expect_true(count_before != 0 || address == RL_LLC_TBL_DATA_OFFSET, $sformatf(
                  "%s: logged at 0x%0h", what, address));
      expect_true(data_after == data_before, $sformatf(
                  "%s: TBL_DATA changed from 0x%0h to 0x%0h", what, data_before, data_after));
    end else begin
      expect_true(table_writes.size() == writes_before + 1, $sformatf(
                  "%s: %0d table writes", what, table_writes.size() - writes_before));
      if (table_writes.size() == writes_before + 1) begin
        expect_true(table_writes[$].wdata == 16'(owner_value(free, domain
                    )) && int'(table_writes[$].sel) == sel, $sformatf(
                    "%s: table got 0x%0h", what, table_writes[$].wdata));
      end
      expect_true(count_after == count_before, $sformatf("%s: logged as an error", what));
      expect_true(data_after == owner_value(free, domain), $sformatf(
                  "%s: TBL_DATA reads 0x%0h", what, data_after));
    end
    $display("regs %s: %s, %s after %0d wait states", Name, what, slverr ? "refused" : "taken",
             waits);
  endtask

  // Write a register and check that only its field bits read back
  task automatic field_write(input logic [31:0] offset, input logic [31:0] data,
                             input logic [31:0] expected, input string what);
    bit                 slverr;
    int unsigned        waits;
    logic        [31:0] value;

    reg_write(offset, data, slverr, waits);
    expect_true(!slverr, $sformatf("%s: write of 0x%08h refused", what, data));
    reg_read(offset, value);
    expect_true(value == expected, $sformatf(
                "%s reads 0x%08h after 0x%08h, expected 0x%08h", what, value, data, expected));
    $display("regs %s: %s reads 0x%08h after a write of 0x%08h", Name, what, value, data);
  endtask

  // Name an entry whose read the table refuses, and check that only TBL_INDEX changes
  task automatic refused_index(input logic [31:0] index, input string what);
    bit                 slverr;
    int unsigned        waits;
    logic        [31:0] data;
    logic        [31:0] value;

    reg_write(RL_LLC_TBL_INDEX_OFFSET, index_value(RL_LLC_TBL_SEL_CAM, 0, 0), slverr, waits);
    expect_true(!slverr, $sformatf("%s: CAM slot 0 index refused", what));
    reg_write(RL_LLC_TBL_DATA_OFFSET, CamEntry, slverr, waits);
    expect_true(!slverr, $sformatf("%s: CAM slot 0 write refused", what));

    reg_write(RL_LLC_TBL_INDEX_OFFSET, index, slverr, waits);
    expect_true(slverr, $sformatf("%s: index write taken", what));

    reg_read(RL_LLC_TBL_DATA_OFFSET, data);
    expect_true(data == CamEntry, $sformatf(
                "%s: TBL_DATA reads 0x%0h, expected 0x%0h", what, data, CamEntry));
    reg_read(RL_LLC_TBL_INDEX_OFFSET, value);
    expect_true(value == index, $sformatf(
                "%s: TBL_INDEX reads 0x%0h, expected 0x%0h", what, value, index));
    $display("regs %s: %s, index %s, TBL_DATA 0x%0h", Name, what, slverr ? "refused" : "taken",
             data);
  endtask

  initial begin
    bit                 slverr;
    int unsigned        waits;
    int unsigned        domains;
    int unsigned        block_sets;
    int unsigned        llc_chunks;
    int unsigned        sf_chunks;
    int unsigned        chunks;
    int unsigned        slots;
    int unsigned        past_chunks[$];
    logic        [31:0] past_slot;
    logic        [31:0] value;

    done_o     = 1'b0;
    errors     = 0;
    rst_n      = 1'b0;
    init_done  = 1'b0;
    apb_req    = '0;
    err_events = '0;
    table_open = 1'b1;
    repeat (4) @(negedge clk_i);
    rst_n = 1'b1;
    repeat (4) @(negedge clk_i);
    init_done = 1'b1;
    @(negedge clk_i);

    // Read the build's domain count
    reg_read(RL_LLC_CFG_DOMAINS_OFFSET, value);
    domains = (value & RL_LLC_CFG_DOMAINS_DOMAINS_MASK) >> RL_LLC_CFG_DOMAINS_DOMAINS_SHIFT;
    expect_true(domains == Cfg.NumDomains, $sformatf("CFG_DOMAINS gives %0d domains", domains));
    $display("regs %s: %0d domains", Name, domains);

    // Read the build's chunk counts
    reg_read(RL_LLC_CFG_WAYS_OFFSET, value);
    block_sets = (value & RL_LLC_CFG_WAYS_BLOCK_SETS_MASK) >> RL_LLC_CFG_WAYS_BLOCK_SETS_SHIFT;
    reg_read(RL_LLC_CFG_SETS_OFFSET, value);
    llc_chunks = ((value & RL_LLC_CFG_SETS_LLC_SETS_MASK) >> RL_LLC_CFG_SETS_LLC_SETS_SHIFT) /
        block_sets;
    sf_chunks = ((value & RL_LLC_CFG_SETS_SF_SETS_MASK) >> RL_LLC_CFG_SETS_SF_SETS_SHIFT) /
        block_sets;
    expect_true(
        llc_chunks == Cfg.LlcSets / Cfg.BlockSets && sf_chunks == Cfg.SfSets / Cfg.BlockSets,
        $sformatf("CFG_SETS gives %0d LLC and %0d filter chunks", llc_chunks, sf_chunks));
    $display("regs %s: %0d LLC chunks, %0d filter chunks", Name, llc_chunks, sf_chunks);

    for (int unsigned sel = RL_LLC_TBL_SEL_LLC_OWNER; sel <= RL_LLC_TBL_SEL_SF_OWNER; sel++) begin
      string table_name;
      table_name = (sel == RL_LLC_TBL_SEL_LLC_OWNER) ? "LLC owner" : "filter owner";
      reg_write(RL_LLC_TBL_INDEX_OFFSET, index_value(sel, 5, 1), slverr, waits);
      expect_true(!slverr, $sformatf("%s index refused", table_name));

      // Domains inside the build, and any free entry, are passed on
      owner_write(sel, 1'b0, 0, 1'b0, $sformatf("%s to domain 0", table_name));
      owner_write(sel, 1'b0, domains - 1, 1'b0, $sformatf("%s to the last domain", table_name));
      owner_write(sel, 1'b1, 63, 1'b0, $sformatf("%s freed with domain bits 63", table_name));
      owner_write(sel, 1'b0, domains - 1, 1'b0, $sformatf("%s to the last domain", table_name));

      // Domains past the build are refused
      if (domains < 64) begin
        owner_write(sel, 1'b0, domains, 1'b1, $sformatf("%s to domain %0d", table_name, domains));
        owner_write(sel, 1'b0, 63, 1'b1, $sformatf("%s to domain 63", table_name));
      end

      // Take the build's last block
      chunks = (sel == RL_LLC_TBL_SEL_LLC_OWNER) ? llc_chunks : sf_chunks;
      reg_write(RL_LLC_TBL_INDEX_OFFSET, index_value(sel, chunks - 1, 3), slverr, waits);
      expect_true(!slverr, $sformatf("%s index of chunk %0d refused", table_name, chunks - 1));
      owner_write(sel, 1'b0, 0, 1'b0, $sformatf("%s last chunk to domain 0", table_name));

      // Refuse chunks past the build, free entries too, and keep the index
      past_chunks.delete();
      if (chunks < 128) begin
        past_chunks.push_back(chunks);
        past_chunks.push_back(chunks + 8);
        past_chunks.push_back(127);
      end else begin
        $display("regs %s: the %s index field names no chunk past the build's %0d", Name,
                 table_name, chunks);
      end
      foreach (past_chunks[position]) begin
        reg_write(RL_LLC_TBL_INDEX_OFFSET, index_value(sel, past_chunks[position], 1), slverr,
                  waits);
        owner_write(sel, 1'b0, 0, 1'b1, $sformatf(
                    "%s chunk %0d to domain 0", table_name, past_chunks[position]));
        owner_write(sel, 1'b1, 0, 1'b1, $sformatf(
                    "%s chunk %0d freed", table_name, past_chunks[position]));
        reg_read(RL_LLC_TBL_INDEX_OFFSET, value);
        expect_true(value == index_value(sel, past_chunks[position], 1), $sformatf(
                    "%s: TBL_INDEX reads 0x%0h after the refusals", table_name, value));
      end
    end

    // Other tables are not checked for the domain here
    reg_write(RL_LLC_TBL_INDEX_OFFSET, index_value(RL_LLC_TBL_SEL_CAM, 0, 0), slverr, waits);
    reg_write(RL_LLC_TBL_DATA_OFFSET, 32'h3F, slverr, waits);
    expect_true(!slverr && table_writes[$].sel == TblCam && table_writes[$].wdata == 16'h3F,
                "CAM write with bits 5:0 at 63 passed to the table");

    // Refuse index reads past the build and keep TBL_DATA
    slots = Cfg.NumSlots;
    past_slot = index_value(RL_LLC_TBL_SEL_CAM, 0, 0) | (slots << RL_LLC_TBL_INDEX_SLOT_SHIFT);
    if (slots < 16) begin
      refused_index(past_slot, $sformatf("CAM slot %0d", slots));
      refused_index(past_slot | RL_LLC_TBL_SEL_LLC_MAP, $sformatf("LLC map slot %0d", slots));
      refused_index(past_slot | RL_LLC_TBL_SEL_SF_MAP, $sformatf("filter map slot %0d", slots));
    end
    if (llc_chunks < 128) begin
      refused_index(index_value(RL_LLC_TBL_SEL_LLC_MAP, llc_chunks, 0), $sformatf(
                    "LLC map chunk %0d", llc_chunks));
      refused_index(index_value(RL_LLC_TBL_SEL_LLC_OWNER, llc_chunks + 1, 0), $sformatf(
                    "LLC owner chunk %0d", llc_chunks + 1));
    end
    if (sf_chunks < 128) begin
      refused_index(index_value(RL_LLC_TBL_SEL_SF_MAP, sf_chunks, 0), $sformatf(
                    "filter map chunk %0d", sf_chunks));
      refused_index(index_value(RL_LLC_TBL_SEL_SF_OWNER, sf_chunks + 1, 0), $sformatf(
                    "filter owner chunk %0d", sf_chunks + 1));
    end
    if (slots >= 16 && llc_chunks >= 128 && sf_chunks >= 128) begin
      $display("regs %s: the index fields name no slot or chunk past the build", Name);
    end

    // Keep the data of a write that the table refused
    if (slots < 16) begin
      reg_write(RL_LLC_TBL_INDEX_OFFSET, past_slot, slverr, waits);
      reg_write(RL_LLC_TBL_DATA_OFFSET, 32'h55, slverr, waits);
      expect_true(slverr, $sformatf("CAM slot %0d write taken", slots));
      reg_read(RL_LLC_TBL_DATA_OFFSET, value);
      expect_true(value == 32'h55, $sformatf(
                  "TBL_DATA reads 0x%0h after a refused CAM write of 0x55", value));
      $display("regs %s: CAM slot %0d write refused, TBL_DATA 0x%0h", Name, slots, value);
    end

    // Refuse a table select past the owners and change neither register
    reg_write(RL_LLC_TBL_INDEX_OFFSET, index_value(RL_LLC_TBL_SEL_CAM, 0, 0), slverr, waits);
    reg_write(RL_LLC_TBL_DATA_OFFSET, CamEntry, slverr, waits);
    reg_write(RL_LLC_TBL_INDEX_OFFSET, index_value(5, 1, 0), slverr, waits);
    expect_true(slverr, "index write of SEL 5 taken");
    reg_read(RL_LLC_TBL_INDEX_OFFSET, value);
    expect_true(value == index_value(RL_LLC_TBL_SEL_CAM, 0, 0), $sformatf(
                "TBL_INDEX reads 0x%0h after SEL 5", value));
    reg_read(RL_LLC_TBL_DATA_OFFSET, value);
    expect_true(value == CamEntry, $sformatf("TBL_DATA reads 0x%0h after SEL 5", value));

    // Keep only the field bits of the command registers
    field_write(RL_LLC_CMD_SRC_OFFSET, '1, CmdSrcFields, "CMD_SRC");
    field_write(RL_LLC_CMD_DST_OFFSET, '1, CmdDstFields, "CMD_DST");
    field_write(RL_LLC_CMD_CTRL_OFFSET, FlushWithReserved, FlushWithReserved & CmdCtrlFields,
                "CMD_CTRL");

    // Check the pushed command, which the engine never takes here
    repeat (4) @(negedge clk_i);
    expect_true(cmd_valid, "no command offered after the CMD_CTRL write");
    expect_true(cmd == FlushCommand, $sformatf(
                "pushed command 0x%0h, expected 0x%0h", cmd, FlushCommand));

    // Keep only the field bits of the other writable registers
    field_write(RL_LLC_IRQ_ENABLE_OFFSET, '1, IrqFields, "IRQ_ENABLE");
    field_write(RL_LLC_IRQ_ENABLE_OFFSET, '0, '0, "IRQ_ENABLE");
    reg_write(RL_LLC_IRQ_STATUS_OFFSET, '1, slverr, waits);
    expect_true(!slverr, "IRQ_STATUS write refused");
    reg_read(RL_LLC_IRQ_STATUS_OFFSET, value);
    expect_true((value & ~IrqFields) == '0, $sformatf("IRQ_STATUS reads 0x%08h", value));
    field_write(RL_LLC_TBL_INDEX_OFFSET, index_value(RL_LLC_TBL_SEL_CAM, 1, 0) | ~IndexFields,
                index_value(RL_LLC_TBL_SEL_CAM, 1, 0), "TBL_INDEX");
    field_write(RL_LLC_TBL_DATA_OFFSET, 32'hFFFF_0041, 32'hFFFF_0041 & TableDataFields, "TBL_DATA");
    field_write(RL_LLC_PROF_CTRL_OFFSET, 32'hFFFF_FFFE, '0, "PROF_CTRL");
    field_write(RL_LLC_PROF_CTRL_OFFSET, '1, RL_LLC_PROF_CTRL_ENABLE_MASK, "PROF_CTRL");
    field_write(RL_LLC_PROF_CTRL_OFFSET, '0, '0, "PROF_CTRL");
    field_write(RL_LLC_ERR_MASK_OFFSET, '1, ErrMaskFields, "ERR_MASK");
    field_write(RL_LLC_BUDGET_OFFSET(0), '1, RL_LLC_BUDGET_UNITS_MASK, "BUDGET[0]");
    field_write(RL_LLC_BUDGET_OFFSET(0), '0, '0, "BUDGET[0]");
    field_write(RL_LLC_RESERVE_OFFSET(0), 32'hFFFF_FFC5, 32'd5, "RESERVE[0]");
    field_write(RL_LLC_RESERVE_OFFSET(0), '0, '0, "RESERVE[0]");

    $display("regs %s: %0d table writes, %0d errors", Name, table_writes.size(), errors);
    done_o = 1'b1;
  end

endmodule
