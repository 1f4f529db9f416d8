// One domain's lookups alike in two copies

module rl_check_lookup_ni
  import rl_pkg::*;
#(
    parameter bit CompareData = 1'b1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     p5_a_i,
    input logic         [1:0]       result_valid_i,
    input pipe_result_t [1:0]       result_i,
    input logic         [1:0]       binv_push_valid_i,
    input binv_push_t   [1:0]       binv_push_i,
    input err_event_t   [1:0]       err_tag_i,
    input err_event_t   [1:0]       err_sf_i,
    input logic                     p7_a_i,
    input logic         [1:0]       vwb_valid_i,
    input mem_wr_req_t  [1:0]       vwb_i,
    input logic                     p8_a_i,
    input logic         [1:0]       dout_valid_i,
    input dout_line_t   [1:0]       dout_i
);

  // Keep the lookup fields that the pass may use, and drop the shared buffers' answers
  function automatic pipe_lookup_t seen(pipe_lookup_t lookup);
    pipe_lookup_t result;
    result = lookup;
    result.binv_avail = 1'b0;
    if (!lookup.llc_hit) begin
      result.llc_hit_way   = '0;
      result.llc_hit_dirty = 1'b0;
    end
    if (!lookup.llc_victim_ok) begin
      result.llc_victim_way   = '0;
      result.llc_victim_valid = 1'b0;
      result.llc_victim_dirty = 1'b0;
      result.llc_victim_addr  = '0;
    end
    if (!lookup.sf_hit) begin
      result.sf_hit_way     = '0;
      result.sf_hit_excl    = 1'b0;
      result.sf_hit_sharers = '0;
    end
    if (!lookup.sf_victim_ok) begin
      result.sf_victim_way     = '0;
      result.sf_victim_valid   = 1'b0;
      result.sf_victim_excl    = 1'b0;
      result.sf_victim_addr    = '0;
      result.sf_victim_sharers = '0;
    end
    return result;
  endfunction

  // Drop the line data when the data array is cut from the proof
  function automatic dout_line_t dout_seen(dout_line_t line);
    dout_line_t result;
    result = line;
    if (!CompareData) begin
      result.poison = 1'b0;
      result.data   = '0;
    end
    return result;
  endfunction

  function automatic mem_wr_req_t vwb_seen(mem_wr_req_t request);
    mem_wr_req_t result;
    result = request;
    if (!CompareData) begin
      result.poison = 1'b0;
      result.data   = '0;
    end
    return result;
  endfunction

  // An error event's fields count only when it is valid
  function automatic err_event_t err_seen(err_event_t event_in);
    return event_in.valid ? event_in : '0;
  endfunction

  logic same_result;
  logic same_victim;
  logic same_line;

  assign same_result = !p5_a_i || ((result_valid_i[0] == result_valid_i[1])
      && (result_i[0].op == result_i[1].op)
      && (seen(result_i[0].lookup) == seen(result_i[1].lookup))
      && (result_i[0].action == result_i[1].action)
      && (binv_push_valid_i[0] == binv_push_valid_i[1])
      && (!binv_push_valid_i[0] || (binv_push_i[0] == binv_push_i[1]))
      && (err_seen(err_tag_i[0]) == err_seen(err_tag_i[1]))
      && (err_seen(err_sf_i[0]) == err_seen(err_sf_i[1])));
  assign same_victim = !p7_a_i || ((vwb_valid_i[0] == vwb_valid_i[1])
      && (!vwb_valid_i[0] || (vwb_seen(vwb_i[0]) == vwb_seen(vwb_i[1]))));
  assign same_line = !p8_a_i || ((dout_valid_i[0] == dout_valid_i[1])
      && (!dout_valid_i[0] || (dout_seen(dout_i[0]) == dout_seen(dout_i[1]))));

`ifdef FORMAL
  // Proof form: one clocked expression
  assert property (@(posedge clk_i) !rst_ni || (same_result && same_victim && same_line));
`else
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) p5_a_i |-> same_result)
  else $error("rl_check_lookup_ni: domain A's result differs between the copies at P5");
  assert property (@(posedge clk_i) disable iff (!rst_ni) p7_a_i |-> same_victim)
  else $error("rl_check_lookup_ni: domain A's victim write-back differs between the copies");
  assert property (@(posedge clk_i) disable iff (!rst_ni) p8_a_i |-> same_line)
  else $error("rl_check_lookup_ni: domain A's line differs between the copies");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
