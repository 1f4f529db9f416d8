// 1R1W RAM sizes

module ram_1r1w_suite (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned Sizes = 6;

  logic [Sizes-1:0] done;

  // Keep one array under the macro threshold
  ram_1r1w_checker #(
      .Depth(32),
      .Width(16),
      .Seed (61)
  ) u_32x16 (
      .clk_i (clk_i),
      .done_o(done[0])
  );

  // Cover every register-file macro, with partial rows and columns and each mask granule
  ram_1r1w_checker #(
      .Depth     (256),
      .Width     (100),
      .MaskWidth (4),
      .Seed      (62),
      .MacroWords(128),
      .MacroBits (64)
  ) u_256x100 (
      .clk_i (clk_i),
      .done_o(done[1])
  );

  ram_1r1w_checker #(
      .Depth     (2048),
      .Width     (47),
      .Seed      (63),
      .MacroWords(128),
      .MacroBits (64)
  ) u_2048x47 (
      .clk_i (clk_i),
      .done_o(done[2])
  );

  ram_1r1w_checker #(
      .Depth     (128),
      .Width     (64),
      .MaskWidth (64),
      .Seed      (64),
      .MacroWords(128),
      .MacroBits (64)
  ) u_128x64 (
      .clk_i (clk_i),
      .done_o(done[3])
  );

  ram_1r1w_checker #(
      .Depth     (16),
      .Width     (512),
      .MaskWidth (8),
      .Seed      (65),
      .MacroWords(32),
      .MacroBits (46)
  ) u_16x512 (
      .clk_i (clk_i),
      .done_o(done[4])
  );

  ram_1r1w_checker #(
      .Depth     (64),
      .Width     (576),
      .MaskWidth (9),
      .Seed      (66),
      .MacroWords(64),
      .MacroBits (64)
  ) u_64x576 (
      .clk_i (clk_i),
      .done_o(done[5])
  );

  assign done_o = &done;

endmodule
