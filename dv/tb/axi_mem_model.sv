// Device that answers a range of the memory model in its place. Its read data is taken when the
// read address is accepted, and it sees the bytes of every write that answers OKAY.
package axi_mem_hook_pkg;

  virtual class axi_mem_hook;
    pure virtual function bit claims(logic [31:0] addr);
    pure virtual function logic [63:0] read(logic [31:0] addr, logic [2:0] size);
    pure virtual function void write(logic [31:0] addr, logic [63:0] data, logic [7:0] strb);
  endclass

endpackage

// AXI4 slave memory with random latency, backpressure, reordering and error responses.
module axi_mem_model
  import axi_mem_hook_pkg::*;
#(
    parameter int unsigned DATA_WIDTH = 64,
    parameter int unsigned ADDR_WIDTH = 32,
    parameter int unsigned ID_WIDTH   = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [    ID_WIDTH-1:0] s_axi_awid_i,
    input  logic [  ADDR_WIDTH-1:0] s_axi_awaddr_i,
    input  logic [             7:0] s_axi_awlen_i,
    input  logic [             2:0] s_axi_awsize_i,
    input  logic [             1:0] s_axi_awburst_i,
    input  logic [             3:0] s_axi_awcache_i,
    input  logic [             2:0] s_axi_awprot_i,
    input  logic                    s_axi_awvalid_i,
    output logic                    s_axi_awready_o,
    input  logic [  DATA_WIDTH-1:0] s_axi_wdata_i,
    input  logic [DATA_WIDTH/8-1:0] s_axi_wstrb_i,
    input  logic                    s_axi_wlast_i,
    input  logic                    s_axi_wvalid_i,
    output logic                    s_axi_wready_o,
    output logic [    ID_WIDTH-1:0] s_axi_bid_o,
    output logic [             1:0] s_axi_bresp_o,
    output logic                    s_axi_bvalid_o,
    input  logic                    s_axi_bready_i,
    input  logic [    ID_WIDTH-1:0] s_axi_arid_i,
    input  logic [  ADDR_WIDTH-1:0] s_axi_araddr_i,
    input  logic [             7:0] s_axi_arlen_i,
    input  logic [             2:0] s_axi_arsize_i,
    input  logic [             1:0] s_axi_arburst_i,
    input  logic [             3:0] s_axi_arcache_i,
    input  logic [             2:0] s_axi_arprot_i,
    input  logic                    s_axi_arvalid_i,
    output logic                    s_axi_arready_o,
    output logic [    ID_WIDTH-1:0] s_axi_rid_o,
    output logic [  DATA_WIDTH-1:0] s_axi_rdata_o,
    output logic [             1:0] s_axi_rresp_o,
    output logic                    s_axi_rlast_o,
    output logic                    s_axi_rvalid_o,
    input  logic                    s_axi_rready_i
);

  localparam int unsigned StrbWidth = DATA_WIDTH / 8;
  localparam int unsigned BeatShift = $clog2(StrbWidth);

  typedef logic [ADDR_WIDTH-1:0] addr_t;
  typedef logic [DATA_WIDTH-1:0] data_t;
  typedef logic [ID_WIDTH-1:0] id_t;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // ---------------------------------------------------------------------------
  // KNOBS
  // ---------------------------------------------------------------------------
  // Percentages per cycle; the test changes them at any time
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 70;
  int unsigned r_valid_pct = 80;
  int unsigned b_valid_pct = 80;
  int unsigned latency_min = 1;
  int unsigned latency_max = 12;
  int unsigned error_permille = 0;  // random SLVERR per read beat or write
  bit reorder = 1'b1;  // transactions of different IDs answer out of order
  bit interleave = 1'b1;  // read beats of different IDs interleave
  bit write_on_error = 1'b0;  // a write answered with an error still changes memory
  bit write_at_answer = 1'b0;  // written bytes change memory when the response is offered
  longint unsigned content_seed = 64'h9E37_79B9_7F4A_7C15;

  typedef struct {
    addr_t      first;
    addr_t      last;
    logic [1:0] resp;
  } error_range_t;

  error_range_t error_ranges[$];

  // ---------------------------------------------------------------------------
  // RANDOM SOURCE
  // ---------------------------------------------------------------------------
  // Own generator, so the model's choices do not shift the test's random stream
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic void set_seed(longint unsigned seed);
    rng_state = seed ^ 64'h2545_F491_4F6C_DD1D;
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned range(int unsigned low, int unsigned high);
    longint unsigned span;
    if (high <= low) return low;
    span = 64'(high - low) + 64'd1;
    return low + 32'(next_random() % span);
  endfunction

  function automatic bit chance(int unsigned pct);
    return range(0, 99) < pct;
  endfunction

  initial begin
    longint unsigned seed;
    if ($value$plusargs("axi_mem_seed=%d", seed)) begin
      set_seed(seed);
    end
  end

  // ---------------------------------------------------------------------------
  // CONTENTS
  // ---------------------------------------------------------------------------
  // Bytes never written read a hash of their address
  logic [7:0] mem_q[addr_t];

  function automatic logic [7:0] initial_byte(addr_t addr);
    longint unsigned value;
    value = (longint'(addr) + content_seed) * 64'hBF58_476D_1CE4_E5B9;
    value ^= value >> 29;
    value *= 64'h94D0_49BB_1331_11EB;
    value ^= value >> 32;
    return value[7:0];
  endfunction

  function automatic logic [7:0] read_byte(addr_t addr);
    if (mem_q.exists(addr)) return mem_q[addr];
    return initial_byte(addr);
  endfunction

  function automatic void write_byte(addr_t addr, logic [7:0] value);
    mem_q[addr] = value;
  endfunction

  function automatic logic [31:0] read_word(addr_t addr);
    return {read_byte(addr + 3), read_byte(addr + 2), read_byte(addr + 1), read_byte(addr)};
  endfunction

  function automatic void write_word(addr_t addr, logic [31:0] value);
    for (int unsigned index = 0; index < 4; index++) begin
      write_byte(addr + addr_t'(index), value[8*index+:8]);
    end
  endfunction

  function automatic data_t read_beat(addr_t addr);
    data_t value;
    addr_t base;
    base = addr_t'(addr >> BeatShift) << BeatShift;
    for (int unsigned index = 0; index < StrbWidth; index++) begin
      value[8*index+:8] = read_byte(base + addr_t'(index));
    end
    return value;
  endfunction

  function automatic void add_error_range(addr_t first, addr_t last, logic [1:0] resp);
    error_ranges.push_back('{first: first, last: last, resp: resp});
  endfunction

  function automatic void clear_error_ranges();
    error_ranges.delete();
  endfunction

  // Response of a beat: an error range it touches, else a random error
  function automatic logic [1:0] response(addr_t addr, int unsigned bytes);
    foreach (error_ranges[index]) begin
      if (addr <= error_ranges[index].last &&
          addr + addr_t'(bytes) - 1 >= error_ranges[index].first) begin
        return error_ranges[index].resp;
      end
    end
    if (error_permille != 0 && range(0, 999) < error_permille) return RespSlverr;
    return RespOkay;
  endfunction

  // ---------------------------------------------------------------------------
  // RECORDS
  // ---------------------------------------------------------------------------
  typedef struct {
    longint     cycle;
    id_t        id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } request_t;

  typedef struct {
    longint                cycle;
    id_t                   id;
    addr_t                 addr;
    logic [DATA_WIDTH-1:0] data;
    logic [StrbWidth-1:0]  strb;
    logic [1:0]            resp;
  } write_t;

  typedef struct {
    longint     cycle;
    id_t        id;
    addr_t      addr;
    logic [1:0] resp;
    logic       last;
  } beat_t;

  request_t read_log[$];  // every accepted read address
  beat_t beat_log[$];  // every read beat offered, in order
  request_t write_addr_log[$];
  write_t write_log[$];  // every completed write beat
  logic [1:0] beat_resp[addr_t];  // last response of each beat-aligned address read
  longint cycle = 0;
  int unsigned reads_accepted = 0;
  int unsigned read_beats = 0;
  int unsigned read_errors = 0;
  int unsigned writes_done = 0;
  int unsigned write_errors = 0;
  int unsigned max_reads_in_flight = 0;
  int unsigned max_writes_in_flight = 0;
  int unsigned interleaved_beats = 0;
  int unsigned reordered = 0;
  int unsigned protocol_errors = 0;
  int unsigned valid_in_reset = 0;

  function automatic void protocol_error(string message);
    protocol_errors++;
    if (protocol_errors <= 20) begin
      $display("axi_mem_model %m cycle %0d: protocol error: %s", cycle, message);
    end
  endfunction

  function automatic void clear_records();
    read_log.delete();
    beat_log.delete();
    write_addr_log.delete();
    write_log.delete();
    beat_resp.delete();
    reads_accepted = 0;
    read_beats = 0;
    read_errors = 0;
    writes_done = 0;
    write_errors = 0;
    max_reads_in_flight = 0;
    max_writes_in_flight = 0;
    interleaved_beats = 0;
    reordered = 0;
  endfunction

  // Address of beat index of a burst
  function automatic addr_t beat_addr(request_t request, int unsigned index);
    addr_t bytes;
    addr_t aligned;
    addr_t total;
    addr_t wrap_base;
    bytes   = addr_t'(1) << request.size;
    aligned = (request.addr >> request.size) << request.size;
    if (request.burst == 2'b00) return aligned;
    if (request.burst == 2'b10) begin
      total = bytes * (addr_t'(request.len) + 1);
      wrap_base = (request.addr / total) * total;
      return wrap_base + ((request.addr - wrap_base + bytes * addr_t'(index)) % total);
    end
    return aligned + bytes * addr_t'(index);
  endfunction

  function automatic void check_request(request_t request, string channel);
    int unsigned bytes;
    bytes = 1 << request.size;
    if (bytes > StrbWidth)
      protocol_error($sformatf("%s size %0d above the bus", channel, request.size));
    if (request.burst == 2'b11) protocol_error($sformatf("%s reserved burst type", channel));
    if (request.burst == 2'b10) begin
      if (!(request.len inside {8'd1, 8'd3, 8'd7, 8'd15})) begin
        protocol_error($sformatf("%s WRAP of %0d beats", channel, request.len + 1));
      end
      if (request.addr % bytes != 0) protocol_error($sformatf("%s unaligned WRAP", channel));
    end
    if (request.burst == 2'b01 && (request.addr >> 12) != (beat_addr(
            request, 32'(request.len)
        ) >> 12)) begin
      protocol_error($sformatf("%s INCR crosses 4 KB", channel));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // READS
  // ---------------------------------------------------------------------------
  typedef struct {
    request_t    request;
    longint      due;
    int unsigned beat;
    longint      order;
    bit          device;       // answered with device_data
    data_t       device_data;
  } read_t;

  axi_mem_hook hook;  // optional device in place of a range of the memory

  function automatic void set_hook(axi_mem_hook device);
    hook = device;
  endfunction

  read_t reads[$];
  longint order_count = 0;
  bit r_busy = 1'b0;  // a beat is offered
  int unsigned r_index = 0;  // transaction of the offered beat
  logic [ID_WIDTH-1:0] last_beat_id = '0;
  bit last_beat_mid = 1'b0;  // the last beat sent was not a burst's last

  // Transactions that may send their next beat
  function automatic bit read_eligible(int unsigned index);
    for (int unsigned older = 0; older < index; older++) begin
      if (reads[older].request.id == reads[index].request.id) return 1'b0;
      if (!reorder) return 1'b0;
      if (!interleave && reads[older].beat != 0) return 1'b0;
    end
    if (!interleave) begin
      foreach (reads[other]) begin
        if (other != index && reads[other].beat != 0) return 1'b0;
      end
    end
    return reads[index].due <= cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // WRITES
  // ---------------------------------------------------------------------------
  typedef struct {
    request_t    request;
    int unsigned beats;
    logic [1:0]  resp;
    longint      due;
    bit          complete;
    int unsigned serial;
  } write_txn_t;

  typedef struct {
    logic [DATA_WIDTH-1:0] data;
    logic [StrbWidth-1:0]  strb;
    logic                  last;
  } wbeat_t;

  typedef struct {
    int unsigned           serial;
    addr_t                 addr;
    logic [DATA_WIDTH-1:0] data;
    logic [StrbWidth-1:0]  strb;
  } held_beat_t;

  write_txn_t writes[$];
  wbeat_t wbeats[$];  // beats not yet matched to an address
  held_beat_t held_beats[$];  // beats that wait for their response (write_at_answer)
  int unsigned write_serial = 0;
  bit b_busy = 1'b0;
  int unsigned b_index = 0;

  function automatic void apply_beat(logic [1:0] resp, addr_t addr, logic [DATA_WIDTH-1:0] data,
                                     logic [StrbWidth-1:0] strb);
    if (resp != RespOkay && !write_on_error) return;
    if (hook != null && hook.claims(addr)) begin
      hook.write(addr, 64'(data), 8'(strb));
    end else begin
      for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
        if (strb[lane]) begin
          write_byte((addr_t'(addr >> BeatShift) << BeatShift) + addr_t'(lane), data[8*lane+:8]);
        end
      end
    end
  endfunction

  // Held beats of one write change memory in their order
  function automatic void apply_held(write_txn_t write);
    held_beat_t kept[$];
    foreach (held_beats[index]) begin
      if (held_beats[index].serial == write.serial) begin
        apply_beat(write.resp, held_beats[index].addr, held_beats[index].data,
                   held_beats[index].strb);
      end else begin
        kept.push_back(held_beats[index]);
      end
    end
    held_beats = kept;
  endfunction

  // Apply the W beats of the oldest write still missing data
  function automatic void match_write_data();
    foreach (writes[index]) begin
      if (!writes[index].complete) begin
        while (wbeats.size() != 0 && !writes[index].complete) begin
          wbeat_t wbeat;
          addr_t  addr;
          wbeat = wbeats.pop_front();
          addr  = beat_addr(writes[index].request, writes[index].beats);
          if (wbeat.last != (writes[index].beats == int'(writes[index].request.len))) begin
            protocol_error("WLAST on the wrong beat");
          end
          if (writes[index].beats == 0) begin
            writes[index].resp = response(addr, 1 << writes[index].request.size);
          end
          if (write_at_answer) begin
            held_beats.push_back('{serial: writes[index].serial, addr: addr, data: wbeat.data,
                                   strb: wbeat.strb});
          end else begin
            apply_beat(writes[index].resp, addr, wbeat.data, wbeat.strb);
          end
          write_log.push_back('{cycle: cycle, id: writes[index].request.id, addr: addr,
                              data: wbeat.data, strb: wbeat.strb, resp: writes[index].resp});
          writes[index].beats++;
          if (writes[index].beats > int'(writes[index].request.len)) begin
            writes[index].complete = 1'b1;
            writes[index].due = cycle + longint'(range(latency_min, latency_max));
          end
        end
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CHANNELS
  // ---------------------------------------------------------------------------
  logic ar_seen_q = 1'b0;  // the last cycle had arvalid without arready
  logic aw_seen_q = 1'b0;
  logic w_seen_q = 1'b0;
  logic [ADDR_WIDTH+ID_WIDTH+19:0] ar_payload_q;
  logic [ADDR_WIDTH+ID_WIDTH+19:0] aw_payload_q;
  logic [DATA_WIDTH+StrbWidth:0] w_payload_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      wbeats.delete();
      held_beats.delete();
      r_busy = 1'b0;
      b_busy = 1'b0;
      last_beat_mid = 1'b0;
      ar_seen_q <= 1'b0;
      aw_seen_q <= 1'b0;
      w_seen_q <= 1'b0;
      s_axi_arready_o <= 1'b0;
      s_axi_awready_o <= 1'b0;
      s_axi_wready_o <= 1'b0;
      s_axi_rvalid_o <= 1'b0;
      s_axi_bvalid_o <= 1'b0;
      s_axi_rid_o <= '0;
      s_axi_rdata_o <= '0;
      s_axi_rresp_o <= '0;
      s_axi_rlast_o <= 1'b0;
      s_axi_bid_o <= '0;
      s_axi_bresp_o <= '0;
    end else begin
      logic [ADDR_WIDTH+ID_WIDTH+19:0] ar_payload;
      logic [ADDR_WIDTH+ID_WIDTH+19:0] aw_payload;
      logic [DATA_WIDTH+StrbWidth:0] w_payload;
      int unsigned writes_in_flight;

      cycle++;

      // PAYLOAD HOLD
      ar_payload = {
        s_axi_arid_i,
        s_axi_araddr_i,
        s_axi_arlen_i,
        s_axi_arsize_i,
        s_axi_arburst_i,
        s_axi_arcache_i,
        s_axi_arprot_i
      };
      aw_payload = {
        s_axi_awid_i,
        s_axi_awaddr_i,
        s_axi_awlen_i,
        s_axi_awsize_i,
        s_axi_awburst_i,
        s_axi_awcache_i,
        s_axi_awprot_i
      };
      w_payload = {s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i};
      if (ar_seen_q && (!s_axi_arvalid_i || ar_payload != ar_payload_q)) begin
        protocol_error("AR dropped or changed before its handshake");
      end
      if (aw_seen_q && (!s_axi_awvalid_i || aw_payload != aw_payload_q)) begin
        protocol_error("AW dropped or changed before its handshake");
      end
      if (w_seen_q && (!s_axi_wvalid_i || w_payload != w_payload_q)) begin
        protocol_error("W dropped or changed before its handshake");
      end
      ar_seen_q <= s_axi_arvalid_i && !s_axi_arready_o;
      aw_seen_q <= s_axi_awvalid_i && !s_axi_awready_o;
      w_seen_q <= s_axi_wvalid_i && !s_axi_wready_o;
      ar_payload_q <= ar_payload;
      aw_payload_q <= aw_payload;
      w_payload_q <= w_payload;
      if ($isunknown(
              {s_axi_arvalid_i, s_axi_awvalid_i, s_axi_wvalid_i, s_axi_rready_i, s_axi_bready_i}
          )) begin
        protocol_error("unknown valid or ready");
      end

      // READ ADDRESS
      if (s_axi_arvalid_i && s_axi_arready_o) begin
        request_t request;
        request = '{
            cycle: cycle,
            id: s_axi_arid_i,
            addr: s_axi_araddr_i,
            len: s_axi_arlen_i,
            size: s_axi_arsize_i,
            burst: s_axi_arburst_i,
            cache: s_axi_arcache_i,
            prot: s_axi_arprot_i
        };
        check_request(request, "AR");
        read_log.push_back(request);
        reads.push_back('{request: request,
                        due: cycle + longint'(range(latency_min, latency_max)), beat: 0,
                        order: order_count++, device: 1'b0, device_data: '0});
        if (hook != null && hook.claims(request.addr)) begin
          reads[reads.size()-1].device = 1'b1;
          reads[reads.size()-1].device_data = data_t'(hook.read(request.addr, request.size));
        end
        reads_accepted++;
        if (reads.size() > max_reads_in_flight) max_reads_in_flight = reads.size();
      end

      // READ DATA
      if (r_busy && s_axi_rready_i) begin
        r_busy = 1'b0;
        read_beats++;
        reads[r_index].beat = reads[r_index].beat + 1;
        if (reads[r_index].beat > int'(reads[r_index].request.len)) begin
          reads.delete(r_index);
        end
      end
      if (!r_busy && chance(r_valid_pct)) begin
        int unsigned candidates[$];
        candidates.delete();
        foreach (reads[index]) begin
          if (read_eligible(index)) candidates.push_back(index);
        end
        if (candidates.size() != 0) begin
          read_t read;
          addr_t addr;
          logic [1:0] resp;
          r_index = candidates[range(0, candidates.size()-1)];
          read = reads[r_index];
          addr = beat_addr(read.request, read.beat);
          resp = response(addr, 1 << read.request.size);
          if (read.beat == 0 && r_index != 0) reordered++;
          if (last_beat_mid && read.request.id != last_beat_id) interleaved_beats++;
          last_beat_id = read.request.id;
          last_beat_mid = read.beat != int'(read.request.len);
          beat_resp[addr_t'(addr>>BeatShift)<<BeatShift] = resp;
          beat_log.push_back('{cycle: cycle, id: read.request.id, addr: addr, resp: resp,
                             last: read.beat == int'(read.request.len)});
          if (resp != RespOkay) read_errors++;
          r_busy = 1'b1;
          s_axi_rid_o <= read.request.id;
          s_axi_rdata_o <= (read.device ? read.device_data : read_beat(
              addr
          )) ^ (resp == RespOkay ? '0 : {(DATA_WIDTH / 64) {next_random()}});
          s_axi_rresp_o <= resp;
          s_axi_rlast_o <= read.beat == int'(read.request.len);
        end
      end
      s_axi_rvalid_o <= r_busy;

      // WRITE ADDRESS AND DATA
      if (s_axi_awvalid_i && s_axi_awready_o) begin
        request_t request;
        request = '{
            cycle: cycle,
            id: s_axi_awid_i,
            addr: s_axi_awaddr_i,
            len: s_axi_awlen_i,
            size: s_axi_awsize_i,
            burst: s_axi_awburst_i,
            cache: s_axi_awcache_i,
            prot: s_axi_awprot_i
        };
        check_request(request, "AW");
        write_addr_log.push_back(request);
        writes.push_back('{request: request, beats: 0, resp: RespOkay, due: 0, complete: 0,
                           serial: write_serial});
        write_serial++;
      end
      if (s_axi_wvalid_i && s_axi_wready_o) begin
        wbeats.push_back('{data: s_axi_wdata_i, strb: s_axi_wstrb_i, last: s_axi_wlast_i});
      end
      match_write_data();
      writes_in_flight = writes.size();
      if (writes_in_flight > max_writes_in_flight) max_writes_in_flight = writes_in_flight;

      // WRITE RESPONSE
      if (b_busy && s_axi_bready_i) begin
        b_busy = 1'b0;
        writes_done++;
        if (writes[b_index].resp != RespOkay) write_errors++;
        writes.delete(b_index);
      end
      if (!b_busy && chance(b_valid_pct)) begin
        int unsigned candidates[$];
        candidates.delete();
        foreach (writes[index]) begin
          bit eligible;
          eligible = writes[index].complete && writes[index].due <= cycle;
          for (int unsigned older = 0; older < index; older++) begin
            if (!reorder || writes[older].request.id == writes[index].request.id) eligible = 0;
          end
          if (eligible) candidates.push_back(index);
        end
        if (candidates.size() != 0) begin
          b_index = candidates[range(0, candidates.size()-1)];
          b_busy  = 1'b1;
          apply_held(writes[b_index]);
          s_axi_bid_o   <= writes[b_index].request.id;
          s_axi_bresp_o <= writes[b_index].resp;
        end
      end
      s_axi_bvalid_o  <= b_busy;

      // READY
      s_axi_arready_o <= chance(ar_ready_pct);
      s_axi_awready_o <= chance(aw_ready_pct);
      s_axi_wready_o  <= chance(w_ready_pct);
    end
  end

  // No valid of the master while reset is asserted
  always @(posedge clk_i) begin
    if (!rst_ni && (s_axi_arvalid_i || s_axi_awvalid_i || s_axi_wvalid_i)) begin
      valid_in_reset++;
    end
  end

endmodule
