// Round-robin arbiter

module rl_home_arbiter
  import rl_onehot_pkg::*;
#(
    parameter int unsigned Count = 4,
    localparam int unsigned IndexWidth = (Count > 1) ? $clog2(Count) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Count-1:0] request_i,
    input  logic                  advance_i,
    output logic [     Count-1:0] grant_o,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o
);

  logic [Count-1:0] priority_mask;
  logic [Count-1:0] masked;
  logic [Count-1:0] masked_first;
  logic [Count-1:0] request_first;
  logic [Count-1:0] above_grant;

  // Prefer requests above the last winner, then wrap. Both lowest requests are found in
  // parallel and the choice between them comes last.
  assign masked = request_i & priority_mask;
  assign masked_first = rl_onehot#(Count)::lowest(masked);
  assign request_first = rl_onehot#(Count)::lowest(request_i);
  assign grant_o = (masked != '0) ? masked_first : request_first;
  assign valid_o = (request_i != '0);

  // Encode the grant
  assign index_o = rl_onehot#(Count)::index(grant_o);

  // Move the mask past the winner
  assign above_grant = rl_onehot#(Count)::above(grant_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask <= '1;
    end else if (advance_i && valid_o) begin
      priority_mask <= above_grant;
    end
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Pick the same winner as the carry form of the lowest set bit
  logic [Count-1:0] candidates;

  assign candidates = (masked != '0) ? masked : request_i;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant_o == (candidates & (~candidates + 1'b1)))
  else $error("rl_home_arbiter: prefix grant differs from the lowest candidate");

  // Grant one requester at most, and only one that asks
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o))
  else $error("rl_home_arbiter: more than one grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0)
  else $error("rl_home_arbiter: grant without a request");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
