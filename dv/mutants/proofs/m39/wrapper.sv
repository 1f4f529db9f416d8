// Issue arbiter with one fresh flag per tracker

module PREFIX_rl_home_issue_fresh
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned Trackers = Cfg.NumTrackers
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic     [Trackers-1:0]            issue_req_i,
    input  logic     [Trackers-1:0]            issue_fresh_i,
    input  pipe_op_t [Trackers-1:0]            issue_op_i,
    output logic     [Trackers-1:0]            issue_gnt_o,
    input  logic                               binv_op_valid_i,
    input  pipe_op_t                           binv_op_i,
    output logic                               binv_op_ready_o,
    output logic                               op_valid_o,
    input  logic                               op_ready_i,
    input  logic                               room_i,
    output pipe_op_t                           op_o,
    input  logic                               can_book_i,
    output logic                               book_o
);

  // Drive every copy of a tracker's fresh flag from one input, as the tracker's equal registers do
  logic [Trackers-1:0][IssueFreshCopies-1:0] fresh_copies;

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      fresh_copies[t] = {IssueFreshCopies{issue_fresh_i[t]}};
    end
  end

  PREFIX_rl_home_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_req_i    (issue_req_i),
      .issue_fresh_i  (fresh_copies),
      .issue_op_i     (issue_op_i),
      .issue_gnt_o    (issue_gnt_o),
      .binv_op_valid_i(binv_op_valid_i),
      .binv_op_i      (binv_op_i),
      .binv_op_ready_o(binv_op_ready_o),
      .op_valid_o     (op_valid_o),
      .op_ready_i     (op_ready_i),
      .room_i         (room_i),
      .op_o           (op_o),
      .can_book_i     (can_book_i),
      .book_o         (book_o)
  );

endmodule
