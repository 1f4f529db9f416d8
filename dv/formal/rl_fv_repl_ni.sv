// Replacement non-interference proof harness: two copies, same domain-0 operations

module rl_fv_repl_ni
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgProof
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation entering P2 this cycle: domain 0 in both copies, or another domain's in each
    input logic                 a_valid_i,
    input logic [1:0]           b_valid_i,
    input set_idx_t  [2:0]      set_i,
    input way_mask_t [2:0]      eligible_i,
    input way_mask_t [2:0]      free_i,
    input logic      [2:0]      touch_i,
    input way_idx_t  [2:0]      touch_way_i,
    input logic      [2:0]      step_i,

    // Column owners of each chunk, fixed for the run
    input logic [llc_chunks(Cfg)-1:0][llc_columns(Cfg)-1:0] owner_b_i
);

  localparam int unsigned Sets = Cfg.LlcSets;
  localparam int unsigned Ways = Cfg.LlcWays;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned OffsetWidth = offset_width(Cfg);
  localparam int unsigned Columns = llc_columns(Cfg);
  localparam int unsigned Copies = 2;

  // Hold reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb assume (rst_ni == !init_q);

  logic [llc_chunks(Cfg)-1:0][Columns-1:0] owner_b_q;
  always_ff @(posedge clk_i) owner_b_q <= owner_b_i;
  always_comb assume (init_q || (owner_b_i == owner_b_q));

  // Ways of one domain's columns in a set
  function automatic way_mask_t domain_ways(logic [llc_chunks(Cfg)-1:0][Columns-1:0] owner_b,
                                            set_idx_t set, logic is_b);
    way_mask_t mask;
    mask = '0;
    for (int unsigned column = 0; column < Columns; column++) begin
      if (owner_b[set[SetWidth-1:OffsetWidth]][column] == is_b) begin
        mask |= way_mask_t'({Cfg.ColumnWays{1'b1}}) << (column * Cfg.ColumnWays);
      end
    end
    return mask;
  endfunction

  // Stage of one copy's pass
  typedef struct packed {
    logic      valid;
    logic      is_a;
    set_idx_t  set;
    way_mask_t eligible;
    way_mask_t free;
    logic      touch;
    way_idx_t  touch_way;
    logic      step;
  } pass_t;

  pass_t [Copies-1:0] p2;
  pass_t [Copies-1:0] p3_q;
  pass_t [Copies-1:0] p4_q;
  pass_t [Copies-1:0] p5_q;
  logic  [Copies-1:0] init_done;
  logic  [Copies-1:0] victim_ok;
  way_idx_t [Copies-1:0] victim_way;

  // Form each copy's pass, keeping every field inside its domain's columns
  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    localparam int unsigned Source = copy + 1;
    always_comb begin
      p2[copy]           = '0;
      p2[copy].is_a      = a_valid_i;
      p2[copy].valid     = (a_valid_i || b_valid_i[copy]) && (&init_done);
      p2[copy].set       = set_i[a_valid_i ? 0 : Source];
      p2[copy].eligible  = eligible_i[a_valid_i ? 0 : Source];
      p2[copy].free      = free_i[a_valid_i ? 0 : Source];
      p2[copy].touch     = touch_i[a_valid_i ? 0 : Source];
      p2[copy].touch_way = touch_way_i[a_valid_i ? 0 : Source];
      p2[copy].step      = step_i[a_valid_i ? 0 : Source];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        p3_q[copy] <= '0;
        p4_q[copy] <= '0;
        p5_q[copy] <= '0;
      end else begin
        p3_q[copy] <= p2[copy];
        p4_q[copy] <= p3_q[copy];
        p5_q[copy] <= p4_q[copy];
      end
    end

    rl_repl #(
        .Cfg(Cfg)
    ) u_repl (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .init_done_o    (init_done[copy]),
        .rd_valid_i     (p2[copy].valid),
        .rd_set_i       (p2[copy].set),
        .rd_domain_i    (domain_id_t'(!p2[copy].is_a)),
        .pick_eligible_i(p4_q[copy].valid ? p4_q[copy].eligible : '0),
        .pick_free_i    (p4_q[copy].valid ? p4_q[copy].free : '0),
        .victim_ok_o    (victim_ok[copy]),
        .victim_way_o   (victim_way[copy]),
        .touch_valid_i  (p5_q[copy].valid && p5_q[copy].touch),
        .touch_way_i    (p5_q[copy].touch_way),
        .step_valid_i   (p5_q[copy].valid && p5_q[copy].step),
        .step_domain_i  (domain_id_t'(!p5_q[copy].is_a))
    );
  end

  // Keep every pass inside its own domain's columns
  always_comb begin
    for (int unsigned source = 0; source < 3; source++) begin
      assume (int'(set_i[source]) < Sets);
      assume ((eligible_i[source] & ~domain_ways(owner_b_i, set_i[source], source != 0)) == '0);
      assume ((free_i[source] & ~eligible_i[source]) == '0);
      assume (!touch_i[source] ||
              domain_ways(owner_b_i, set_i[source], source != 0)[touch_way_i[source]]);
    end
  end

  // Domain 0 sees the same victims in both copies. The way is compared only with a victim,
  // because without one it follows the tree of a column that domain 0 may not own.
  assert property (@(posedge clk_i) !rst_ni || !p4_q[0].valid || !p4_q[0].is_a ||
                   ((victim_ok[0] == victim_ok[1]) &&
                    (!victim_ok[0] || (victim_way[0] == victim_way[1]))));

endmodule
