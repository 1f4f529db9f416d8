// Register file

module rl_regs
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    parameter type apb_req_t = rl_pkg::apb_req_t,
    parameter type apb_rsp_t = rl_pkg::apb_rsp_t,
    parameter int unsigned NumErrSources = 9,
    localparam int unsigned HoldWidth = 16,
    localparam int unsigned IntervalWidth = 32,
    localparam int unsigned SnapWidth = 32,
    localparam int unsigned CounterIndexWidth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // APB4. Registers are written as whole words, so PSTRB and PPROT are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    // Migration engine
    output logic                        cmd_valid_o,
    input  logic                        cmd_ready_i,
    output mig_cmd_t                    cmd_o,
    input  logic                        cmd_done_i,
    input  cmd_status_e                 cmd_status_i,
    output tbl_req_t                    tbl_req_o,
    input  logic                        tbl_ready_i,
    input  tbl_rsp_t                    tbl_rsp_i,
    input  logic                        mig_busy_i,
    input  logic                        window_active_i,
    input  logic        [HoldWidth-1:0] hold_cycles_i,

    // Tracker reservations
    output logic [Cfg.NumDomains-1:0][MaxTrackerWidth-1:0] reservation_o,

    // Profiling
    output logic                               prof_enable_o,
    output logic       [    IntervalWidth-1:0] prof_interval_o,
    output logic                               snap_rd_valid_o,
    output domain_id_t                         snap_rd_domain_o,
    output logic       [CounterIndexWidth-1:0] snap_rd_counter_o,
    input  logic                               snap_rd_ready_i,
    input  logic                               snap_rd_rsp_valid_i,
    input  logic       [        SnapWidth-1:0] snap_rd_data_i,
    input  logic                               interval_end_i,

    // Error events, one port a source
    input err_event_t [NumErrSources-1:0] err_events_i
);

  localparam int unsigned DomainWidth = domain_width(Cfg);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned TagWidth = 8;
  localparam int unsigned BudgetWidth = 16;
  localparam int unsigned ErrCountWidth = 16;
  localparam int unsigned ErrIndexes = 16;
  localparam int unsigned ReserveWidth = MaxTrackerWidth;
  localparam int unsigned ReserveSumWidth = ReserveWidth + 2;
  localparam int unsigned NumCounters = NumProfCounters;
  localparam logic [IntervalWidth-1:0] MinInterval = 64;
  localparam logic [IntervalWidth-1:0] ResetInterval = 32'h0010_0000;
  localparam logic [31:0] IdValue = 32'h524C_0100;

  // Field bits of the command registers
  localparam logic [ApbDataWidth-1:0] CmdCtrlFields = 32'h033F_3F0F;
  localparam logic [ApbDataWidth-1:0] CmdSrcFields = 32'h007F_037F;
  localparam logic [ApbDataWidth-1:0] CmdDstFields = 32'h0000_037F;

  // Register offsets
  localparam logic [ApbAddrWidth-1:0] OffId = 16'h0000;
  localparam logic [ApbAddrWidth-1:0] OffCfgSets = 16'h0004;
  localparam logic [ApbAddrWidth-1:0] OffCfgWays = 16'h0008;
  localparam logic [ApbAddrWidth-1:0] OffCfgDomains = 16'h000C;
  localparam logic [ApbAddrWidth-1:0] OffCfgWindow = 16'h0010;
  localparam logic [ApbAddrWidth-1:0] OffCfgBuffers = 16'h0014;
  localparam logic [ApbAddrWidth-1:0] OffStatus = 16'h0020;
  localparam logic [ApbAddrWidth-1:0] OffHold = 16'h0024;
  localparam logic [ApbAddrWidth-1:0] OffIrqStatus = 16'h0030;
  localparam logic [ApbAddrWidth-1:0] OffIrqEnable = 16'h0034;
  localparam logic [ApbAddrWidth-1:0] OffTblIndex = 16'h0040;
  localparam logic [ApbAddrWidth-1:0] OffTblData = 16'h0044;
  localparam logic [ApbAddrWidth-1:0] OffCmdCtrl = 16'h0050;
  localparam logic [ApbAddrWidth-1:0] OffCmdSrc = 16'h0054;
  localparam logic [ApbAddrWidth-1:0] OffCmdDst = 16'h0058;
  localparam logic [ApbAddrWidth-1:0] OffCmdStatus = 16'h005C;
  localparam logic [ApbAddrWidth-1:0] OffCmdResult = 16'h0060;
  localparam logic [ApbAddrWidth-1:0] OffProfCtrl = 16'h0070;
  localparam logic [ApbAddrWidth-1:0] OffProfInterval = 16'h0074;
  localparam logic [ApbAddrWidth-1:0] OffProfStatus = 16'h0078;
  localparam logic [ApbAddrWidth-1:0] OffErrMask = 16'h0080;
  localparam logic [ApbAddrWidth-1:0] OffErrBase = 16'h0100;
  localparam logic [ApbAddrWidth-1:0] OffBudgetBase = 16'h0400;
  localparam logic [ApbAddrWidth-1:0] OffReserveBase = 16'h0600;
  localparam logic [ApbAddrWidth-1:0] OffSnapBase = 16'h1000;
  localparam int unsigned ErrStride = 16;
  localparam int unsigned SnapStride = 64;

  // Interrupt bits
  localparam int unsigned IrqCmdDone = 0;
  localparam int unsigned IrqProfile = 1;
  localparam int unsigned IrqError = 2;
  localparam int unsigned IrqBits = 3;

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegCfgSets,
    RegCfgWays,
    RegCfgDomains,
    RegCfgWindow,
    RegCfgBuffers,
    RegStatus,
    RegHold,
    RegIrqStatus,
    RegIrqEnable,
    RegTblIndex,
    RegTblData,
    RegCmdCtrl,
    RegCmdSrc,
    RegCmdDst,
    RegCmdStatus,
    RegCmdResult,
    RegProfCtrl,
    RegProfInterval,
    RegProfStatus,
    RegErrMask,
    RegErr,
    RegBudget,
    RegReserve,
    RegSnap
  } reg_e;

  // Bus state
  logic                                                   pready_q;
  logic                                                   pslverr_q;
  logic        [     ApbDataWidth-1:0]                    prdata_q;
  logic                                                   capture;
  logic                                                   access;
  logic                                                   write;
  logic        [     ApbAddrWidth-1:0]                    offset;
  logic        [     ApbDataWidth-1:0]                    wdata;

  // Decoded access
  reg_e                                                   setup_decoded;
  logic        [      DomainWidth-1:0]                    setup_domain;
  logic        [                  3:0]                    setup_kind;
  logic        [                  1:0]                    setup_word;
  logic        [CounterIndexWidth-1:0]                    setup_counter;
  reg_e                                                   decoded;
  logic        [      DomainWidth-1:0]                    reg_domain;
  logic        [                  3:0]                    reg_kind;
  logic        [                  1:0]                    reg_word;
  logic        [CounterIndexWidth-1:0]                    reg_counter;

  // Response of a one-cycle access
  logic                                                   respond;
  logic                                                   respond_error;
  logic        [     ApbDataWidth-1:0]                    respond_data;
  logic                                                   waiting;

  // Registers
  logic        [          IrqBits-1:0]                    irq_status_q;
  logic        [          IrqBits-1:0]                    irq_enable_q;
  logic        [     ApbDataWidth-1:0]                    cmd_ctrl_q;
  logic        [     ApbDataWidth-1:0]                    cmd_src_q;
  logic        [     ApbDataWidth-1:0]                    cmd_dst_q;
  logic                                                   prof_enable_q;
  logic        [    IntervalWidth-1:0]                    prof_interval_q;
  logic        [                 15:0]                    intervals_q;
  logic        [      NumErrKinds-1:0]                    err_mask_q;
  logic        [   Cfg.NumDomains-1:0][ ReserveWidth-1:0] reserve_q;
  logic        [  ReserveSumWidth-1:0]                    reserve_sum_q;
  logic        [     ReserveWidth-1:0]                    reserve_old_q;

  // Forwarded accesses
  logic                                                   forward_idle;
  logic                                                   index_refused;
  logic                                                   owner_refused;
  logic        [     ApbDataWidth-1:0]                    index_rdata;
  logic        [     ApbDataWidth-1:0]                    data_rdata;
  logic                                                   table_done;
  logic                                                   table_refused;
  logic                                                   snap_done;

  // Command queue
  logic                                                   cmd_push;
  mig_cmd_t                                               cmd_push_value;
  logic                                                   cmd_full;
  logic                                                   result_pop;
  logic                                                   result_valid;
  cmd_status_e                                            result_status;
  cmd_kind_e                                              result_kind;
  domain_id_t                                             result_domain;
  logic        [         TagWidth-1:0]                    result_tag;
  logic                                                   result_pushed;
  logic        [  QueueCountWidth-1:0]                    queued;
  logic        [  QueueCountWidth-1:0]                    results;
  logic        [         TagWidth-1:0]                    next_tag;
  logic                                                   budget_we;
  logic        [   Cfg.NumDomains-1:0][  BudgetWidth-1:0] budget;

  // Error logs
  err_event_t  [    NumErrSources+1:0]                    log_events;
  err_event_t                                             reg_error_q;
  err_event_t                                             budget_error_q;
  logic                                                   budget_reject;
  // Only the domain and the source block of a rejected command are logged
  /* verilator lint_off UNUSEDSIGNAL */
  mig_cmd_t                                               budget_reject_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      NumErrKinds-1:0]                    err_clear;
  logic        [      NumErrKinds-1:0][ErrCountWidth-1:0] err_count;
  logic        [      NumErrKinds-1:0]                    err_logged;
  err_event_t  [      NumErrKinds-1:0]                    err_first;
  logic                                                   err_irq_event;
  logic        [       ErrIndexes-1:0][ErrCountWidth-1:0] err_count_all;
  logic        [       ErrIndexes-1:0]                    err_logged_all;
  err_event_t  [       ErrIndexes-1:0]                    err_first_all;

  assign offset  = {apb_req_i.paddr[ApbAddrWidth-1:2], 2'b00};

  // Register the access in its first cycle and answer it from the registers in a later one, so
  // that no rule check or register write waits on the port's late inputs. Every access gains
  // a wait state.
  assign capture = apb_req_i.psel && apb_req_i.penable && !pready_q && !access && forward_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access <= 1'b0;
      write  <= 1'b0;
      wdata  <= '0;
    end else if (capture) begin
      access <= 1'b1;
      write  <= apb_req_i.pwrite;
      wdata  <= apb_req_i.pwdata;
    end else if (access && !waiting) begin
      access <= 1'b0;
    end
  end

  // Pad the logs to every kind index, so an unused index reads zero
  assign err_count_all = (ErrIndexes * ErrCountWidth)'(err_count);
  assign err_logged_all = ErrIndexes'(err_logged);
  assign err_first_all = (ErrIndexes * $bits(err_event_t))'(err_first);

  // Decode the offset in the setup phase
  // Only the index bits of the distance into a register array are read
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic [ApbAddrWidth-1:0] relative;
    setup_decoded = RegNone;
    setup_domain  = '0;
    setup_kind    = '0;
    setup_word    = '0;
    setup_counter = '0;
    relative      = '0;
    unique case (offset)
      OffId:           setup_decoded = RegId;
      OffCfgSets:      setup_decoded = RegCfgSets;
      OffCfgWays:      setup_decoded = RegCfgWays;
      OffCfgDomains:   setup_decoded = RegCfgDomains;
      OffCfgWindow:    setup_decoded = RegCfgWindow;
      OffCfgBuffers:   setup_decoded = RegCfgBuffers;
      OffStatus:       setup_decoded = RegStatus;
      OffHold:         setup_decoded = RegHold;
      OffIrqStatus:    setup_decoded = RegIrqStatus;
      OffIrqEnable:    setup_decoded = RegIrqEnable;
      OffTblIndex:     setup_decoded = RegTblIndex;
      OffTblData:      setup_decoded = RegTblData;
      OffCmdCtrl:      setup_decoded = RegCmdCtrl;
      OffCmdSrc:       setup_decoded = RegCmdSrc;
      OffCmdDst:       setup_decoded = RegCmdDst;
      OffCmdStatus:    setup_decoded = RegCmdStatus;
      OffCmdResult:    setup_decoded = RegCmdResult;
      OffProfCtrl:     setup_decoded = RegProfCtrl;
      OffProfInterval: setup_decoded = RegProfInterval;
      OffProfStatus:   setup_decoded = RegProfStatus;
      OffErrMask:      setup_decoded = RegErrMask;
      default: begin
        if ((offset >= OffErrBase) && (offset < OffErrBase + ApbAddrWidth'(ErrStride * NumErrKinds))) begin
          relative = offset - OffErrBase;
          setup_decoded = RegErr;
          setup_kind = relative[7:4];
          setup_word = relative[3:2];
        end else if ((offset >= OffBudgetBase) &&
                     (offset < OffBudgetBase + ApbAddrWidth'(4 * Cfg.NumDomains))) begin
          relative = offset - OffBudgetBase;
          setup_decoded = RegBudget;
          setup_domain = relative[DomainWidth+1:2];
        end else if ((offset >= OffReserveBase) &&
                     (offset < OffReserveBase + ApbAddrWidth'(4 * Cfg.NumDomains))) begin
          relative = offset - OffReserveBase;
          setup_decoded = RegReserve;
          setup_domain = relative[DomainWidth+1:2];
        end else if ((offset >= OffSnapBase) &&
                     (offset < OffSnapBase + ApbAddrWidth'(SnapStride * Cfg.NumDomains))) begin
          relative      = offset - OffSnapBase;
          setup_domain  = relative[DomainWidth+5:6];
          setup_counter = relative[5:2];
          if (int'(setup_counter) < NumCounters) begin
            setup_decoded = RegSnap;
          end
        end
      end
    endcase
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold the decode for the access phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded     <= RegNone;
      reg_domain  <= '0;
      reg_kind    <= '0;
      reg_word    <= '0;
      reg_counter <= '0;
    end else if (apb_req_i.psel && !apb_req_i.penable) begin
      decoded     <= setup_decoded;
      reg_domain  <= setup_domain;
      reg_kind    <= setup_kind;
      reg_word    <= setup_word;
      reg_counter <= setup_counter;
    end
  end

  // Take the decoded domain's reservation in the setup phase as well
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_old_q <= '0;
    end else if (apb_req_i.psel && !apb_req_i.penable) begin
      reserve_old_q <= reserve_q[setup_domain];
    end
  end

  // Check a reservation write against the tracker count. The domain's old value is taken in the
  // setup phase, which keeps the domain select off the response path. Only an APB write changes
  // a reservation, and it ends before the next setup phase.
  logic [ReserveSumWidth-1:0] reserve_new_sum;
  logic                       reserve_ok;
  assign reserve_new_sum = reserve_sum_q - ReserveSumWidth'(reserve_old_q)
                         + ReserveSumWidth'(wdata[ReserveWidth-1:0]);
  assign reserve_ok = (reserve_new_sum <= ReserveSumWidth'(Cfg.NumTrackers));

  // Answer reads and plain writes in one cycle, start table and snapshot accesses
  logic needs_init;
  assign needs_init = (decoded == RegTblIndex && write) || (decoded == RegTblData && write)
                   || (decoded == RegCmdCtrl && write) || (decoded == RegSnap && !write);
  assign waiting = needs_init && !init_done_i;

  always_comb begin
    respond       = access && !waiting;
    respond_error = 1'b0;
    respond_data  = '0;
    unique case (decoded)
      RegId: respond_data = IdValue;
      RegCfgSets: respond_data = {16'(Cfg.SfSets), 16'(Cfg.LlcSets)};
      RegCfgWays:
      respond_data = {8'(Cfg.ColumnWays), 8'(Cfg.BlockSets), 8'(Cfg.SfWays), 8'(Cfg.LlcWays)};
      RegCfgDomains:
      respond_data = {8'(Cfg.NumTrackers), 8'(Cfg.NumCores), 8'(Cfg.NumSlots), 8'(Cfg.NumDomains)};
      RegCfgWindow: respond_data = {16'(sf_window_slots(Cfg)), 16'(llc_window_slots(Cfg))};
      RegCfgBuffers:
      respond_data = {
        8'(QueueDepth), 8'(Cfg.BinvReserve), 8'(Cfg.BinvShared), 8'(Cfg.EvictEntries)
      };
      RegStatus:
      respond_data = {27'd0, result_valid, cmd_full, window_active_i, mig_busy_i, init_done_i};
      RegHold: respond_data = 32'(hold_cycles_i);
      RegIrqStatus: respond_data = 32'(irq_status_q);
      RegIrqEnable: respond_data = 32'(irq_enable_q);
      RegTblIndex: respond_data = index_rdata;
      RegTblData: respond_data = data_rdata;
      RegCmdCtrl: respond_data = cmd_ctrl_q;
      RegCmdSrc: respond_data = cmd_src_q;
      RegCmdDst: respond_data = cmd_dst_q;
      RegCmdStatus: respond_data = {8'd0, next_tag, 4'd0, 4'(results), 4'd0, 4'(queued)};
      RegCmdResult: begin
        if (result_valid) begin
          respond_data = {
            1'b1, 7'd0, result_tag, 2'd0, result_domain, 2'd0, result_kind, 1'b0, result_status
          };
        end
      end
      RegProfCtrl: respond_data = 32'(prof_enable_q);
      RegProfInterval: respond_data = prof_interval_q;
      RegProfStatus: respond_data = 32'(intervals_q);
      RegErrMask: respond_data = 32'(err_mask_q);
      RegErr: begin
        unique case (reg_word)
          2'd0: respond_data = 32'(err_count_all[reg_kind]);
          2'd1:
          respond_data = {
            err_logged_all[reg_kind],
            1'b0,
            err_first_all[reg_kind].domain,
            4'd0,
            err_first_all[reg_kind].way,
            5'd0,
            err_first_all[reg_kind].set
          };
          2'd2: respond_data = err_first_all[reg_kind].addr[31:0];
          default: respond_data = 32'(err_first_all[reg_kind].addr[LineAddrWidth-1:32]);
        endcase
      end
      RegBudget: respond_data = 32'(budget[reg_domain]);
      RegReserve: respond_data = 32'(reserve_old_q);
      default: respond_data = '0;
    endcase

    // Refuse writes that break a rule and accesses to no register
    if (write) begin
      unique case (decoded)
        RegIrqStatus, RegIrqEnable, RegCmdSrc, RegCmdDst, RegProfCtrl, RegErrMask, RegBudget:
        respond_error = 1'b0;
        RegTblIndex: respond_error = index_refused;
        RegTblData: respond_error = owner_refused;
        RegCmdCtrl: respond_error = cmd_full || (wdata[1:0] == 2'd3);
        RegProfInterval: respond_error = (wdata < MinInterval);
        RegErr: respond_error = (reg_word != 2'd0);
        RegReserve: respond_error = !reserve_ok;
        default: respond_error = 1'b1;
      endcase
    end else begin
      respond_error = (decoded == RegNone);
    end

    // Table accesses and snapshot reads answer later
    if (((decoded == RegTblIndex || decoded == RegTblData) && write && !respond_error) ||
        (decoded == RegSnap && !write)) begin
      respond = 1'b0;
    end
  end

  // Run the bus and the register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q        <= 1'b0;
      pslverr_q       <= 1'b0;
      prdata_q        <= '0;
      irq_enable_q    <= '0;
      cmd_ctrl_q      <= '0;
      cmd_src_q       <= '0;
      cmd_dst_q       <= '0;
      prof_enable_q   <= 1'b0;
      prof_interval_q <= ResetInterval;
      err_mask_q      <= '1;
      reserve_q       <= '0;
      reserve_sum_q   <= '0;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;

      if (respond) begin
        pready_q  <= 1'b1;
        pslverr_q <= respond_error;
        prdata_q  <= write ? '0 : respond_data;
      end

      if (respond && write && !respond_error) begin
        unique case (decoded)
          RegIrqEnable:    irq_enable_q <= wdata[IrqBits-1:0];
          RegCmdCtrl:      cmd_ctrl_q <= wdata & CmdCtrlFields;
          RegCmdSrc:       cmd_src_q <= wdata & CmdSrcFields;
          RegCmdDst:       cmd_dst_q <= wdata & CmdDstFields;
          RegProfCtrl:     prof_enable_q <= wdata[0];
          RegProfInterval: prof_interval_q <= wdata;
          RegErrMask:      err_mask_q <= wdata[NumErrKinds-1:0];
          RegReserve: begin
            reserve_q[reg_domain] <= wdata[ReserveWidth-1:0];
            reserve_sum_q         <= reserve_new_sum;
          end
          default:         ;
        endcase
      end

      // Answer a forwarded access when its unit does
      if (table_done) begin
        pready_q  <= 1'b1;
        pslverr_q <= table_refused;
        prdata_q  <= '0;
      end
      if (snap_done) begin
        pready_q <= 1'b1;
        prdata_q <= snap_rd_data_i;
      end
    end
  end

  assign apb_rsp_o = '{pready: pready_q, prdata: prdata_q, pslverr: pslverr_q};

  // Forward table accesses and snapshot reads
  rl_regs_forward #(
      .Cfg(Cfg)
  ) u_forward (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .access_i           (access),
      .waiting_i          (waiting),
      .write_i            (write),
      .wdata_i            (wdata),
      .index_i            (decoded == RegTblIndex),
      .data_i             (decoded == RegTblData),
      .snap_i             (decoded == RegSnap),
      .domain_i           (reg_domain),
      .counter_i          (reg_counter),
      .idle_o             (forward_idle),
      .index_refused_o    (index_refused),
      .owner_refused_o    (owner_refused),
      .index_rdata_o      (index_rdata),
      .data_rdata_o       (data_rdata),
      .table_done_o       (table_done),
      .table_refused_o    (table_refused),
      .snap_done_o        (snap_done),
      .tbl_req_o          (tbl_req_o),
      .tbl_ready_i        (tbl_ready_i),
      .tbl_rsp_i          (tbl_rsp_i),
      .snap_rd_valid_o    (snap_rd_valid_o),
      .snap_rd_domain_o   (snap_rd_domain_o),
      .snap_rd_counter_o  (snap_rd_counter_o),
      .snap_rd_ready_i    (snap_rd_ready_i),
      .snap_rd_rsp_valid_i(snap_rd_rsp_valid_i)
  );

  // Push a command built from the three command registers
  assign cmd_push = respond && write && !respond_error && (decoded == RegCmdCtrl);
  assign cmd_push_value = '{
          kind: cmd_kind_e'(wdata[1:0]),
          sf: wdata[2],
          free_src: wdata[3],
          domain: domain_id_t'(wdata[13:8]),
          src_new_owner: domain_id_t'(wdata[21:16]),
          group: group_t'(wdata[25:24]),
          src_chunk: chunk_idx_t'(cmd_src_q[6:0]),
          src_column: column_idx_t'(cmd_src_q[9:8]),
          lchunk: chunk_idx_t'(cmd_src_q[22:16]),
          dst_chunk: chunk_idx_t'(cmd_dst_q[6:0]),
          dst_column: column_idx_t'(cmd_dst_q[9:8])
      };
  assign result_pop = respond && !write && (decoded == RegCmdResult);
  assign budget_we = respond && write && (decoded == RegBudget);

  rl_regs_cmdq #(
      .Cfg       (Cfg),
      .QueueDepth(QueueDepth)
  ) u_cmdq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      .push_i         (cmd_push),
      .push_cmd_i     (cmd_push_value),
      .full_o         (cmd_full),
      .cmd_valid_o    (cmd_valid_o),
      .cmd_ready_i    (cmd_ready_i),
      .cmd_o          (cmd_o),
      .cmd_done_i     (cmd_done_i),
      .cmd_status_i   (cmd_status_i),
      .result_pop_i   (result_pop),
      .result_valid_o (result_valid),
      .result_status_o(result_status),
      .result_kind_o  (result_kind),
      .result_domain_o(result_domain),
      .result_tag_o   (result_tag),
      .result_pushed_o(result_pushed),
      .reject_o       (budget_reject),
      .reject_cmd_o   (budget_reject_cmd),
      .queued_o       (queued),
      .results_o      (results),
      .next_tag_o     (next_tag),
      .budget_we_i    (budget_we),
      .budget_domain_i(domain_id_t'(reg_domain)),
      .budget_wdata_i (wdata[BudgetWidth-1:0]),
      .budget_o       (budget)
  );

  // Log refused accesses as register errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_error_q <= '0;
    end else begin
      reg_error_q <= '0;
      reg_error_q.valid <= (respond && respond_error) || table_refused;
      reg_error_q.kind <= ErrRegister;
      reg_error_q.addr <= line_addr_t'(apb_req_i.paddr);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_error_q <= '0;
    end else begin
      budget_error_q        <= '0;
      budget_error_q.valid  <= budget_reject;
      budget_error_q.kind   <= ErrRegister;
      budget_error_q.domain <= budget_reject_cmd.domain;
      budget_error_q.set    <= set_idx_t'(budget_reject_cmd.src_chunk) << offset_width(Cfg);
      budget_error_q.way    <= way_idx_t'(budget_reject_cmd.src_column) *
          way_idx_t'(Cfg.ColumnWays);
      budget_error_q.addr   <= line_addr_t'(OffCmdCtrl);
    end
  end

  assign log_events = {budget_error_q, reg_error_q, err_events_i};

  always_comb begin
    err_clear = '0;
    if (respond && write && (decoded == RegErr) && (reg_word == 2'd0) &&
        (int'(reg_kind) < NumErrKinds)) begin
      err_clear[reg_kind] = 1'b1;
    end
  end

  rl_regs_errlog #(
      .NumSources(NumErrSources + 2)
  ) u_errlog (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .events_i   (log_events),
      .clear_i    (err_clear),
      .irq_mask_i (err_mask_q),
      .count_o    (err_count),
      .logged_o   (err_logged),
      .first_o    (err_first),
      .irq_event_o(err_irq_event)
  );

  // Raise interrupt status and count intervals. An event in the same cycle as a clear keeps
  // its bit set, so no event is lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      intervals_q  <= '0;
    end else begin
      logic [IrqBits-1:0] raised;
      logic [IrqBits-1:0] cleared;
      raised = '0;
      raised[IrqCmdDone] = result_pushed;
      raised[IrqProfile] = interval_end_i;
      raised[IrqError] = err_irq_event;
      cleared = (respond && write && (decoded == RegIrqStatus)) ? wdata[IrqBits-1:0] : '0;
      irq_status_q <= (irq_status_q & ~cleared) | raised;
      if (interval_end_i) begin
        intervals_q <= intervals_q + 1'b1;
      end
    end
  end

  assign irq_o           = |(irq_status_q & irq_enable_q);
  assign prof_enable_o   = prof_enable_q;
  assign prof_interval_o = prof_interval_q;

  for (genvar domain = 0; domain < Cfg.NumDomains; domain++) begin : g_reservation
    assign reservation_o[domain] = reserve_q[domain];
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Reservations never exceed the trackers
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(reserve_sum_q) <= Cfg.NumTrackers)
  else $error("rl_regs: reservations sum to %0d", reserve_sum_q);

  // Answer a reservation access with the value the setup phase took
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   access && decoded == RegReserve |-> reserve_old_q == reserve_q[reg_domain])
  else $error("rl_regs: reservation of domain %0d changed since the setup phase", reg_domain);

  // Reserved bits of the command registers stay clear
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((cmd_ctrl_q & ~CmdCtrlFields) == '0) && ((cmd_src_q & ~CmdSrcFields) == '0) &&
                   ((cmd_dst_q & ~CmdDstFields) == '0))
  else $error("rl_regs: command registers hold reserved bits");

  // PREADY is a single-cycle pulse inside an access phase
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pready_q |-> apb_req_i.psel && apb_req_i.penable)
  else $error("rl_regs: PREADY outside an access phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_q |=> !pready_q)
  else $error("rl_regs: PREADY held for two cycles");

  // APB master holds its request until PREADY
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && apb_req_i.penable && !pready_q |=>
                   apb_req_i.psel && apb_req_i.penable && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ))
  else $error("rl_regs: APB request changed before PREADY");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
