// Hsiao SECDED parity-check matrix built at elaboration.
package hii_secded_pkg;

  localparam int unsigned MaxDataWidth = 64;
  localparam int unsigned MaxCheckWidth = 8;

  typedef logic [MaxCheckWidth-1:0] column_t;
  typedef column_t [MaxDataWidth-1:0] matrix_t;
  typedef logic [MaxDataWidth-1:0] row_t;
  typedef row_t [MaxCheckWidth-1:0] rows_t;

  // Odd-weight columns of weight three and more number 2^(r-1) - r
  function automatic int unsigned min_check_width(int unsigned data_width);
    int unsigned width;
    width = 2;
    while (((32'd1 << (width - 1)) - width) < data_width) begin
      width++;
    end
    return width;
  endfunction

  // Columns of weight three are used up before weight five, and so on. Each
  // column is the unused one that keeps the heaviest row lightest, then the
  // one on the lightest rows, so row weights stay within one of each other.
  function automatic matrix_t matrix(int unsigned data_width, int unsigned check_width);
    matrix_t result;
    logic [(1 << MaxCheckWidth)-1:0] taken;
    int unsigned row_weight[MaxCheckWidth];
    int unsigned column_weight;
    int unsigned best;
    int unsigned best_max;
    int unsigned best_sum;
    int unsigned candidate_max;
    int unsigned candidate_sum;
    logic found;

    result = '0;
    taken = '0;
    column_weight = 3;
    for (int unsigned row = 0; row < MaxCheckWidth; row++) begin
      row_weight[row] = 0;
    end

    for (int unsigned column = 0; column < data_width; column++) begin
      best = 0;
      best_max = 0;
      best_sum = 0;
      found = 1'b0;
      while (!found && column_weight <= check_width) begin
        for (int unsigned candidate = 0; candidate < (1 << check_width); candidate++) begin
          if (unsigned'($countones(candidate)) == column_weight && !taken[candidate]) begin
            candidate_max = 0;
            candidate_sum = 0;
            for (int unsigned row = 0; row < check_width; row++) begin
              if (candidate[row]) begin
                candidate_sum += row_weight[row];
                if (row_weight[row] + 1 > candidate_max) begin
                  candidate_max = row_weight[row] + 1;
                end
              end
            end
            if (!found || candidate_max < best_max ||
                (candidate_max == best_max && candidate_sum < best_sum)) begin
              best = candidate;
              best_max = candidate_max;
              best_sum = candidate_sum;
              found = 1'b1;
            end
          end
        end
        if (!found) begin
          column_weight += 2;
        end
      end

      taken[best] = 1'b1;
      result[column] = column_t'(best);
      for (int unsigned row = 0; row < check_width; row++) begin
        if (best[row]) begin
          row_weight[row]++;
        end
      end
    end
    return result;
  endfunction

  // Data bits that feed each check bit
  function automatic rows_t rows(int unsigned data_width, int unsigned check_width);
    matrix_t columns;
    rows_t   result;
    columns = matrix(data_width, check_width);
    result  = '0;
    for (int unsigned row = 0; row < check_width; row++) begin
      for (int unsigned column = 0; column < data_width; column++) begin
        result[row][column] = columns[column][row];
      end
    end
    return result;
  endfunction

endpackage
