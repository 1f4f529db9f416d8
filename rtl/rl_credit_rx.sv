// Credit counter, receiving side

module rl_credit_rx #(
    parameter int unsigned Credits = 4,
    localparam int unsigned CountWidth = $clog2(Credits + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic ready_i,
    input  logic free_i,
    output logic credit_o
);

  localparam logic [CountWidth-1:0] AllCredits = CountWidth'(Credits);

  logic [CountWidth-1:0] owed;
  logic                  give;
  logic                  credit;

  // Hand out one owed credit per cycle once ready
  assign give = ready_i && (owed != '0);

  // Start owing every credit, add one per freed entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed   <= AllCredits;
      credit <= 1'b0;
    end else begin
      credit <= give;
      if (free_i && !give) begin
        owed <= owed + 1'b1;
      end else if (give && !free_i) begin
        owed <= owed - 1'b1;
      end
    end
  end

  assign credit_o = credit;

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Stay silent in reset and until ready
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !credit_o)
  else $error("rl_credit_rx: credit in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_o |-> $past(ready_i))
  else $error("rl_credit_rx: credit before ready");

  // Free only entries whose credit went out
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i |-> owed != AllCredits || give)
  else $error("rl_credit_rx: entry freed with every credit at home");
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(owed) <= Credits)
  else $error("rl_credit_rx: %0d credits owed, over %0d", owed, Credits);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
