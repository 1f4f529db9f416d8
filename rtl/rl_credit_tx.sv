// Credit counter, sending side

module rl_credit_tx #(
    parameter  int unsigned MaxCredits = 4,
    localparam int unsigned CountWidth = $clog2(MaxCredits + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  credit_i,
    input  logic                  send_i,
    output logic                  available_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [CountWidth-1:0] MaxCount = CountWidth'(MaxCredits);

  logic [CountWidth-1:0] count;

  // Add returned credits, take one per send
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count <= '0;
    end else if (credit_i && !send_i) begin
      count <= count + 1'b1;
    end else if (send_i && !credit_i) begin
      count <= count - 1'b1;
    end
  end

  assign available_o = (count != '0);
  assign count_o     = count;

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Send only with a credit in hand
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_i |-> count != '0)
  else $error("rl_credit_tx: send without a credit");

  // Never hold more than the receiver gave
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_i |-> count != MaxCount || send_i)
  else $error("rl_credit_tx: credit returned past %0d", MaxCredits);
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count) <= MaxCredits)
  else $error("rl_credit_tx: count %0d over %0d", count, MaxCredits);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
