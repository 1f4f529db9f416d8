// Outbound credited link

module rl_link_tx #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    parameter int unsigned MaxCredits = 31,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned CreditWidth = $clog2(MaxCredits + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Internal side
    input  logic valid_i,
    output logic ready_o,
    input  T     flit_i,

    // Link side
    output logic link_valid_o,
    output T     link_flit_o,
    input  logic link_credit_i
);

  logic                   full;
  logic                   empty;
  logic                   send;
  logic                   credit_available;
  T                       head;
  logic                   link_valid;
  T                       link_flit;

  // Unused count and credit outputs of the primitives
  // verilator lint_off UNUSEDSIGNAL
  logic [ CountWidth-1:0] count;
  logic [CreditWidth-1:0] credits;
  // verilator lint_on UNUSEDSIGNAL

  assign ready_o = !full;
  assign send = !empty && credit_available;

  // Queue flits ahead of the credit check
  rl_fifo #(
      .Depth(Depth),
      .T    (T)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (valid_i && !full),
      .data_i (flit_i),
      .pop_i  (send),
      .data_o (head),
      .full_o (full),
      .empty_o(empty),
      .count_o(count)
  );

  // Count credits from the receiver
  rl_credit_tx #(
      .MaxCredits(MaxCredits)
  ) u_credits (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .credit_i   (link_credit_i),
      .send_i     (send),
      .available_o(credit_available),
      .count_o    (credits)
  );

  // Drive the link from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid <= 1'b0;
      link_flit  <= '0;
    end else begin
      link_valid <= send;
      if (send) begin
        link_flit <= head;
      end
    end
  end

  assign link_valid_o = link_valid;
  assign link_flit_o  = link_flit;

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Keep offering until taken, an arbiter in front may change the flit
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_o |=> valid_i)
  else $error("rl_link_tx: offer withdrawn");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
