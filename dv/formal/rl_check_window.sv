// Constant migration window

module rl_check_window
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] frame_count_i,
    input mig_op_t    op_i
);

  localparam int unsigned CountWidth = 16;

  logic                  slot;
  logic                  win_close;
  logic                  win_commit;
  logic                  open_q;
  logic                  sf_q;
  logic [CountWidth-1:0] slots_q;
  logic [CountWidth-1:0] last_slot;

  // Window close and commit name both blocks, unlike owner writes and flush frees
  assign slot = (frame_count_i == 3'(MigrationSlot));
  assign win_close = slot && op_i.valid && (op_i.kind == MigClose) && op_i.block_b_valid;
  assign win_commit = slot && op_i.valid && (op_i.kind == MigCommit) && op_i.block_b_valid;
  assign last_slot = sf_q ? CountWidth'(sf_window_slots(Cfg) - 1)
                          : CountWidth'(llc_window_slots(Cfg) - 1);

  // Count slots since the close
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      sf_q    <= 1'b0;
      slots_q <= '0;
    end else if (win_close) begin
      open_q  <= 1'b1;
      sf_q    <= op_i.sf;
      slots_q <= CountWidth'(1);
    end else if (slot && open_q) begin
      open_q  <= !win_commit;
      slots_q <= slots_q + 1'b1;
    end
  end

`ifdef FORMAL
  // Proof form: one clocked expression each
  assert property (@(posedge clk_i) !rst_ni || !win_commit || (open_q && (slots_q == last_slot)));
  assert property (@(posedge clk_i) !rst_ni || !(open_q && slot && (slots_q == last_slot)) ||
                   win_commit);
  assert property (@(posedge clk_i) !rst_ni || !win_close || !open_q);
`else
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   win_commit |-> open_q && (slots_q == last_slot))
  else $error("rl_check_window: commit after %0d slots", slots_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   open_q && slot && (slots_q == last_slot) |-> win_commit)
  else $error("rl_check_window: no commit in the last window slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_close |-> !open_q)
  else $error("rl_check_window: close inside an open window");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
