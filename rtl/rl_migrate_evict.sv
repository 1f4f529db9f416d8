// Eviction buffer

module rl_migrate_evict
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned Entries = Cfg.EvictEntries,
    localparam int unsigned PointerWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned CountWidth = $clog2(Entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Displaced dirty line
    input logic       push_i,
    input line_addr_t push_addr_i,
    input domain_id_t push_domain_i,
    input mig_line_t  push_line_i,

    // Drain to the memory interface
    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output mem_wr_req_t wr_o,

    // Address query
    input  line_addr_t query_addr_i,
    output logic       query_hit_o,

    output logic empty_o
);

  localparam int unsigned RamWidth = $bits(mig_line_t);
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(Entries - 1);

  logic       [     Entries-1:0] held_q;
  line_addr_t [     Entries-1:0] addr_q;
  domain_id_t [     Entries-1:0] domain_q;
  logic       [PointerWidth-1:0] write_pointer_q;
  logic       [PointerWidth-1:0] read_pointer_q;
  logic       [  CountWidth-1:0] count_q;

  // Drain stages: RAM read issued, then the output register
  logic                          read_issue;
  logic                          read_pending_q;
  logic                          out_valid_q;
  logic       [PointerWidth-1:0] out_pointer_q;
  logic       [  CountWidth-1:0] unread_q;
  mig_line_t                     ram_line;
  mig_line_t                     out_line_q;
  logic                          drain;

  assign drain      = out_valid_q && wr_ready_i;
  assign read_issue = (unread_q != '0) && !read_pending_q && (!out_valid_q || drain);

  // Line store
  rl_ram_1r1w #(
      .Depth(Entries),
      .Width(RamWidth)
  ) u_lines (
      .clk_i  (clk_i),
      .re_i   (read_issue),
      .raddr_i(read_pointer_q),
      .rdata_o(ram_line),
      .we_i   (push_i),
      .waddr_i(write_pointer_q),
      .wdata_i(push_line_i),
      .wmask_i(1'b1)
  );

  // Track entries, pointers and the unread count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q          <= '0;
      addr_q          <= '0;
      domain_q        <= '0;
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
      unread_q        <= '0;
    end else begin
      if (push_i) begin
        held_q[write_pointer_q] <= 1'b1;
        addr_q[write_pointer_q] <= push_addr_i;
        domain_q[write_pointer_q] <= push_domain_i;
        write_pointer_q <= (write_pointer_q == LastEntry) ? '0 : write_pointer_q + 1'b1;
      end
      if (read_issue) begin
        read_pointer_q <= (read_pointer_q == LastEntry) ? '0 : read_pointer_q + 1'b1;
      end
      if (drain) begin
        held_q[out_pointer_q] <= 1'b0;
      end
      if (push_i && !drain) begin
        count_q <= count_q + 1'b1;
      end else if (drain && !push_i) begin
        count_q <= count_q - 1'b1;
      end
      if (push_i && !read_issue) begin
        unread_q <= unread_q + 1'b1;
      end else if (read_issue && !push_i) begin
        unread_q <= unread_q - 1'b1;
      end
    end
  end

  // Hold the line being offered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      out_valid_q    <= 1'b0;
      out_pointer_q  <= '0;
      out_line_q     <= '0;
    end else begin
      read_pending_q <= read_issue;
      if (read_issue) begin
        out_pointer_q <= read_pointer_q;
      end
      if (read_pending_q) begin
        out_valid_q <= 1'b1;
        out_line_q  <= ram_line;
      end else if (drain) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign wr_valid_o  = out_valid_q;
  assign wr_o.addr   = addr_q[out_pointer_q];
  assign wr_o.domain = domain_q[out_pointer_q];
  assign wr_o.poison = out_line_q.poison;
  assign wr_o.data   = out_line_q.data;
  assign empty_o     = (count_q == '0);

  // Match held addresses
  always_comb begin
    query_hit_o = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      query_hit_o |= held_q[entry] && (addr_q[entry] == query_addr_i);
    end
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Push only with room
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> count_q < CountWidth'(Entries))
  else $error("rl_migrate_evict: push while full");

  // Hold the offered write until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ))
  else $error("rl_migrate_evict: write request dropped or changed");

  // Held flags agree with the count
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(held_q) == int'(count_q))
  else $error("rl_migrate_evict: held entries disagree with count");

  // Unread entries never exceed held ones
  assert property (@(posedge clk_i) disable iff (!rst_ni) unread_q <= count_q)
  else $error("rl_migrate_evict: unread count over held count");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
