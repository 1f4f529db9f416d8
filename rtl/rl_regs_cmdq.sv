// Migration command queue and budgets

module rl_regs_cmdq
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    parameter int unsigned QueueDepth = 8,
    localparam int unsigned CountWidth = $clog2(QueueDepth + 1),
    localparam int unsigned TagWidth = 8,
    localparam int unsigned BudgetWidth = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Push from the register port
    input  logic     push_i,
    input  mig_cmd_t push_cmd_i,
    output logic     full_o,

    // Engine handshake
    output logic        cmd_valid_o,
    input  logic        cmd_ready_i,
    output mig_cmd_t    cmd_o,
    input  logic        cmd_done_i,
    input  cmd_status_e cmd_status_i,

    // Results
    input  logic                         result_pop_i,
    output logic                         result_valid_o,
    output cmd_status_e                  result_status_o,
    output cmd_kind_e                    result_kind_o,
    output domain_id_t                   result_domain_o,
    output logic        [  TagWidth-1:0] result_tag_o,
    output logic                         result_pushed_o,
    output logic                         reject_o,
    output mig_cmd_t                     reject_cmd_o,
    output logic        [CountWidth-1:0] queued_o,
    output logic        [CountWidth-1:0] results_o,
    output logic        [  TagWidth-1:0] next_tag_o,

    // Budgets
    input  logic                                             budget_we_i,
    input  domain_id_t                                       budget_domain_i,
    input  logic       [   BudgetWidth-1:0]                  budget_wdata_i,
    output logic       [Cfg.NumDomains-1:0][BudgetWidth-1:0] budget_o
);

  localparam int unsigned DomainWidth = domain_width(Cfg);

  typedef struct packed {
    mig_cmd_t            cmd;
    logic [TagWidth-1:0] tag;
  } queued_cmd_t;

  typedef struct packed {
    cmd_status_e         status;
    cmd_kind_e           kind;
    domain_id_t          domain;
    logic [TagWidth-1:0] tag;
  } result_t;

  queued_cmd_t                                       head;
  logic                                              queue_empty;
  logic                                              queue_pop;
  logic        [      TagWidth-1:0]                  tag_q;
  logic                                              in_flight_q;
  queued_cmd_t                                       flight_q;
  logic                                              result_full;
  logic                                              result_empty;
  logic                                              result_push;
  result_t                                           result_in;
  result_t                                           result_out;
  logic        [Cfg.NumDomains-1:0][BudgetWidth-1:0] budget_q;
  logic                                              head_costs;
  logic                                              head_in_range;
  logic                                              head_overdrawn;
  logic                                              charge;
  logic                                              check_valid_q;
  logic                                              overdrawn_q;
  logic                                              head_ready;
  logic                                              dispatch;
  logic                                              reject;

  // Command queue
  rl_fifo #(
      .Depth(QueueDepth),
      .T    (queued_cmd_t)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i ('{cmd: push_cmd_i, tag: tag_q}),
      .pop_i  (queue_pop),
      .data_o (head),
      .full_o (full_o),
      .empty_o(queue_empty),
      .count_o(queued_o)
  );

  // Tag each pushed command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (push_i) begin
      tag_q <= tag_q + 1'b1;
    end
  end

  assign next_tag_o = tag_q;

  // Check the head against its budget in one cycle and act on the check in the next, so that
  // the budget read is off the path to the queue pop. The check holds while the head and the
  // budgets stay as they were. A command already offered to the engine keeps its offer.
  assign head_costs = (head.cmd.kind == CmdMigrate) || (head.cmd.kind == CmdMigrateRelease);
  assign head_in_range = int'(head.cmd.domain) < Cfg.NumDomains;
  assign head_overdrawn = head_costs && head_in_range
                       && (budget_q[head.cmd.domain[DomainWidth-1:0]] == '0);
  assign charge = cmd_done_i && in_flight_q && (cmd_status_i == CmdOk) &&
      (flight_q.cmd.kind != CmdFlushDomain) && (int'(flight_q.cmd.domain) < Cfg.NumDomains);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      overdrawn_q   <= 1'b0;
    end else begin
      check_valid_q <= !queue_empty && !queue_pop && (cmd_valid_o || (!budget_we_i && !charge));
      overdrawn_q   <= cmd_valid_o ? 1'b0 : head_overdrawn;
    end
  end

  // Reject an overdrawn MIGRATE here, send the rest to the engine
  assign head_ready = !queue_empty && check_valid_q && !in_flight_q && !result_full && init_done_i;
  assign cmd_valid_o = head_ready && !overdrawn_q;
  assign cmd_o = head.cmd;
  assign dispatch = cmd_valid_o && cmd_ready_i;
  assign reject = head_ready && overdrawn_q;
  assign queue_pop = dispatch || reject;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 1'b0;
      flight_q    <= '0;
    end else if (dispatch) begin
      in_flight_q <= 1'b1;
      flight_q    <= head;
    end else if (cmd_done_i) begin
      in_flight_q <= 1'b0;
    end
  end

  // Result FIFO
  always_comb begin
    result_push = reject || (cmd_done_i && in_flight_q);
    if (reject) begin
      result_in = '{
          status: CmdErrBudget,
          kind: head.cmd.kind,
          domain: head.cmd.domain,
          tag: head.tag
      };
    end else begin
      result_in = '{
          status: cmd_status_i,
          kind: flight_q.cmd.kind,
          domain: flight_q.cmd.domain,
          tag: flight_q.tag
      };
    end
  end

  rl_fifo #(
      .Depth(QueueDepth),
      .T    (result_t)
  ) u_results (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (result_push),
      .data_i (result_in),
      .pop_i  (result_pop_i && !result_empty),
      .data_o (result_out),
      .full_o (result_full),
      .empty_o(result_empty),
      .count_o(results_o)
  );

  assign result_valid_o  = !result_empty;
  assign result_status_o = result_out.status;
  assign result_kind_o   = result_out.kind;
  assign result_domain_o = result_out.domain;
  assign result_tag_o    = result_out.tag;
  assign result_pushed_o = result_push;
  assign reject_o        = reject;
  assign reject_cmd_o    = head.cmd;

  // Charge a unit for each committed MIGRATE. A register write in the same cycle wins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= '0;
    end else begin
      if (charge && (budget_q[flight_q.cmd.domain[DomainWidth-1:0]] != '0)) begin
        budget_q[flight_q.cmd.domain[DomainWidth-1:0]] <=
            budget_q[flight_q.cmd.domain[DomainWidth-1:0]] - 1'b1;
      end
      if (budget_we_i && (int'(budget_domain_i) < Cfg.NumDomains)) begin
        budget_q[budget_domain_i[DomainWidth-1:0]] <= budget_wdata_i;
      end
    end
  end

  assign budget_o = budget_q;

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Engine handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(
      cmd_o
  ))
  else $error("rl_regs_cmdq: command withdrawn before taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_done_i |-> in_flight_q)
  else $error("rl_regs_cmdq: completion without a command in flight");

  // The check in use matches the head and the budgets
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check_valid_q |-> !queue_empty &&
                   (overdrawn_q == head_overdrawn || $past(cmd_valid_o)))
  else $error("rl_regs_cmdq: budget check out of date");

  // A charged budget was above zero
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dispatch && head_costs && head_in_range |->
                   budget_q[head.cmd.domain[DomainWidth-1:0]] != '0)
  else $error("rl_regs_cmdq: MIGRATE sent with an empty budget");

  // Room for every result
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_push |-> !result_full)
  else $error("rl_regs_cmdq: result FIFO overflow");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
