// Home output channel

module rl_home_channel #(
    parameter int unsigned Count = 4,
    parameter type T = logic,
    localparam int unsigned IndexWidth = (Count > 1) ? $clog2(Count) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Count-1:0] request_i,
    input  T     [Count-1:0] offer_i,
    output logic [Count-1:0] grant_o,
    output logic             valid_o,
    input  logic             ready_i,
    output T                 data_o
);

  logic [Count-1:0] winner;
  logic             any;
  logic             load;
  T                 selected;
  // The channel uses the one-hot grant alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IndexWidth-1:0] index;
  /* verilator lint_on UNUSEDSIGNAL */

  rl_home_arbiter #(
      .Count(Count)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request_i),
      .advance_i(load),
      .grant_o  (winner),
      .valid_o  (any),
      .index_o  (index)
  );

  // Load the register when it is empty or being emptied
  assign load = any && (!valid_o || ready_i);
  assign grant_o = load ? winner : '0;

  // Select the winner's offer
  rl_onehot_mux #(
      .Count(Count),
      .T    (T)
  ) u_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(winner),
      .data_i  (offer_i),
      .data_o  (selected)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      data_o  <= '0;
    end else if (load) begin
      valid_o <= 1'b1;
      data_o  <= selected;
    end else if (ready_i) begin
      valid_o <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Hold every offer until it is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && !ready_i |=> valid_o && $stable(
      data_o
  ))
  else $error("rl_home_channel: %m dropped its offer before it was taken");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
