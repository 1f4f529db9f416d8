// Tracker line buffers

module rl_home_lbuf
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned TrackerWidth = tracker_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Memory read beats
    input logic                     mem_we_i,
    input logic                     mem_beat_i,
    input logic  [TrackerWidth-1:0] mem_index_i,
    input beat_t                    mem_data_i,

    // Write-back and snoop data beats
    input logic                     din_we_i,
    input logic                     din_beat_i,
    input logic  [TrackerWidth-1:0] din_index_i,
    input beat_t                    din_data_i,

    // One line read a cycle, data in the next cycle
    input  logic                     rd_i,
    input  logic  [TrackerWidth-1:0] rd_index_i,
    input  logic                     rd_from_memory_i,
    output line_t                    rd_data_o
);

  // Keep memory and inbound lines in separate buffers so that both links write in one cycle.
  // Each buffer is banked by beat so that a whole line reads in one cycle.
  beat_t [1:0] mem_rdata;
  beat_t [1:0] din_rdata;
  logic        from_memory;

  for (genvar beat = 0; beat < 2; beat++) begin : gen_bank
    rl_ram_1r1w #(
        .Depth(Cfg.NumTrackers),
        .Width(BeatWidth)
    ) u_mem_bank (
        .clk_i  (clk_i),
        .re_i   (rd_i && rd_from_memory_i),
        .raddr_i(rd_index_i),
        .rdata_o(mem_rdata[beat]),
        .we_i   (mem_we_i && (mem_beat_i == 1'(beat))),
        .waddr_i(mem_index_i),
        .wdata_i(mem_data_i),
        .wmask_i(1'b1)
    );

    rl_ram_1r1w #(
        .Depth(Cfg.NumTrackers),
        .Width(BeatWidth)
    ) u_din_bank (
        .clk_i  (clk_i),
        .re_i   (rd_i && !rd_from_memory_i),
        .raddr_i(rd_index_i),
        .rdata_o(din_rdata[beat]),
        .we_i   (din_we_i && (din_beat_i == 1'(beat))),
        .waddr_i(din_index_i),
        .wdata_i(din_data_i),
        .wmask_i(1'b1)
    );
  end

  // Select the buffer read in the last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_memory <= 1'b0;
    end else if (rd_i) begin
      from_memory <= rd_from_memory_i;
    end
  end

  assign rd_data_o = from_memory ? {mem_rdata[1], mem_rdata[0]} : {din_rdata[1], din_rdata[0]};

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Address only existing trackers
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_we_i |-> int'(mem_index_i) < Cfg.NumTrackers)
  else $error("rl_home_lbuf: memory beat for tracker %0d", mem_index_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   din_we_i |-> int'(din_index_i) < Cfg.NumTrackers)
  else $error("rl_home_lbuf: data beat for tracker %0d", din_index_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_i |-> int'(rd_index_i) < Cfg.NumTrackers)
  else $error("rl_home_lbuf: read for tracker %0d", rd_index_i);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
