// SECDED code functions

package rl_secded_pkg;

  localparam int unsigned MaxCheckWidth = 16;

  localparam int unsigned MaxDataWidth = 512;

  typedef logic [MaxCheckWidth-1:0] column_t;
  typedef column_t [MaxDataWidth-1:0] column_matrix_t;

  // Count the ones in a column
  function automatic int unsigned column_weight(column_t column);
    int unsigned weight = 0;
    for (int unsigned bit_index = 0; bit_index < MaxCheckWidth; bit_index++) begin
      weight += int'(column[bit_index]);
    end
    return weight;
  endfunction

  // Rotate a check_width-bit column left by one
  function automatic column_t rotate_left(column_t column, int unsigned check_width);
    column_t field_mask = column_t'((32'd1 << check_width) - 32'd1);
    return ((column << 1) | (column >> (check_width - 1))) & field_mask;
  endfunction

  // Hsiao check width: r is enough when 2^(r-1) - r odd-weight columns of weight 3 or more cover
  // the data bits.
  function automatic int unsigned secded_check_width(int unsigned data_width);
    int unsigned check_width = 3;
    while (((32'd1 << (check_width - 1)) - check_width) < data_width) begin
      check_width++;
    end
    return check_width;
  endfunction

  // Parity-check matrix, one column per data bit. Columns are taken by rising odd weight, one
  // rotation class after another, so every class that is used whole adds the same count to every
  // check bit and the parity trees stay balanced.
  function automatic column_matrix_t secded_columns(int unsigned data_width);
    column_matrix_t columns = '0;
    int unsigned check_width = secded_check_width(data_width);
    int unsigned found = 0;
    for (int unsigned weight = 3; weight <= check_width; weight += 2) begin
      for (int unsigned seed = 0; seed < (32'd1 << check_width); seed++) begin
        column_t candidate = column_t'(seed);
        column_t rotated;
        logic canonical = 1'b1;

        // Take the smallest member of each rotation class as its seed
        if (found >= data_width) return columns;
        if (column_weight(candidate) != weight) continue;
        rotated = candidate;
        for (int unsigned step = 1; step < check_width; step++) begin
          rotated = rotate_left(rotated, check_width);
          if (rotated < candidate) canonical = 1'b0;
        end
        if (!canonical) continue;

        // Walk the class until the rotation returns to its seed
        rotated = candidate;
        for (int unsigned step = 0; step < check_width; step++) begin
          if (found >= data_width || (step != 0 && rotated == candidate)) break;
          columns[found] = rotated;
          found++;
          rotated = rotate_left(rotated, check_width);
        end
      end
    end
    return columns;
  endfunction

endpackage
