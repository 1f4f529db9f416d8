// Block ownership after commands

module rl_check_own
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned LlcChunks = llc_chunks(Cfg),
    localparam int unsigned LlcColumns = llc_columns(Cfg),
    localparam int unsigned SfChunks = sf_chunks(Cfg),
    localparam int unsigned SfColumns = sf_columns(Cfg)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input owner_entry_t [LlcColumns-1:0] llc_owner_i[LlcChunks],
    input owner_entry_t [ SfColumns-1:0] sf_owner_i [ SfChunks],
    input logic                          cmd_taken_i,
    input mig_cmd_t                      cmd_i,
    input logic                          cmd_done_i,
    input cmd_status_e                   cmd_status_i,
    // Translation of a home pass at P2
    input logic                          lookup_valid_i,
    input logic         [           1:0] lookup_mapped_i,
    input column_mask_t [           1:0] lookup_columns_i,
    input logic                          lookup_closing_i,
    // Software keeps the mapped-chunk rule (a test that breaks it on purpose clears this)
    input logic                          rules_kept_i
);

  localparam owner_entry_t OwnerFree = '{free: 1'b1, domain: '0};

  mig_cmd_t cmd_q;
  logic     done_q;
  logic     owners_in_range;
  logic     flushed_clean;
  logic     pair_owned;

  // Keep the command until one cycle after it ends, when its commit has reached the tables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q  <= '0;
      done_q <= 1'b0;
    end else begin
      if (cmd_taken_i) begin
        cmd_q <= cmd_i;
      end
      done_q <= cmd_done_i && (cmd_status_i == CmdOk);
    end
  end

  function automatic owner_entry_t owner_of(logic sf, chunk_idx_t chunk, column_idx_t column);
    owner_entry_t entry;
    entry = OwnerFree;
    for (int unsigned index = 0; index < LlcChunks; index++) begin
      for (int unsigned col = 0; col < LlcColumns; col++) begin
        if (!sf && (int'(chunk) == index) && (int'(column) == col)) entry = llc_owner_i[index][col];
      end
    end
    for (int unsigned index = 0; index < SfChunks; index++) begin
      for (int unsigned col = 0; col < SfColumns; col++) begin
        if (sf && (int'(chunk) == index) && (int'(column) == col)) entry = sf_owner_i[index][col];
      end
    end
    return entry;
  endfunction

  // Every block is free or held by one domain of the build
  always_comb begin
    owners_in_range = 1'b1;
    flushed_clean   = 1'b1;
    for (int unsigned index = 0; index < LlcChunks; index++) begin
      for (int unsigned col = 0; col < LlcColumns; col++) begin
        owners_in_range &= llc_owner_i[index][col].free ||
                           (int'(llc_owner_i[index][col].domain) < Cfg.NumDomains);
        flushed_clean &= llc_owner_i[index][col].free ||
                         (llc_owner_i[index][col].domain != cmd_q.domain);
      end
    end
    for (int unsigned index = 0; index < SfChunks; index++) begin
      for (int unsigned col = 0; col < SfColumns; col++) begin
        owners_in_range &= sf_owner_i[index][col].free ||
                           (int'(sf_owner_i[index][col].domain) < Cfg.NumDomains);
        flushed_clean &= sf_owner_i[index][col].free ||
                         (sf_owner_i[index][col].domain != cmd_q.domain);
      end
    end
  end

  // A migration leaves the destination with the domain and the source as the command asks
  always_comb begin
    owner_entry_t src_expect;
    owner_entry_t dst_expect;
    dst_expect = '{free: 1'b0, domain: cmd_q.domain};
    src_expect = '{free: 1'b0, domain: cmd_q.domain};
    if (cmd_q.kind == CmdMigrateRelease) begin
      src_expect = cmd_q.free_src ? OwnerFree : '{free: 1'b0, domain: cmd_q.src_new_owner};
    end
    pair_owned = (owner_of(cmd_q.sf, cmd_q.dst_chunk, cmd_q.dst_column) == dst_expect) &&
                 (owner_of(cmd_q.sf, cmd_q.src_chunk, cmd_q.src_column) == src_expect);
  end

  // A mapped chunk holds a column of the domain in both arrays, unless the domain is being flushed
  logic lookup_owned;
  assign lookup_owned = !rules_kept_i || !lookup_valid_i || lookup_closing_i ||
                        ((!lookup_mapped_i[0] || (lookup_columns_i[0] != '0)) &&
                         (!lookup_mapped_i[1] || (lookup_columns_i[1] != '0)));

`ifdef FORMAL
  // Proof form: one clocked expression each
  assert property (@(posedge clk_i) !rst_ni || owners_in_range);
  assert property (@(posedge clk_i) !rst_ni || lookup_owned);
  assert property (@(posedge clk_i) !rst_ni || !done_q || (cmd_q.kind == CmdFlushDomain) ||
                   pair_owned);
  assert property (@(posedge clk_i) !rst_ni || !done_q || (cmd_q.kind != CmdFlushDomain) ||
                   flushed_clean);
`else
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) owners_in_range)
  else $error("rl_check_own: block owned by a domain outside the build");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_q && (cmd_q.kind != CmdFlushDomain) |-> pair_owned)
  else $error("rl_check_own: migration left the block pair with the wrong owners");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_q && (cmd_q.kind == CmdFlushDomain) |-> flushed_clean)
  else $error("rl_check_own: flushed domain still owns a block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_owned)
  else $error("rl_check_own: map entry of a resident domain points to a chunk it owns no column of");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
