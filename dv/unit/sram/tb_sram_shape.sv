// Random traffic on one RAM shape against a shadow copy.
module tb_sram_shape #(
    parameter int unsigned DEPTH      = 16,
    parameter int unsigned WIDTH      = 8,
    parameter int unsigned OPERATIONS = 20000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  logic [    WIDTH-1:0] shadow         [DEPTH];
  logic                 known          [DEPTH];
  logic [    WIDTH-1:0] expected;
  logic                 expected_known;

  hii_sram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .ram_rst_ni(1'b1),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int unsigned base = 0; base < WIDTH; base += 32) begin
      value = WIDTH'({value, $urandom()});
    end
    return value;
  endfunction

  // Half the traffic goes to both ends of the array, so words are read back soon
  function automatic logic [AddrWidth-1:0] random_addr();
    int unsigned pick;
    pick = $urandom_range(0, 3);
    if (pick == 0) begin
      return AddrWidth'($urandom_range(0, 15) % DEPTH);
    end else if (pick == 1) begin
      return AddrWidth'(DEPTH - 1 - ($urandom_range(0, 15) % DEPTH));
    end
    return AddrWidth'($urandom_range(0, DEPTH - 1));
  endfunction

  task automatic expect_true(logic condition, string what);
    if (condition) begin
      passed_o++;
    end else begin
      failed_o++;
      if (failed_o <= 10) begin
        $display("ERROR: %0d x %0d: %s", DEPTH, WIDTH, what);
      end
    end
  endtask

  // Effects of the operation issued before the last rising edge
  task automatic retire();
    if (req && !we) begin
      expected = shadow[addr];
      expected_known = known[addr];
    end
    if (req && we) begin
      shadow[addr] = wdata;
      known[addr]  = 1'b1;
    end
    if (expected_known) begin
      expect_true(rdata == expected, $sformatf("read data %h, expected %h", rdata, expected));
    end
  endtask

  task automatic issue(logic request, logic write, logic [AddrWidth-1:0] address,
                       logic [WIDTH-1:0] value);
    req   = request;
    we    = write;
    addr  = address;
    wdata = value;
  endtask

  task automatic cycle();
    @(negedge clk_i);
    retire();
  endtask

`ifndef HII_SRAM_MACRO
  // BACKDOOR
  task automatic backdoor();
    logic [AddrWidth-1:0] address;
    logic [WIDTH-1:0] value;
    int unsigned bit_index;

    address = random_addr();
    case ($urandom_range(
        0, 2
    ))
      0: begin
        value = random_word();
        u_ram.poke(address, value);
        shadow[address] = value;
        expect_true(u_ram.peek(address) == value, "peek after poke");
      end
      1: begin
        bit_index = $urandom_range(0, WIDTH - 1);
        u_ram.flip_bit(address, bit_index);
        shadow[address][bit_index] = ~shadow[address][bit_index];
        expect_true(u_ram.peek(address) == shadow[address], "peek after flip_bit");
      end
      default: begin
        expect_true(u_ram.peek(address) == shadow[address], "peek");
      end
    endcase
  endtask
`endif

  initial begin
    int unsigned nonzero;
    logic [AddrWidth-1:0] address;
    logic [WIDTH-1:0] value;

    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    expected = '0;
    expected_known = 1'b0;
    issue(1'b0, 1'b0, '0, '0);

`ifndef HII_SRAM_MACRO
    // Start from the random contents of the model
    nonzero = 0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      shadow[index] = u_ram.peek(AddrWidth'(index));
      known[index]  = 1'b1;
      if (shadow[index] != '0) nonzero++;
    end
    expect_true(nonzero > DEPTH / 2, "random start contents");
`else
    nonzero = 0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      known[index] = 1'b0;
    end
`endif

    cycle();

    // Every word written and read back once
    for (int unsigned index = 0; index < DEPTH; index++) begin
      issue(1'b1, 1'b1, AddrWidth'(index), random_word());
      cycle();
    end
    for (int unsigned index = 0; index < DEPTH; index++) begin
      issue(1'b1, 1'b0, AddrWidth'(index), random_word());
      cycle();
    end

    // Read data holds over idle cycles and writes, also to the word just read
    address = random_addr();
    issue(1'b1, 1'b0, address, '0);
    cycle();
    value = rdata;
    issue(1'b1, 1'b1, address, ~value);
    cycle();
    expect_true(rdata == value, "read data held over a write to the same word");
    issue(1'b0, 1'b0, '0, '0);
    repeat (3) cycle();
    expect_true(rdata == value, "read data held over idle cycles");

    // Random traffic
    for (int unsigned operation = 0; operation < OPERATIONS; operation++) begin
      case ($urandom_range(
          0, 9
      ))
        0, 1: issue(1'b0, $urandom_range(0, 1) == 1, random_addr(), random_word());
        2, 3, 4, 5: issue(1'b1, 1'b0, random_addr(), random_word());
        default: issue(1'b1, 1'b1, random_addr(), random_word());
      endcase
      cycle();
`ifndef HII_SRAM_MACRO
      if ($urandom_range(0, 49) == 0) begin
        issue(1'b0, 1'b0, '0, '0);
        cycle();
        backdoor();
        address = random_addr();
        issue(1'b1, 1'b0, address, '0);
        cycle();
      end
`endif
    end

    issue(1'b0, 1'b0, '0, '0);
    cycle();
    $display("sram %0d x %0d: %0d checks passed, %0d failed", DEPTH, WIDTH, passed_o, failed_o);
    done_o = 1'b1;
  end

endmodule
