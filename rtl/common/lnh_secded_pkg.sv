package lnh_secded_pkg;

  localparam int unsigned DataWidth = 64;
  localparam int unsigned CheckWidth = 8;
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;
  localparam int unsigned WeightThreeColumns = 56;

  // Hsiao columns: the 56 weight-3 patterns in ascending order, then the eight
  // rotations of 8'b0001_1111, which leaves every check row with 26 data bits.
  function automatic logic [CheckWidth-1:0] column(int unsigned data_bit);
    int unsigned found;
    logic [CheckWidth-1:0] pattern;
    found = 0;
    for (int unsigned value = 0; value < 256; value++) begin
      pattern = CheckWidth'(value);
      if ($countones(pattern) == 3) begin
        if (found == data_bit) begin
          return pattern;
        end
        found++;
      end
    end
    pattern = 8'b0001_1111;
    for (int unsigned step = WeightThreeColumns; step < data_bit; step++) begin
      pattern = {pattern[CheckWidth-2:0], pattern[CheckWidth-1]};
    end
    return pattern;
  endfunction

  function automatic logic [DataWidth-1:0] row_mask(int unsigned check_bit);
    logic [ DataWidth-1:0] mask;
    logic [CheckWidth-1:0] pattern;
    for (int unsigned data_bit = 0; data_bit < DataWidth; data_bit++) begin
      pattern = column(data_bit);
      mask[data_bit] = |(pattern & (CheckWidth'(1) << check_bit));
    end
    return mask;
  endfunction

  function automatic bit columns_valid();
    logic [CheckWidth-1:0] pattern;
    for (int unsigned i = 0; i < DataWidth; i++) begin
      pattern = column(i);
      if ($countones(pattern) % 2 == 0 || $countones(pattern) == 1) begin
        return 1'b0;
      end
      for (int unsigned j = 0; j < i; j++) begin
        if (column(j) == pattern) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

endpackage
