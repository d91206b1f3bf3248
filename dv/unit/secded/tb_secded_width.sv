// Exhaustive single and double error check of one SECDED width.
module tb_secded_width #(
    parameter int unsigned DATA_WIDTH     = 16,
    parameter int unsigned EXPECTED_CHECK = 6,
    parameter int unsigned RANDOM_WORDS   = 300
) (
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  localparam int unsigned CheckWidth = hii_secded_pkg::min_check_width(DATA_WIDTH);
  localparam int unsigned CodeWidth = DATA_WIDTH + CheckWidth;

  logic [DATA_WIDTH-1:0] data;
  logic [CodeWidth-1:0] code;
  logic [CodeWidth-1:0] code_error;
  logic [DATA_WIDTH-1:0] data_out;
  logic [CheckWidth-1:0] syndrome;
  logic single;
  logic double;

  logic [CheckWidth-1:0] column[CodeWidth];  // syndrome of each single error

  hii_secded_enc #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  hii_secded_dec #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_dec (
      .code_i    (code_error),
      .data_o    (data_out),
      .syndrome_o(syndrome),
      .single_o  (single),
      .double_o  (double)
  );

  function automatic logic [CodeWidth-1:0] bit_mask(int unsigned index);
    return CodeWidth'(1) << index;
  endfunction

  task automatic expect_true(logic condition, string what);
    if (condition) begin
      passed_o++;
    end else begin
      failed_o++;
      if (failed_o <= 10) begin
        $display("ERROR: width %0d: %s (data %h code %h received %h)", DATA_WIDTH, what, data,
                 code, code_error);
      end
    end
  endtask

  // MATRIX PROPERTIES
  task automatic check_matrix();
    int unsigned row_weight[CheckWidth];
    int unsigned weight_three;
    int unsigned lightest;
    int unsigned heaviest;
    int unsigned expected_three;
    logic distinct;

    expect_true(CheckWidth == EXPECTED_CHECK, "check width");

    data = '0;
    #1;
    for (int unsigned index = 0; index < CodeWidth; index++) begin
      code_error = code ^ bit_mask(index);
      #1;
      column[index] = syndrome;
    end

    distinct = 1'b1;
    weight_three = 0;
    foreach (row_weight[row]) row_weight[row] = 0;
    for (int unsigned index = 0; index < DATA_WIDTH; index++) begin
      expect_true($countones(column[index]) % 2 == 1 && $countones(column[index]) >= 3, $sformatf(
                  "column %0d odd weight of three or more", index));
      if ($countones(column[index]) == 3) weight_three++;
      for (int unsigned other = 0; other < index; other++) begin
        if (column[other] == column[index]) distinct = 1'b0;
      end
      for (int unsigned row = 0; row < CheckWidth; row++) begin
        row_weight[row] += column[index][row];
      end
    end
    for (int unsigned index = 0; index < CheckWidth; index++) begin
      expect_true(column[DATA_WIDTH+index] == CheckWidth'(1) << index, $sformatf(
                  "check bit %0d syndrome", index));
    end
    expect_true(distinct, "data columns distinct");

    // All weight-three columns are used before any of weight five
    expected_three = CheckWidth * (CheckWidth - 1) * (CheckWidth - 2) / 6;
    if (expected_three > DATA_WIDTH) expected_three = DATA_WIDTH;
    expect_true(weight_three == expected_three, "weight three first");

    lightest = row_weight[0];
    heaviest = row_weight[0];
    foreach (row_weight[row]) begin
      if (row_weight[row] < lightest) lightest = row_weight[row];
      if (row_weight[row] > heaviest) heaviest = row_weight[row];
    end
    expect_true(heaviest - lightest <= 1, $sformatf(
                "rows balanced (lightest %0d heaviest %0d)", lightest, heaviest));
  endtask

  // ONE DATA WORD
  task automatic check_word(logic [DATA_WIDTH-1:0] value);
    data = value;
    code_error = '0;
    #1;
    expect_true(code[DATA_WIDTH-1:0] == value, "data bits of the code");

    code_error = code;
    #1;
    expect_true(data_out == value && syndrome == '0 && !single && !double, "no error");

    for (int unsigned first = 0; first < CodeWidth; first++) begin
      code_error = code ^ bit_mask(first);
      #1;
      expect_true(data_out == value && single && !double && syndrome == column[first], $sformatf(
                  "single error at bit %0d", first));
    end

    for (int unsigned first = 0; first < CodeWidth; first++) begin
      for (int unsigned second = first + 1; second < CodeWidth; second++) begin
        code_error = code ^ bit_mask(first) ^ bit_mask(second);
        #1;
        expect_true(double && !single, $sformatf("double error at bits %0d and %0d", first, second
                    ));
      end
    end
  endtask

  initial begin
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    data = '0;
    code_error = '0;

    check_matrix();
    check_word('0);
    check_word('1);
    for (int unsigned word = 0; word < RANDOM_WORDS; word++) begin
      check_word(DATA_WIDTH'({$urandom(), $urandom()}));
    end

    $display("secded width %0d: %0d checks passed, %0d failed", DATA_WIDTH, passed_o, failed_o);
    done_o = 1'b1;
  end

endmodule
