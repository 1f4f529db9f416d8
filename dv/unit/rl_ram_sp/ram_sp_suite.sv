// Single-port RAM sizes

module ram_sp_suite (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned Sizes = 8;

  logic [Sizes-1:0] done;

  // Keep one array under the macro threshold
  ram_sp_checker #(
      .Depth(64),
      .Width(32),
      .Seed (51)
  ) u_64x32 (
      .clk_i (clk_i),
      .done_o(done[0])
  );

  // Cover every one-port macro, with partial rows and columns
  ram_sp_checker #(
      .Depth     (600),
      .Width     (40),
      .Seed      (52),
      .MacroWords(128),
      .MacroBits (64)
  ) u_600x40 (
      .clk_i (clk_i),
      .done_o(done[1])
  );

  ram_sp_checker #(
      .Depth     (2048),
      .Width     (72),
      .Seed      (53),
      .MacroWords(2048),
      .MacroBits (39)
  ) u_2048x72 (
      .clk_i (clk_i),
      .done_o(done[2])
  );

  ram_sp_checker #(
      .Depth     (1024),
      .Width     (256),
      .Seed      (54),
      .MacroWords(256),
      .MacroBits (256)
  ) u_1024x256 (
      .clk_i (clk_i),
      .done_o(done[3])
  );

  ram_sp_checker #(
      .Depth     (64),
      .Width     (256),
      .Seed      (55),
      .MacroWords(64),
      .MacroBits (256)
  ) u_64x256 (
      .clk_i (clk_i),
      .done_o(done[4])
  );

  ram_sp_checker #(
      .Depth     (256),
      .Width     (128),
      .Seed      (56),
      .MacroWords(256),
      .MacroBits (128)
  ) u_256x128 (
      .clk_i (clk_i),
      .done_o(done[5])
  );

  ram_sp_checker #(
      .Depth     (256),
      .Width     (64),
      .Seed      (57),
      .MacroWords(256),
      .MacroBits (64)
  ) u_256x64 (
      .clk_i (clk_i),
      .done_o(done[6])
  );

  ram_sp_checker #(
      .Depth     (256),
      .Width     (32),
      .Seed      (58),
      .MacroWords(256),
      .MacroBits (32)
  ) u_256x32 (
      .clk_i (clk_i),
      .done_o(done[7])
  );

  assign done_o = &done;

endmodule
