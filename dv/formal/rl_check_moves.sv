// Line and entry conservation in the window

module rl_check_moves
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        start_i,
    input logic        slot_taken_i,
    input logic        done_i,
    input logic        sf_i,
    input logic        sweep_i,
    input logic        release_i,
    input chunk_idx_t  lchunk_i,
    input chunk_idx_t  src_chunk_i,
    input column_idx_t src_column_i,
    input chunk_idx_t  dst_chunk_i,
    input column_idx_t dst_column_i,
    input mig_op_t     op_i,
    input logic        row_valid_i,
    input mig_row_t    row_i,
    input logic        line_valid_i,
    input mig_line_t   line_i,
    input mig_line_t   write_line_i,
    input mig_row_t    write_row_i,
    input logic        evb_push_i,
    input line_addr_t  evb_addr_i,
    input logic        binv_push_i,
    input binv_push_t  binv_i
);

  localparam int unsigned Offsets = Cfg.BlockSets;
  localparam int unsigned Ways = Cfg.ColumnWays;
  localparam int unsigned OffsetWidth = offset_width(Cfg);
  localparam int unsigned LlcSetWidth = llc_set_width(Cfg);
  localparam int unsigned LlcChunkWidth = llc_chunk_width(Cfg);
  localparam int unsigned LlcTagWidth = llc_tag_width(Cfg);
  localparam int unsigned SfSetWidth = sf_set_width(Cfg);
  localparam int unsigned SfChunkWidth = sf_chunk_width(Cfg);
  localparam int unsigned SfTagWidth = sf_tag_width(Cfg);

  logic      taken;
  logic      move_read;
  logic      move_write;
  logic      row_read;
  set_idx_t  read_set_q;
  way_mask_t read_mask_q;
  logic      prev_read_q;
  mig_line_t last_line_q;
  way_idx_t  src_base;
  way_idx_t  dst_base;

  // Decode the slot
  logic row_write;
  assign taken = slot_taken_i && op_i.valid;
  assign move_read = taken && !sf_i && (op_i.kind == MigMoveRead);
  assign move_write = taken && !sf_i && (op_i.kind == MigMoveWrite);
  assign row_read = taken && (op_i.kind == MigRowRead);
  assign row_write = taken && sf_i && (op_i.kind == MigRowWrite);
  assign src_base = way_idx_t'(src_column_i) * way_idx_t'(Ways);
  assign dst_base = way_idx_t'(dst_column_i) * way_idx_t'(Ways);

  // Remember the last row read and row write, the last slot and the last line returned. The
  // destination row of a filter write is sampled in the cycle after its slot, when the engine
  // drives it.
  logic      wrote_q;
  logic      armed_q;
  logic      write_armed_q;
  logic      read_is_dst;
  set_idx_t  write_set_q;
  way_mask_t write_mask_q;

  // Only a row write after the destination row read can fill, because a sweep reads and clears
  // one block
  assign read_is_dst = row_read && !sweep_i && (chunk_idx_t'(op_i.set >> OffsetWidth) == dst_chunk_i)
                    && (op_i.way_mask == (way_mask_t'({Ways{1'b1}}) << dst_base));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_set_q    <= '0;
      read_mask_q   <= '0;
      prev_read_q   <= 1'b0;
      last_line_q   <= '0;
      wrote_q       <= 1'b0;
      armed_q       <= 1'b0;
      write_armed_q <= 1'b0;
      write_set_q   <= '0;
      write_mask_q  <= '0;
    end else begin
      wrote_q <= row_write;
      if (row_write) begin
        write_set_q   <= op_i.set;
        write_mask_q  <= op_i.way_mask;
        write_armed_q <= armed_q;
      end
      if (start_i || row_write) begin
        armed_q <= 1'b0;
      end else if (row_read) begin
        armed_q <= read_is_dst;
      end
      if (row_read) begin
        read_set_q  <= op_i.set;
        read_mask_q <= op_i.way_mask;
      end
      if (slot_taken_i) begin
        prev_read_q <= move_read;
      end
      if (line_valid_i) begin
        last_line_q <= line_i;
      end
    end
  end

  // A move write follows its read and carries the line that the read returned
  logic write_follows_read;
  assign write_follows_read = !move_write || (prev_read_q && (write_line_i == last_line_q));

  logic [Offsets-1:0][Ways-1:0] src_ok;
  logic [Offsets-1:0][Ways-1:0] dst_ok;
  logic [Offsets-1:0][Ways-1:0] push_match;

  // Every back-invalidation push carries a tracked entry
  logic push_ok;
  assign push_ok = !binv_push_i || ((|push_match) && binv_i.reserve);

  for (genvar offset = 0; offset < Offsets; offset++) begin : g_offset
    set_idx_t src_set;
    set_idx_t dst_set;
    assign src_set = (set_idx_t'(src_chunk_i) << OffsetWidth) | set_idx_t'(offset);
    assign dst_set = (set_idx_t'(dst_chunk_i) << OffsetWidth) | set_idx_t'(offset);

    // Filter row writes of this offset, and which ways of each block they name
    logic                  sf_fill_row;
    logic                  sf_clear_row;
    logic       [Ways-1:0] sf_fill_ways;
    logic       [Ways-1:0] sf_clear_ways;
    mig_entry_t [Ways-1:0] sf_written;
    mig_entry_t [Ways-1:0] src_entries;
    logic       [Ways-1:0] src_wanted;
    assign sf_fill_row  = wrote_q && write_armed_q && (write_set_q == dst_set) &&
                          ((write_mask_q & ~(way_mask_t'({Ways{1'b1}}) << dst_base)) == '0);
    assign sf_clear_row = row_write && (op_i.set == src_set) &&
                          ((op_i.way_mask & ~(way_mask_t'({Ways{1'b1}}) << src_base)) == '0) &&
                          !(armed_q && (op_i.set == dst_set) &&
                            ((op_i.way_mask & ~(way_mask_t'({Ways{1'b1}}) << dst_base)) == '0));
    for (genvar way = 0; way < Ways; way++) begin : g_row
      assign sf_fill_ways[way]  = sf_fill_row && write_mask_q[dst_base+way_idx_t'(way)];
      assign sf_clear_ways[way] = sf_clear_row && op_i.way_mask[src_base+way_idx_t'(way)];
      assign sf_written[way]    = write_row_i[dst_base+way_idx_t'(way)];
    end

    for (genvar way = 0; way < Ways; way++) begin : g_way
      mig_entry_t entry_q;
      logic       seen_q;
      logic       ours_q;
      logic       line_ours_q;
      logic [1:0] reads_q;
      logic [1:0] writes_q;
      logic [1:0] pushes_q;
      logic       dst_free_q;
      logic [1:0] fills_q;
      logic       usable;
      logic       wanted;
      logic       our_read;
      logic       our_fill;
      line_addr_t entry_addr;
      line_addr_t sf_entry_addr;
      logic [1:0] sf_copies;
      logic       sf_fill_matched;
      logic [2:0] placed;

      assign usable = entry_q.valid && !entry_q.uncorrectable;
      assign wanted = !sweep_i && usable && (entry_q.lchunk == lchunk_i);
      assign our_read = move_read && (op_i.set == src_set) && (op_i.way == src_base + way_idx_t'(way));
      assign our_fill = (move_write && (op_i.set == dst_set) &&
                         (op_i.way == dst_base + way_idx_t'(way))) || sf_fill_ways[way];
      assign entry_addr = (line_addr_t'(entry_q.tag[LlcTagWidth-1:0]) << LlcSetWidth)
                        | (line_addr_t'(entry_q.lchunk[LlcChunkWidth-1:0]) << OffsetWidth)
                        | line_addr_t'(offset);
      assign sf_entry_addr = (line_addr_t'(entry_q.tag[SfTagWidth-1:0]) << SfSetWidth)
                           | (line_addr_t'(entry_q.lchunk[SfChunkWidth-1:0]) << OffsetWidth)
                           | line_addr_t'(offset);
      assign placed = {1'b0, writes_q} + {1'b0, pushes_q};
      assign src_entries[way] = entry_q;
      assign src_wanted[way]  = wanted;

      // Count the destination ways that a filter write fills with this entry, and match a push to
      // it by address and sharers
      always_comb begin
        sf_copies = '0;
        for (int unsigned target = 0; target < Ways; target++) begin
          if (sf_fill_ways[target] && usable && (sf_written[target] == entry_q)) begin
            sf_copies = sf_copies + 2'd1;
          end
        end
      end
      assign push_match[offset][way] = binv_push_i && sf_i && seen_q && usable &&
                                       (binv_i.addr == sf_entry_addr) &&
                                       (binv_i.sharers == entry_q.sharers);

      // A filled destination way holds a wanted entry of the source row
      always_comb begin
        sf_fill_matched = 1'b0;
        for (int unsigned source = 0; source < Ways; source++) begin
          if (src_wanted[source] && (sf_written[way] == src_entries[source])) begin
            sf_fill_matched = 1'b1;
          end
        end
      end

      // Follow one source way and one destination way of the offset through the window
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          entry_q     <= '0;
          seen_q      <= 1'b0;
          ours_q      <= 1'b0;
          line_ours_q <= 1'b0;
          reads_q     <= '0;
          writes_q    <= '0;
          pushes_q    <= '0;
          dst_free_q  <= 1'b0;
          fills_q     <= '0;
        end else if (start_i) begin
          seen_q   <= 1'b0;
          ours_q   <= 1'b0;
          reads_q  <= '0;
          writes_q <= '0;
          pushes_q <= '0;
          fills_q  <= '0;
        end else begin
          if (row_valid_i && (read_set_q == src_set) &&
              (read_mask_q == (way_mask_t'({Ways{1'b1}}) << src_base))) begin
            entry_q <= row_i[src_base+way_idx_t'(way)];
            seen_q  <= 1'b1;
          end
          if (row_valid_i && (read_set_q == dst_set) &&
              (read_mask_q == (way_mask_t'({Ways{1'b1}}) << dst_base))) begin
            dst_free_q <= !row_i[dst_base+way_idx_t'(way)].valid &&
                          !row_i[dst_base+way_idx_t'(way)].uncorrectable;
          end
          if (slot_taken_i) begin
            ours_q <= our_read;
          end
          if (move_read) begin
            line_ours_q <= our_read;
          end
          // A filter window clears the way where an LLC window reads it
          if ((our_read || sf_clear_ways[way]) && (reads_q != 2'd3)) begin
            reads_q <= reads_q + 2'd1;
          end
          if (move_write && ours_q && (writes_q != 2'd3)) begin
            writes_q <= writes_q + 2'd1;
          end
          if (sf_copies != '0) begin
            writes_q <= (({1'b0, writes_q} + {1'b0, sf_copies}) > 3'd3) ? 2'd3 :
                        (writes_q + sf_copies);
          end
          if (((evb_push_i && line_ours_q) || push_match[offset][way]) && (pushes_q != 2'd3)) begin
            pushes_q <= pushes_q + 2'd1;
          end
          if (our_fill && (fills_q != 2'd3)) begin
            fills_q <= fills_q + 2'd1;
          end
        end
      end

      // At the commit: nothing duplicated, every dirty line placed once, others left alone
      always_comb begin
        src_ok[offset][way] = 1'b1;
        if (done_i && !sf_i) begin
          src_ok[offset][way] = seen_q && (reads_q <= 2'd1) && (placed <= 3'd1);
          if (wanted && entry_q.dirty) begin
            src_ok[offset][way] &= placed == 3'd1;
          end
          if (usable && !wanted && !release_i && !sweep_i) begin
            src_ok[offset][way] &= (reads_q == 2'd0);
          end
          if (usable && !wanted && (release_i || sweep_i) && (entry_q.dirty || sweep_i)) begin
            src_ok[offset][way] &= (pushes_q == 2'd1);
          end
        end
        // A filter entry is never dropped: it is copied or pushed exactly once and then cleared,
        // or left alone. An uncorrectable one is cleared without a push on release or sweep.
        if (done_i && sf_i) begin
          src_ok[offset][way] = seen_q && (reads_q <= 2'd1) && (placed <= 3'd1);
          if (wanted) begin
            src_ok[offset][way] &= (placed == 3'd1) && (reads_q == 2'd1);
          end else if (usable && (release_i || sweep_i)) begin
            src_ok[offset][way] &= (pushes_q == 2'd1) && (writes_q == 2'd0) && (reads_q == 2'd1);
          end else if (entry_q.valid || entry_q.uncorrectable) begin
            src_ok[offset][way] &= (placed == 3'd0) &&
                                   (reads_q == ((release_i || sweep_i) ? 2'd1 : 2'd0));
          end else begin
            src_ok[offset][way] &= (placed == 3'd0) && (reads_q == 2'd0);
          end
        end
        // The write carries this way's entry, and a push carries its address
        if (move_write && ours_q) begin
          src_ok[offset][way] &= (op_i.entry == entry_q);
        end
        if (evb_push_i && line_ours_q) begin
          src_ok[offset][way] &= (evb_addr_i == entry_addr);
        end
        // A destination way is filled at most once, and only when it was free
        dst_ok[offset][way] = !our_fill || (dst_free_q && (fills_q == 2'd0) && !sweep_i);
        if (sf_fill_ways[way]) begin
          dst_ok[offset][way] &= sf_fill_matched;
        end
      end
    end
  end

  logic moves_ok;
  assign moves_ok = write_follows_read && (&src_ok) && (&dst_ok) && push_ok;

`ifdef FORMAL
  // Proof form: one clocked expression
  assert property (@(posedge clk_i) !rst_ni || moves_ok);
`else
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_follows_read)
  else $error("rl_check_moves: move write without its read or with other data");
  assert property (@(posedge clk_i) disable iff (!rst_ni) &src_ok)
  else $error("rl_check_moves: line lost or duplicated, source ways %b", src_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) &dst_ok)
  else $error("rl_check_moves: destination way filled twice, while holding a line or with another entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ok)
  else $error("rl_check_moves: back-invalidation push of no displaced entry");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
