// Error counters and first-event logs

module rl_regs_errlog
  import rl_pkg::*;
#(
    parameter  int unsigned NumSources = 8,
    localparam int unsigned CountWidth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input err_event_t [NumSources-1:0] events_i,

    // Register access
    input  logic       [NumErrKinds-1:0]                 clear_i,
    input  logic       [NumErrKinds-1:0]                 irq_mask_i,
    output logic       [NumErrKinds-1:0][CountWidth-1:0] count_o,
    output logic       [NumErrKinds-1:0]                 logged_o,
    output err_event_t [NumErrKinds-1:0]                 first_o,
    output logic                                         irq_event_o
);

  localparam int unsigned SumWidth = $clog2(NumSources + 1);

  err_event_t [NumErrKinds-1:0]                 first_q;
  logic       [NumErrKinds-1:0]                 logged_q;
  logic       [NumErrKinds-1:0][CountWidth-1:0] count_q;
  err_event_t [ NumSources-1:0]                 events_q;
  logic       [NumErrKinds-1:0]                 seen;

  // Register the events before counting them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  // Count each kind and keep its first event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      logged_q <= '0;
      first_q  <= '0;
    end else begin
      for (int unsigned kind = 0; kind < NumErrKinds; kind++) begin
        logic [SumWidth-1:0] hits;
        logic [CountWidth:0] total;
        logic                taken;
        hits  = '0;
        taken = logged_q[kind];
        for (int unsigned source = 0; source < NumSources; source++) begin
          if (events_q[source].valid && (int'(events_q[source].kind) == kind)) begin
            hits++;
            if (!taken) begin
              first_q[kind] <= events_q[source];
              taken = 1'b1;
            end
          end
        end
        total = {1'b0, count_q[kind]} + (CountWidth + 1)'(hits);
        if (clear_i[kind]) begin
          count_q[kind]  <= '0;
          logged_q[kind] <= 1'b0;
          first_q[kind]  <= '0;
        end else begin
          count_q[kind]  <= total[CountWidth] ? '1 : total[CountWidth-1:0];
          logged_q[kind] <= taken;
        end
      end
    end
  end

  // Flag kinds seen this cycle for the interrupt
  always_comb begin
    seen = '0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (events_q[source].valid && (int'(events_q[source].kind) < NumErrKinds)) begin
        seen[events_q[source].kind] = 1'b1;
      end
    end
  end

  assign irq_event_o = |(seen & irq_mask_i);
  assign count_o     = count_q;
  assign logged_o    = logged_q;
  assign first_o     = first_q;

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // A logged kind keeps its first event
  for (genvar kind = 0; kind < NumErrKinds; kind++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     logged_q[kind] && !clear_i[kind] |=> logged_q[kind] && $stable(
        first_q[kind]
    ))
    else $error("rl_regs_errlog: first event of kind %0d overwritten", kind);

    assert property (@(posedge clk_i) disable iff (!rst_ni) logged_q[kind] |-> count_q[kind] != '0)
    else $error("rl_regs_errlog: kind %0d logged with a zero count", kind);
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
