// Replacement rows stay per column

module rl_check_repl #(
    parameter int unsigned Sets = 8,
    parameter int unsigned Columns = 2,
    parameter int unsigned PlruBits = 1,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned ColumnSelWidth = (Columns > 1) ? $clog2(Columns) : 1,
    localparam int unsigned RowWidth = Columns * PlruBits
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      init_active_i,
    input logic [      SetWidth-1:0] init_set_i,
    input logic                      write_valid_i,
    input logic [      SetWidth-1:0] write_set_i,
    input logic [ColumnSelWidth-1:0] touch_column_i,
    input logic [      RowWidth-1:0] write_row_i,
    input logic                      pick_valid_i,
    input logic [      SetWidth-1:0] pick_set_i,
    input logic [      RowWidth-1:0] pick_row_i
);

  logic [RowWidth-1:0] shadow_q[Sets];
  logic [RowWidth-1:0] latest;
  logic                write_ok;
  logic                pick_ok;

  // Mirror every row write
  always_ff @(posedge clk_i) begin
    if (init_active_i) begin
      shadow_q[init_set_i] <= '0;
    end else if (write_valid_i) begin
      shadow_q[write_set_i] <= write_row_i;
    end
  end

  // A write changes only the touched column, and a pick sees every earlier write
  always_comb begin
    write_ok = 1'b1;
    for (int unsigned column = 0; column < Columns; column++) begin
      if (write_valid_i && (column != int'(touch_column_i)) &&
          (write_row_i[column*PlruBits+:PlruBits] !=
           shadow_q[write_set_i][column*PlruBits+:PlruBits])) begin
        write_ok = 1'b0;
      end
    end
    latest  = (write_valid_i && (write_set_i == pick_set_i)) ? write_row_i : shadow_q[pick_set_i];
    pick_ok = !pick_valid_i || init_active_i || (pick_row_i == latest);
  end

`ifdef FORMAL
  // Proof form: one clocked expression
  assert property (@(posedge clk_i) !rst_ni || (write_ok && pick_ok));
`else
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_ok)
  else $error("rl_check_repl: row write changed a column it did not touch");
  // Skip a pick whose set is unknown. A refused request's set comes from an unwritten map entry,
  // which a four-state simulator shows as X, and its pick is discarded.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $isunknown(pick_set_i) || pick_ok)
  else $error("rl_check_repl: victim pick on a stale row");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
