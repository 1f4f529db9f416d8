// Window move schedule proof harness

module rl_fv_window
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgProof
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        start_i,
    input logic        sf_i,
    input logic        sweep_i,
    input logic        release_i,
    input domain_id_t  domain_i,
    input chunk_idx_t  lchunk_i,
    input chunk_idx_t  src_chunk_i,
    input column_idx_t src_column_i,
    input chunk_idx_t  dst_chunk_i,
    input column_idx_t dst_column_i,

    input mig_row_t  mig_row_i,
    input mig_line_t mig_line_i
);

  localparam int unsigned RowLatency = 1;
  localparam int unsigned LineLatency = 1;
  localparam int unsigned Chunks = llc_chunks(Cfg);
  localparam int unsigned Columns = llc_columns(Cfg);
  localparam int unsigned Ways = Cfg.ColumnWays;

  // Hold reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb assume (rst_ni == !init_q);

  // Give the window every third cycle. The window sends each body operation from a copy of its
  // plan registered in the cycle before the slot, so a row or line must come back two cycles
  // ahead of the next slot. The block's frame gives it more, and a three-cycle frame with
  // one-cycle returns keeps the proof short.
  logic [1:0] frame_q = 2'd0;
  logic       slot_q;
  always_ff @(posedge clk_i) frame_q <= (frame_q == 2'd2) ? 2'd0 : frame_q + 2'd1;
  assign slot_q = (frame_q == 2'd2);

  logic      busy;
  mig_op_t   op;
  logic      op_close;
  logic      op_commit;
  logic      slot_taken;
  logic      done;
  logic      row_valid;
  logic      line_valid;
  mig_line_t mig_line;
  mig_row_t  mig_wrow;
  logic       evb_push;
  line_addr_t evb_push_addr;
  domain_id_t evb_push_domain;
  mig_line_t  evb_push_line;
  logic       binv_push_valid;
  binv_push_t binv_push;

  // The engine gives every slot to a running window
  assign slot_taken = slot_q && busy;

  // Command held for the whole window, two distinct blocks in range. The LLC and the filter have
  // the same shape in the proof build.
  logic        held_q;
  logic [3:0]  held_bits_q;
  chunk_idx_t  held_chunks_q [3];
  column_idx_t held_columns_q[2];
  domain_id_t  held_domain_q;
  always_ff @(posedge clk_i) begin
    held_q            <= busy;
    held_bits_q       <= {sweep_i, release_i, sf_i, 1'b0};
    held_chunks_q[0]  <= lchunk_i;
    held_chunks_q[1]  <= src_chunk_i;
    held_chunks_q[2]  <= dst_chunk_i;
    held_columns_q[0] <= src_column_i;
    held_columns_q[1] <= dst_column_i;
    held_domain_q     <= domain_i;
  end
  always_comb begin
    assume (!held_q || (({sweep_i, release_i, sf_i, 1'b0} == held_bits_q) &&
                        (lchunk_i == held_chunks_q[0]) && (src_chunk_i == held_chunks_q[1]) &&
                        (dst_chunk_i == held_chunks_q[2]) &&
                        (src_column_i == held_columns_q[0]) &&
                        (dst_column_i == held_columns_q[1]) && (domain_i == held_domain_q)));
    assume (!start_i || !busy);
    assume ((int'(lchunk_i) < Chunks) && (int'(src_chunk_i) < Chunks) &&
            (int'(dst_chunk_i) < Chunks) && (int'(src_column_i) < Columns) &&
            (int'(dst_column_i) < Columns));
    assume (sweep_i || (src_chunk_i != dst_chunk_i) || (src_column_i != dst_column_i));
    assume (!sweep_i || ((src_chunk_i == dst_chunk_i) && (src_column_i == dst_column_i)));
    assume (!(sweep_i && release_i));
  end

  // Narrow the free data to keep the proof short: two tag bits, one data byte, and sharers of the
  // build's cores in filter rows only. Logical chunks fit the array's field.
  always_comb begin
    assume (mig_line_i.data[LineWidth-1:8] == '0);
    for (int unsigned way = 0; way < MaxWays; way++) begin
      assume (mig_row_i[way].tag[MaxTagWidth-1:2] == '0);
      assume (int'(mig_row_i[way].lchunk) < Chunks);
      assume (mig_row_i[way].sharers[MaxCores-1:Cfg.NumCores] == '0);
      assume (sf_i || (mig_row_i[way].sharers == '0));
      assume ((way < Cfg.LlcWays) || (mig_row_i[way] == '0));
    end
  end

  // A filter row holds an address once in a block
  always_comb begin
    for (int unsigned way = 0; way < Cfg.SfWays; way++) begin
      for (int unsigned other = way + 1; other < Cfg.SfWays; other++) begin
        assume (!sf_i || ((way / Ways) != (other / Ways)) ||
                !(mig_row_i[way].valid && mig_row_i[other].valid &&
                  (mig_row_i[way].tag == mig_row_i[other].tag) &&
                  (mig_row_i[way].lchunk == mig_row_i[other].lchunk)));
      end
    end
  end

  // Pipeline returns one cycle after the slot
  logic [RowLatency-1:0]  row_pipe_q;
  logic [LineLatency-1:0] line_pipe_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_pipe_q  <= '0;
      line_pipe_q <= '0;
    end else begin
      row_pipe_q  <= slot_taken && op.valid && (op.kind == MigRowRead);
      line_pipe_q <= slot_taken && op.valid && (op.kind == MigMoveRead);
    end
  end
  assign row_valid  = row_pipe_q[RowLatency-1];
  assign line_valid = line_pipe_q[LineLatency-1];

  rl_migrate_window #(
      .Cfg(Cfg)
  ) u_window (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .sf_i             (sf_i),
      .sweep_i          (sweep_i),
      .release_i        (release_i),
      .domain_i         (domain_i),
      .lchunk_i         (lchunk_i),
      .src_chunk_i      (src_chunk_i),
      .src_column_i     (src_column_i),
      .dst_chunk_i      (dst_chunk_i),
      .dst_column_i     (dst_column_i),
      .close_op_i       ('0),
      .commit_op_i      ('0),
      .busy_o           (busy),
      .op_o             (op),
      .op_close_o       (op_close),
      .op_commit_o      (op_commit),
      .slot_taken_i     (slot_taken),
      .done_o           (done),
      .mig_row_valid_i  (row_valid),
      .mig_row_i        (mig_row_i),
      .mig_line_valid_i (line_valid),
      .mig_line_i       (mig_line_i),
      .mig_line_o       (mig_line),
      .mig_wrow_o       (mig_wrow),
      .evb_push_o       (evb_push),
      .evb_push_addr_o  (evb_push_addr),
      .evb_push_domain_o(evb_push_domain),
      .evb_push_line_o  (evb_push_line),
      .binv_push_valid_o(binv_push_valid),
      .binv_push_o      (binv_push)
  );

  rl_check_moves #(
      .Cfg(Cfg)
  ) u_check_moves (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .slot_taken_i (slot_taken),
      .done_i       (done),
      .sf_i         (sf_i),
      .sweep_i      (sweep_i),
      .release_i    (release_i),
      .lchunk_i     (lchunk_i),
      .src_chunk_i  (src_chunk_i),
      .src_column_i (src_column_i),
      .dst_chunk_i  (dst_chunk_i),
      .dst_column_i (dst_column_i),
      .op_i         (op),
      .row_valid_i  (row_valid),
      .row_i        (mig_row_i),
      .line_valid_i (line_valid),
      .line_i       (mig_line_i),
      .write_line_i (mig_line),
      .write_row_i  (mig_wrow),
      .evb_push_i   (evb_push),
      .evb_addr_i   (evb_push_addr),
      .binv_push_i  (binv_push_valid),
      .binv_i       (binv_push)
  );

  // Reach the commit of an LLC window and of a filter window
  cover property (@(posedge clk_i) rst_ni && done && !sf_i);
  cover property (@(posedge clk_i) rst_ni && done && sf_i);

endmodule
