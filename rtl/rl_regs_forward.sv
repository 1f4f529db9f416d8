// Table and snapshot access forwarding

module rl_regs_forward
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned DomainWidth = domain_width(Cfg),
    localparam int unsigned CounterIndexWidth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Decoded access from the bus
    input  logic                         access_i,
    input  logic                         waiting_i,
    input  logic                         write_i,
    // Only the table fields of a written word are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [     ApbDataWidth-1:0] wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         index_i,
    input  logic                         data_i,
    input  logic                         snap_i,
    input  logic [      DomainWidth-1:0] domain_i,
    input  logic [CounterIndexWidth-1:0] counter_i,
    output logic                         idle_o,
    output logic                         index_refused_o,
    output logic                         owner_refused_o,
    output logic [     ApbDataWidth-1:0] index_rdata_o,
    output logic [     ApbDataWidth-1:0] data_rdata_o,
    output logic                         table_done_o,
    output logic                         table_refused_o,
    output logic                         snap_done_o,

    // Migration engine tables
    output tbl_req_t tbl_req_o,
    input  logic     tbl_ready_i,
    input  tbl_rsp_t tbl_rsp_i,

    // Profile snapshots
    output logic                               snap_rd_valid_o,
    output domain_id_t                         snap_rd_domain_o,
    output logic       [CounterIndexWidth-1:0] snap_rd_counter_o,
    input  logic                               snap_rd_ready_i,
    input  logic                               snap_rd_rsp_valid_i
);

  localparam int unsigned LlcChunks = llc_chunks(Cfg);
  localparam int unsigned SfChunks = sf_chunks(Cfg);
  localparam int unsigned LlcColumns = llc_columns(Cfg);
  localparam int unsigned SfColumns = sf_columns(Cfg);

  typedef enum logic [1:0] {
    ApbIdle,
    ApbTable,
    ApbSnap
  } apb_state_e;

  typedef struct packed {
    tbl_sel_e    sel;
    slot_id_t    slot;
    chunk_idx_t  index;
    column_idx_t column;
  } tbl_index_t;

  apb_state_e                         state_q;
  tbl_index_t                         tbl_index_q;
  logic       [                 15:0] tbl_data_q;
  logic                               tbl_write_q;
  logic                               tbl_sent_q;
  logic                               snap_sent_q;
  logic       [      DomainWidth-1:0] snap_domain_q;
  logic       [CounterIndexWidth-1:0] snap_counter_q;
  logic                               start;

  assign start  = access_i && !waiting_i;
  assign idle_o = (state_q == ApbIdle);

  // Unpack and read back the index and data registers
  tbl_index_t index_write;
  assign index_write = '{
          sel: tbl_sel_e'(wdata_i[2:0]),
          slot: slot_id_t'(wdata_i[7:4]),
          index: chunk_idx_t'(wdata_i[14:8]),
          column: column_idx_t'(wdata_i[17:16])
      };
  assign index_rdata_o = {
    14'd0, tbl_index_q.column, 1'b0, tbl_index_q.index, tbl_index_q.slot, 1'b0, tbl_index_q.sel
  };
  assign data_rdata_o = 32'(tbl_data_q);

  // Refuse an index write that selects no table
  assign index_refused_o = (int'(wdata_i[2:0]) > int'(TblSfOwner));

  // Check that an owner write names a domain and a block of the build
  // The tables index with the low bits of the chunk and the column, so a block past the build
  // would alias one inside it.
  owner_entry_t owner_write;
  logic         owner_table;
  logic         owner_domain_out_of_range;
  logic         owner_block_out_of_range;
  assign owner_write = owner_entry_t'(wdata_i[$bits(owner_entry_t)-1:0]);
  assign owner_table = (tbl_index_q.sel == TblLlcOwner) || (tbl_index_q.sel == TblSfOwner);
  assign owner_domain_out_of_range = !owner_write.free
      && (int'(owner_write.domain) >= Cfg.NumDomains);
  assign owner_block_out_of_range = (tbl_index_q.sel == TblSfOwner) ?
      ((int'(tbl_index_q.index) >= SfChunks) || (int'(tbl_index_q.column) >= SfColumns)) :
      ((int'(tbl_index_q.index) >= LlcChunks) || (int'(tbl_index_q.column) >= LlcColumns));
  assign owner_refused_o = owner_table && (owner_domain_out_of_range || owner_block_out_of_range);

  // Start a table or snapshot access and wait for its answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ApbIdle;
      tbl_index_q <= '{sel: TblCam, default: '0};
      tbl_data_q  <= '0;
      tbl_write_q <= 1'b0;
      tbl_sent_q  <= 1'b0;
      snap_sent_q <= 1'b0;
    end else begin
      unique case (state_q)
        ApbIdle: begin
          if (start && write_i && index_i && !index_refused_o) begin
            tbl_index_q <= index_write;
            tbl_write_q <= 1'b0;
            tbl_sent_q  <= 1'b0;
            state_q     <= ApbTable;
          end else if (start && write_i && data_i && !owner_refused_o) begin
            tbl_data_q  <= wdata_i[15:0];
            tbl_write_q <= 1'b1;
            tbl_sent_q  <= 1'b0;
            state_q     <= ApbTable;
          end else if (start && !write_i && snap_i) begin
            snap_sent_q <= 1'b0;
            state_q     <= ApbSnap;
          end
        end
        ApbTable: begin
          if (tbl_ready_i && !tbl_sent_q) begin
            tbl_sent_q <= 1'b1;
          end
          // Keep the old data when the table refuses a read
          if (tbl_sent_q && tbl_rsp_i.valid) begin
            if (!tbl_write_q && !tbl_rsp_i.error) begin
              tbl_data_q <= tbl_rsp_i.rdata;
            end
            state_q <= ApbIdle;
          end
        end
        ApbSnap: begin
          if (snap_rd_ready_i) begin
            snap_sent_q <= 1'b1;
          end
          if (snap_sent_q && snap_rd_rsp_valid_i) begin
            state_q <= ApbIdle;
          end
        end
        default: state_q <= ApbIdle;
      endcase
    end
  end

  assign table_done_o = (state_q == ApbTable) && tbl_sent_q && tbl_rsp_i.valid;
  assign table_refused_o = table_done_o && tbl_rsp_i.error;
  assign snap_done_o = (state_q == ApbSnap) && snap_sent_q && snap_rd_rsp_valid_i;

  // Request the table access
  assign tbl_req_o = '{
          valid: (state_q == ApbTable) && !tbl_sent_q,
          write: tbl_write_q,
          sel: tbl_index_q.sel,
          slot: tbl_index_q.slot,
          index: tbl_index_q.index,
          column: tbl_index_q.column,
          wdata: tbl_data_q
      };

  // Request the snapshot read
  assign snap_rd_valid_o = (state_q == ApbSnap) && !snap_sent_q;
  assign snap_rd_domain_o = domain_id_t'(snap_domain_q);
  assign snap_rd_counter_o = snap_counter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_domain_q  <= '0;
      snap_counter_q <= '0;
    end else if (access_i && snap_i) begin
      snap_domain_q  <= domain_i;
      snap_counter_q <= counter_i;
    end
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Table request held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tbl_req_o.valid && !tbl_ready_i |=> tbl_req_o.valid && $stable(
      tbl_req_o
  ))
  else $error("rl_regs_forward: table request withdrawn");

  // A refused read leaves TBL_DATA as it was
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   table_refused_o && !tbl_write_q |=> $stable(
      tbl_data_q
  ))
  else $error("rl_regs_forward: refused table read changed TBL_DATA");

  // Owner writes that reach the tables name a domain of the build
  owner_entry_t tbl_owner;
  assign tbl_owner = owner_entry_t'(tbl_req_o.wdata[$bits(owner_entry_t)-1:0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tbl_req_o.valid && tbl_req_o.write &&
                   ((tbl_req_o.sel == TblLlcOwner) || (tbl_req_o.sel == TblSfOwner)) |->
                   tbl_owner.free || (int'(tbl_owner.domain) < Cfg.NumDomains))
  else $error("rl_regs_forward: owner write of domain %0d sent to the tables", tbl_owner.domain);

  // Owner writes that reach the tables name a block of the build
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tbl_req_o.valid && tbl_req_o.write && (tbl_req_o.sel == TblLlcOwner) |->
                   (int'(tbl_req_o.index) < LlcChunks) && (int'(tbl_req_o.column) < LlcColumns))
  else
    $error("rl_regs_forward: LLC owner write of block %0d/%0d", tbl_req_o.index, tbl_req_o.column);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tbl_req_o.valid && tbl_req_o.write && (tbl_req_o.sel == TblSfOwner) |->
                   (int'(tbl_req_o.index) < SfChunks) && (int'(tbl_req_o.column) < SfColumns))
  else
    $error(
        "rl_regs_forward: filter owner write of block %0d/%0d", tbl_req_o.index, tbl_req_o.column
    );

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
