// One domain's lookups alike in two copies

module rl_check_lookup_ni
  import rl_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic         [1:0]       p4_a_i,
    input pipe_lookup_t [1:0]       lookup_i,
    input pipe_action_t [1:0]       action_i,
    input logic         [1:0]       p7_a_i,
    input logic         [1:0]       p7_read_i,
    input line_t        [1:0]       p7_line_i,
    input logic         [1:0]       p7_poison_i
);

  // Keep the LLC fields that the pass may use
  function automatic pipe_lookup_t seen(pipe_lookup_t lookup);
    pipe_lookup_t result;
    result = '0;
    result.llc_hit = lookup.llc_hit;
    result.llc_marked = lookup.llc_marked;
    result.llc_victim_ok = lookup.llc_victim_ok;
    if (lookup.llc_hit) begin
      result.llc_hit_way   = lookup.llc_hit_way;
      result.llc_hit_dirty = lookup.llc_hit_dirty;
    end
    if (lookup.llc_victim_ok) begin
      result.llc_victim_way   = lookup.llc_victim_way;
      result.llc_victim_valid = lookup.llc_victim_valid;
      result.llc_victim_dirty = lookup.llc_victim_dirty;
      result.llc_victim_addr  = lookup.llc_victim_addr;
    end
    return result;
  endfunction

  logic same_slots;
  logic same_lookup;
  logic same_line;

  assign same_slots = (p4_a_i[0] == p4_a_i[1]) && (p7_a_i[0] == p7_a_i[1]);
  assign same_lookup = !p4_a_i[0] ||
      ((seen(lookup_i[0]) == seen(lookup_i[1])) && (action_i[0] == action_i[1]));
  assign same_line = !(p7_a_i[0] && p7_read_i[0]) ||
      ((p7_read_i[0] == p7_read_i[1]) && (p7_line_i[0] == p7_line_i[1]) &&
       (p7_poison_i[0] == p7_poison_i[1]));

`ifdef FORMAL
  // Proof form: one clocked expression
  assert property (@(posedge clk_i) !rst_ni || (same_slots && same_lookup && same_line));
`else
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) same_slots)
  else $error("rl_check_lookup_ni: domain A's passes out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) p4_a_i[0] |-> same_lookup)
  else $error("rl_check_lookup_ni: domain A's lookup differs between the copies");
  assert property (@(posedge clk_i) disable iff (!rst_ni) p7_a_i[0] && p7_read_i[0] |-> same_line)
  else $error("rl_check_lookup_ni: domain A's line differs between the copies");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
