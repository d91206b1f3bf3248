// FIFO devices at single words of the external data window, each read popping one element.
package xmem_fifo_pkg;

  localparam int unsigned MaxLost = 32;

  typedef struct {
    logic [31:0]        addr;          // AXI byte address of the 4-byte word
    int unsigned        expect_reads;  // reads on the bus that the program must make
    logic [MaxLost-1:0] lost;          // elements read for nothing, which no retired load takes
  } fifo_spec_t;

  // The bus instance pops one element per read. The model instance serves the reference model
  // and passes over the lost elements, so a load that is given the wrong read shows as a value.
  class xmem_fifo;
    fifo_spec_t  specs      [$];
    int unsigned next       [$];
    int unsigned loads      [$];  // loads served
    int unsigned saved_next [$];
    int unsigned saved_loads[$];
    bit          model_side;

    function new(bit model_side_i);
      model_side = model_side_i;
    endfunction

    // ADDR:READS:LOST,... in hexadecimal, LOST a mask of element indices
    function bit configure(string value);
      int start;
      fifo_spec_t spec;
      start = 0;
      for (int i = 0; i <= value.len(); i++) begin
        if (i == value.len() || value[i] == ",") begin
          if ($sscanf(
                  value.substr(start, i - 1), "%h:%h:%h", spec.addr, spec.expect_reads, spec.lost
              ) != 3)
            return 0;
          if (spec.addr[1:0] != 2'b00) return 0;
          specs.push_back(spec);
          next.push_back(0);
          loads.push_back(0);
          start = i + 1;
        end
      end
      return 1;
    endfunction

    function int find(logic [31:0] addr);
      foreach (specs[f]) if (specs[f].addr == (addr & ~32'd3)) return f;
      return -1;
    endfunction

    function bit claims(logic [31:0] addr);
      return find(addr) >= 0;
    endfunction

    static function logic [31:0] element(int unsigned fifo, int unsigned index);
      logic [15:0] low;
      low = {4'(fifo + 1), 4'h0, 8'(index)};
      return {~low, low};
    endfunction

    function logic [31:0] load(logic [31:0] addr, bit wide);
      int f;
      logic [31:0] value;
      f = find(addr);
      if (model_side) while (next[f] < MaxLost && specs[f].lost[next[f]]) next[f]++;
      value = element(f, next[f]);
      next[f]++;
      loads[f]++;
      if (wide) return value;
      return addr[1] ? {16'h0000, value[31:16]} : {16'h0000, value[15:0]};
    endfunction

    function void checkpoint();
      saved_next  = next;
      saved_loads = loads;
    endfunction

    function void rollback();
      next  = saved_next;
      loads = saved_loads;
    endfunction

    // Empty when the bus read every FIFO as often as the program gives and the model's loads
    // and the lost elements account for every read
    function string verdict(xmem_fifo model);
      string why;
      why = "";
      foreach (specs[f]) begin
        int unsigned lost;
        lost = $countones(specs[f].lost);
        $display("xmem FIFO %08h: %0d reads on the bus (%0d expected), %0d loads, %0d lost",
                 specs[f].addr, next[f], specs[f].expect_reads, model.loads[f], lost);
        if (why != "") continue;
        if (next[f] != specs[f].expect_reads)
          why = $sformatf(
              "FIFO at %08h read %0d times on the bus, the program expects %0d",
              specs[f].addr,
              next[f],
              specs[f].expect_reads
          );
        else if (model.loads[f] + lost != next[f])
          why = $sformatf(
              "FIFO at %08h: %0d loads retired and %0d elements lost for %0d reads",
              specs[f].addr,
              model.loads[f],
              lost,
              next[f]
          );
      end
      return why;
    endfunction
  endclass

endpackage
