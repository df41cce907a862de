package lnh_secded_pkg;

  // widest code, up to 502 data bits
  localparam int unsigned CheckWidth = 10;
  localparam int unsigned MaxDataWidth = 2 ** (CheckWidth - 1) - CheckWidth;

  typedef logic [MaxDataWidth-1:0][CheckWidth-1:0] column_table_t;

  // fewest check bits whose odd columns of weight three or more cover the data
  function automatic int unsigned check_count(int unsigned data_width);
    int unsigned checks;
    checks = 4;
    while ((2 ** (checks - 1)) - checks < data_width) begin
      checks++;
    end
    return checks;
  endfunction

  function automatic logic [CheckWidth-1:0] rotate(logic [CheckWidth-1:0] pattern, int unsigned checks);
    logic [CheckWidth-1:0] full;
    full = CheckWidth'((1 << checks) - 1);
    return ((pattern << 1) | (pattern >> (checks - 1))) & full;
  endfunction

  // Hsiao columns: every weight-3 pattern in ascending order, then the heavier odd weights as whole
  // rotation classes, each started at its smallest member, which keeps the check rows balanced. With
  // eight check bits this gives the 56 weight-3 patterns and the eight rotations of 8'b0001_1111.
  function automatic column_table_t columns(int unsigned checks);
    column_table_t patterns;
    int unsigned found;
    logic [CheckWidth-1:0] pattern;
    logic [CheckWidth-1:0] turned;
    logic smallest;
    patterns = '0;
    found = 0;
    for (int unsigned value = 0; value < (1 << checks); value++) begin
      pattern = CheckWidth'(value);
      if ($countones(pattern) == 3 && found < MaxDataWidth) begin
        patterns[found] = pattern;
        found++;
      end
    end
    for (int unsigned weight = 5; weight <= checks; weight += 2) begin
      for (int unsigned value = 0; value < (1 << checks); value++) begin
        pattern = CheckWidth'(value);
        if ($countones(pattern) == weight) begin
          smallest = 1'b1;
          turned   = pattern;
          for (int unsigned step = 1; step < checks; step++) begin
            turned = rotate(turned, checks);
            if (turned < pattern) begin
              smallest = 1'b0;
            end
          end
          turned = pattern;
          for (int unsigned step = 0; smallest && step < checks; step++) begin
            if (found < MaxDataWidth) begin
              patterns[found] = turned;
              found++;
            end
            turned = rotate(turned, checks);
            if (turned == pattern) begin
              smallest = 1'b0;
            end
          end
        end
      end
    end
    return patterns;
  endfunction

  function automatic logic [MaxDataWidth-1:0] row_mask(int unsigned check_bit, int unsigned data_width,
                                                       int unsigned checks);
    column_table_t patterns;
    logic [MaxDataWidth-1:0] mask;
    logic [CheckWidth-1:0] pattern;
    patterns = columns(checks);
    mask = '0;
    for (int unsigned data_bit = 0; data_bit < data_width; data_bit++) begin
      pattern = patterns[data_bit];
      mask[data_bit] = |(pattern & (CheckWidth'(1) << check_bit));
    end
    return mask;
  endfunction

  function automatic bit columns_valid(int unsigned data_width, int unsigned checks);
    column_table_t patterns;
    patterns = columns(checks);
    if (data_width > MaxDataWidth || checks > CheckWidth) begin
      return 1'b0;
    end
    for (int unsigned i = 0; i < data_width; i++) begin
      if ($countones(patterns[i]) % 2 == 0 || $countones(patterns[i]) == 1) begin
        return 1'b0;
      end
      for (int unsigned j = 0; j < i; j++) begin
        if (patterns[j] == patterns[i]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

endpackage
