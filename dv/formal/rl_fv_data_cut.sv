// Data array cut at its ports

// The proofs read this file in place of the data array. Its answers are taken from the low bits
// of the written line, which the harness drives with a free value of each copy, because the proof
// tool gives an undriven net a free value that the harness cannot name.
module rl_data_array
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned FreeWidth = $clog2(Cfg.WqEntries + 1),
    localparam int unsigned BookedWidth = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     rd_valid_i,
    input logic     rd_core_i,
    input logic     rd_take_i,
    input set_idx_t rd_set_i,
    input way_idx_t rd_way_i,

    input logic     wr_valid_i,
    input logic     wr_queue_i,
    input set_idx_t wr_set_i,
    input way_idx_t wr_way_i,
    input line_t    wr_data_i,
    input logic     wr_poison_i,
    input logic     wr_tracked_i,
    input home_id_t wr_id_i,

    input  logic [BookedWidth-1:0] booked_i,
    output logic [  FreeWidth-1:0] wq_free_o,
    output logic                   room_one_o,
    output logic                   room_two_o,

    output logic  rd_valid_o,
    output line_t rd_data_o,
    output logic  rd_poison_o,
    output logic  rd_corrected_o,

    output logic     bubble_req_o,
    output logic     wq_done_valid_o,
    output home_id_t wq_done_id_o
);

  assign wq_free_o = wr_data_i[16+:FreeWidth];
  assign bubble_req_o = wr_data_i[20];
  assign rd_valid_o = wr_data_i[21];
  assign rd_poison_o = wr_data_i[22];
  assign rd_corrected_o = wr_data_i[23];
  assign wq_done_valid_o = wr_data_i[24];
  assign wq_done_id_o = '0;
  assign room_one_o = wr_data_i[25];
  assign room_two_o = wr_data_i[25] && wr_data_i[26];
  assign rd_data_o = '0;

endmodule
