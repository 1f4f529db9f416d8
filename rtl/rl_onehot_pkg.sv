// One-hot helpers

package rl_onehot_pkg;

  // Waive DECLFILENAME because the class sits in the package of its own file
  /* verilator lint_off DECLFILENAME */
  virtual class rl_onehot #(
      parameter int unsigned Width = 1
  );
    /* verilator lint_on DECLFILENAME */

    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1;

    // Set every bit above the lowest set bit, by a prefix OR of logarithmic depth
    static function automatic logic [Width-1:0] above(logic [Width-1:0] bits);
      logic [Width-1:0] result;
      result = bits << 1;
      for (int shift = 1; shift < Width; shift = shift * 2) begin
        result = result | (result << shift);
      end
      return result;
    endfunction

    // Keep the lowest set bit
    static function automatic logic [Width-1:0] lowest(logic [Width-1:0] bits);
      return bits & ~above(bits);
    endfunction

    // Encode a one-hot vector with an OR tree
    static function automatic logic [IndexWidth-1:0] index(logic [Width-1:0] onehot);
      logic [IndexWidth-1:0] result;
      result = '0;
      for (int position = 0; position < Width; position++) begin
        result |= onehot[position] ? IndexWidth'(position) : '0;
      end
      return result;
    endfunction

  endclass

endpackage
