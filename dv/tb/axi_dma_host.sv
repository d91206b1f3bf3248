// AXI4 master model of the system DMA engine, driving a slave port of the complex.
module axi_dma_host #(
    parameter int unsigned DATA_WIDTH = 32,
    parameter int unsigned ID_WIDTH   = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    output logic [    ID_WIDTH-1:0] awid_o,
    output logic [            31:0] awaddr_o,
    output logic [             7:0] awlen_o,
    output logic [             2:0] awsize_o,
    output logic [             1:0] awburst_o,
    output logic [             3:0] awcache_o,
    output logic [             2:0] awprot_o,
    output logic                    awvalid_o,
    input  logic                    awready_i,
    output logic [  DATA_WIDTH-1:0] wdata_o,
    output logic [DATA_WIDTH/8-1:0] wstrb_o,
    output logic                    wlast_o,
    output logic                    wvalid_o,
    input  logic                    wready_i,
    input  logic [    ID_WIDTH-1:0] bid_i,
    input  logic [             1:0] bresp_i,
    input  logic                    bvalid_i,
    output logic                    bready_o,
    output logic [    ID_WIDTH-1:0] arid_o,
    output logic [            31:0] araddr_o,
    output logic [             7:0] arlen_o,
    output logic [             2:0] arsize_o,
    output logic [             1:0] arburst_o,
    output logic [             3:0] arcache_o,
    output logic [             2:0] arprot_o,
    output logic                    arvalid_o,
    input  logic                    arready_i,
    input  logic [    ID_WIDTH-1:0] rid_i,
    input  logic [  DATA_WIDTH-1:0] rdata_i,
    input  logic [             1:0] rresp_i,
    input  logic                    rlast_i,
    input  logic                    rvalid_i,
    output logic                    rready_o
);

  localparam int unsigned StrbWidth = DATA_WIDTH / 8;
  localparam int unsigned Ids = 2 ** ID_WIDTH;

  typedef logic [DATA_WIDTH-1:0] data_t;
  typedef logic [StrbWidth-1:0] strb_t;
  typedef logic [ID_WIDTH-1:0] id_t;

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // ---------------------------------------------------------------------------
  // TRANSFERS
  // ---------------------------------------------------------------------------
  class dma_xfer;
    bit write;
    id_t id;
    logic [31:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    data_t data[$];  // write data, or read data as it arrives
    strb_t strb[$];
    logic [1:0] resp[$];  // one per read beat, one for a write
    bit aw_sent;
    bit done;
    bit aborted;  // cut off by rst_ni
    longint unsigned start;
    longint unsigned finish;
  endclass

  // Traffic shape, changed with configure()
  int unsigned gap_percent = 30;  // chance that a new valid waits
  int unsigned max_gap = 4;  // cycles of such a wait
  int unsigned stall_percent = 30;  // chance that bready or rready is low in a cycle
  bit w_before_aw = 1'b1;  // W beats may lead their AW

  dma_xfer aw_queue[$];
  dma_xfer w_queue[$];
  dma_xfer ar_queue[$];
  dma_xfer b_waiting[Ids][$];
  dma_xfer r_waiting[Ids][$];
  int unsigned w_beat;
  int unsigned aw_gap;
  int unsigned w_gap;
  int unsigned ar_gap;

  dma_xfer by_tag[int unsigned];
  int unsigned next_tag = 1;
  longint unsigned cycle;
  int unsigned rng_state = 32'h2545_F491;
  std::semaphore word_lock = new(1);
  int unsigned transfers_done;
  int unsigned transfers_aborted;

  // handshakes of the coming clock edge, sampled just before it
  bit aw_fire;
  bit w_fire;
  bit b_fire;
  bit ar_fire;
  bit r_fire;
  id_t b_id;
  logic [1:0] b_resp;
  id_t r_id;
  data_t r_data;
  logic [1:0] r_resp;
  bit r_last;

  // ---------------------------------------------------------------------------
  // RANDOM NUMBERS
  // ---------------------------------------------------------------------------
  // Own xorshift generator, so that traffic depends on the seed alone
  function automatic int unsigned next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    if (limit == 0) return 0;
    return next_random() % limit;
  endfunction

  function automatic void set_seed(int unsigned seed);
    rng_state = seed * 32'h9E37_79B9 + 32'h6A09_E667;
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic void configure(int unsigned gap_percent_i, int unsigned max_gap_i,
                                    int unsigned stall_percent_i, bit w_before_aw_i);
    gap_percent = gap_percent_i;
    max_gap = max_gap_i;
    stall_percent = stall_percent_i;
    w_before_aw = w_before_aw_i;
  endfunction

  function automatic int unsigned new_gap();
    if (max_gap == 0 || random_below(100) >= gap_percent) return 0;
    return 1 + random_below(max_gap);
  endfunction

  // ---------------------------------------------------------------------------
  // CALLER TASKS
  // ---------------------------------------------------------------------------
  function automatic dma_xfer make_xfer(bit write, id_t id, logic [31:0] addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst);
    /*verilator no_inline_task*/
    dma_xfer xfer;
    xfer = new();
    xfer.write = write;
    xfer.id = id;
    xfer.addr = addr;
    xfer.len = len;
    xfer.size = size;
    xfer.burst = burst;
    return xfer;
  endfunction

  // Queues a transfer; it runs alongside every other queued one
  function automatic void submit(dma_xfer xfer);
    xfer.start = cycle;
    if (xfer.write) begin
      aw_queue.push_back(xfer);
      w_queue.push_back(xfer);
    end else begin
      ar_queue.push_back(xfer);
    end
  endfunction

  // Transfers started without waiting are known to callers by a tag
  function automatic int unsigned start_write(id_t id, logic [31:0] addr, logic [2:0] size,
                                              logic [1:0] burst, data_t data[$], strb_t strb[$]);
    dma_xfer xfer;
    xfer = make_xfer(1'b1, id, addr, 8'(data.size() - 1), size, burst);
    xfer.data = data;
    xfer.strb = strb;
    submit(xfer);
    by_tag[next_tag] = xfer;
    return next_tag++;
  endfunction

  function automatic int unsigned start_read(id_t id, logic [31:0] addr, logic [7:0] len,
                                             logic [2:0] size, logic [1:0] burst);
    dma_xfer xfer;
    xfer = make_xfer(1'b0, id, addr, len, size, burst);
    submit(xfer);
    by_tag[next_tag] = xfer;
    return next_tag++;
  endfunction

  task automatic wait_tag(int unsigned tag);
    wait (by_tag[tag].done);
  endtask

  function automatic bit tag_aborted(int unsigned tag);
    return by_tag[tag].aborted;
  endfunction

  // Responses received: one for a write, one per beat for a read
  function automatic int unsigned tag_responses(int unsigned tag);
    return by_tag[tag].resp.size();
  endfunction

  function automatic logic [1:0] tag_resp(int unsigned tag, int unsigned beat);
    return by_tag[tag].resp[beat];
  endfunction

  function automatic data_t tag_data(int unsigned tag, int unsigned beat);
    return by_tag[tag].data[beat];
  endfunction

  // Cycles from the call to the last response
  function automatic longint unsigned tag_cycles(int unsigned tag);
    return by_tag[tag].finish - by_tag[tag].start;
  endfunction

  task automatic wait_done(dma_xfer xfer);
    wait (xfer.done);
  endtask

  // One burst of data.size() beats; resp is the write response
  task automatic write_burst(input id_t id, input logic [31:0] addr, input logic [2:0] size,
                             input logic [1:0] burst, input data_t data[$], input strb_t strb[$],
                             output logic [1:0] resp, output bit aborted);
    dma_xfer xfer;
    xfer = make_xfer(1'b1, id, addr, 8'(data.size() - 1), size, burst);
    xfer.data = data;
    xfer.strb = strb;
    submit(xfer);
    wait_done(xfer);
    aborted = xfer.aborted;
    resp = aborted ? RespSlvErr : xfer.resp[0];
  endtask

  task automatic read_burst(input id_t id, input logic [31:0] addr, input logic [7:0] len,
                            input logic [2:0] size, input logic [1:0] burst, output data_t data[$],
                            output logic [1:0] resp[$], output bit aborted);
    dma_xfer xfer;
    xfer = make_xfer(1'b0, id, addr, len, size, burst);
    submit(xfer);
    wait_done(xfer);
    data = xfer.data;
    resp = xfer.resp;
    aborted = xfer.aborted;
  endtask

  // Single 32-bit beats; a transfer cut off by rst_ni returns SLVERR and zero data
  task automatic read32(input logic [31:0] addr, output logic [31:0] data, output logic [1:0] resp);
    dma_xfer xfer;
    word_lock.get();
    xfer = make_xfer(1'b0, '0, addr, 8'd0, 3'd2, BurstIncr);
    submit(xfer);
    wait_done(xfer);
    data = xfer.aborted ? 32'h0 : 32'(xfer.data[0]);
    resp = xfer.aborted ? RespSlvErr : xfer.resp[0];
    word_lock.put();
  endtask

  task automatic write32(input logic [31:0] addr, input logic [31:0] data, input logic [3:0] strb,
                         output logic [1:0] resp);
    dma_xfer xfer;
    word_lock.get();
    xfer = make_xfer(1'b1, '0, addr, 8'd0, 3'd2, BurstIncr);
    xfer.data.push_back(data_t'(data));
    xfer.strb.push_back(strb_t'(strb));
    submit(xfer);
    wait_done(xfer);
    resp = xfer.aborted ? RespSlvErr : xfer.resp[0];
    word_lock.put();
  endtask

  function automatic bit idle();
    int unsigned waiting;
    waiting = 0;
    for (int unsigned id = 0; id < Ids; id++)
    waiting += b_waiting[id].size() + r_waiting[id].size();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 && waiting == 0;
  endfunction

  task automatic wait_idle();
    while (!idle()) @(negedge clk_i);
  endtask

  // ---------------------------------------------------------------------------
  // CHANNELS
  // ---------------------------------------------------------------------------
  function automatic void finish(dma_xfer xfer, bit aborted);
    xfer.aborted = aborted;
    xfer.finish = cycle;
    xfer.done = 1'b1;
    if (aborted) transfers_aborted++;
    else transfers_done++;
  endfunction

  function automatic void idle_outputs();
    awvalid_o = 1'b0;
    wvalid_o  = 1'b0;
    arvalid_o = 1'b0;
    bready_o  = 1'b0;
    rready_o  = 1'b0;
  endfunction

  // The falling edge of rst_ni ends every transfer in flight; the slave forgets them too
  function automatic void abort_all();
    foreach (aw_queue[i]) if (!aw_queue[i].done) finish(aw_queue[i], 1'b1);
    foreach (w_queue[i]) if (!w_queue[i].done) finish(w_queue[i], 1'b1);
    foreach (ar_queue[i]) finish(ar_queue[i], 1'b1);
    for (int unsigned id = 0; id < Ids; id++) begin
      foreach (b_waiting[id][i]) if (!b_waiting[id][i].done) finish(b_waiting[id][i], 1'b1);
      foreach (r_waiting[id][i]) finish(r_waiting[id][i], 1'b1);
      b_waiting[id].delete();
      r_waiting[id].delete();
    end
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    w_beat  = 0;
    aw_fire = 1'b0;
    w_fire  = 1'b0;
    b_fire  = 1'b0;
    ar_fire = 1'b0;
    r_fire  = 1'b0;
  endfunction

  // Effects of the handshakes of the last clock edge
  function automatic void retire();
    dma_xfer xfer;
    if (aw_fire) begin
      xfer = aw_queue.pop_front();
      xfer.aw_sent = 1'b1;
      b_waiting[xfer.id].push_back(xfer);
      awvalid_o = 1'b0;
      aw_gap = new_gap();
    end
    if (w_fire) begin
      wvalid_o = 1'b0;
      w_gap = new_gap();
      if (w_beat == int'(w_queue[0].len)) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
    if (b_fire) begin
      if (b_waiting[b_id].size() == 0) begin
        $error("axi_dma_host: write response with ID %0d and no write waiting", b_id);
      end else begin
        xfer = b_waiting[b_id].pop_front();
        xfer.resp.push_back(b_resp);
        finish(xfer, 1'b0);
      end
    end
    if (ar_fire) begin
      xfer = ar_queue.pop_front();
      r_waiting[xfer.id].push_back(xfer);
      arvalid_o = 1'b0;
      ar_gap = new_gap();
    end
    if (r_fire) begin
      if (r_waiting[r_id].size() == 0) begin
        $error("axi_dma_host: read data with ID %0d and no read waiting", r_id);
      end else begin
        xfer = r_waiting[r_id][0];
        xfer.data.push_back(r_data);
        xfer.resp.push_back(r_resp);
        if (r_last || xfer.data.size() == int'(xfer.len) + 1) begin
          void'(r_waiting[r_id].pop_front());
          finish(xfer, 1'b0);
        end
      end
    end
  endfunction

  function automatic void drive();
    dma_xfer xfer;
    if (!awvalid_o && aw_queue.size() != 0) begin
      if (aw_gap != 0) begin
        aw_gap--;
      end else begin
        xfer = aw_queue[0];
        awid_o = xfer.id;
        awaddr_o = xfer.addr;
        awlen_o = xfer.len;
        awsize_o = xfer.size;
        awburst_o = xfer.burst;
        awcache_o = 4'b0000;
        awprot_o = 3'b000;
        awvalid_o = 1'b1;
      end
    end

    if (!wvalid_o && w_queue.size() != 0 && (w_before_aw || w_queue[0].aw_sent)) begin
      if (w_gap != 0) begin
        w_gap--;
      end else begin
        xfer = w_queue[0];
        wdata_o = xfer.data[w_beat];
        wstrb_o = xfer.strb[w_beat];
        wlast_o = w_beat == int'(xfer.len);
        wvalid_o = 1'b1;
      end
    end

    if (!arvalid_o && ar_queue.size() != 0) begin
      if (ar_gap != 0) begin
        ar_gap--;
      end else begin
        xfer = ar_queue[0];
        arid_o = xfer.id;
        araddr_o = xfer.addr;
        arlen_o = xfer.len;
        arsize_o = xfer.size;
        arburst_o = xfer.burst;
        arcache_o = 4'b0000;
        arprot_o = 3'b000;
        arvalid_o = 1'b1;
      end
    end

    bready_o = random_below(100) >= stall_percent;
    rready_o = random_below(100) >= stall_percent;
  endfunction

  function automatic void sample ();
    aw_fire = awvalid_o && awready_i;
    w_fire  = wvalid_o && wready_i;
    ar_fire = arvalid_o && arready_i;
    b_fire  = bvalid_i && bready_o;
    r_fire  = rvalid_i && rready_o;
    b_id    = bid_i;
    b_resp  = bresp_i;
    r_id    = rid_i;
    r_data  = rdata_i;
    r_resp  = rresp_i;
    r_last  = rlast_i;
  endfunction

  // Outputs change at the falling edge and handshakes are sampled one step later, so both sides
  // see stable values at the rising edge.
  initial begin
    cycle = 0;
    transfers_done = 0;
    transfers_aborted = 0;
    w_beat = 0;
    aw_gap = 0;
    w_gap = 0;
    ar_gap = 0;
    awid_o = '0;
    awaddr_o = '0;
    awlen_o = '0;
    awsize_o = '0;
    awburst_o = BurstFixed;
    awcache_o = '0;
    awprot_o = '0;
    wdata_o = '0;
    wstrb_o = '0;
    wlast_o = 1'b0;
    arid_o = '0;
    araddr_o = '0;
    arlen_o = '0;
    arsize_o = '0;
    arburst_o = BurstFixed;
    arcache_o = '0;
    arprot_o = '0;
    idle_outputs();
    abort_all();
    forever begin
      @(negedge clk_i);
      cycle++;
      if (!rst_ni) begin
        idle_outputs();
      end else begin
        retire();
        drive();
      end
      #1;
      if (rst_ni) sample ();
    end
  end

  // Transfers queued while rst_ni is low wait for its release and start in the first cycle
  always @(negedge rst_ni) begin
    abort_all();
    idle_outputs();
  end

endmodule
