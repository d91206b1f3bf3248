// Protocol assertions for one AXI4 port, observed from outside.
module axi_checker #(
    parameter int unsigned DATA_WIDTH = 32,
    parameter int unsigned ID_WIDTH = 4,
    parameter bit DESIGN_IS_SLAVE = 1'b1,  // which side is the design under test
    parameter bit IN_ORDER = 1'b1,  // responses in request order per direction, whatever the ID
    parameter int unsigned MAX_PENDING = 64,  // transactions the checker can follow
    parameter string NAME = "axi"
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [    ID_WIDTH-1:0] awid_i,
    input logic [            31:0] awaddr_i,
    input logic [             7:0] awlen_i,
    input logic [             2:0] awsize_i,
    input logic [             1:0] awburst_i,
    input logic [             3:0] awcache_i,
    input logic [             2:0] awprot_i,
    input logic                    awvalid_i,
    input logic                    awready_i,
    input logic [  DATA_WIDTH-1:0] wdata_i,
    input logic [DATA_WIDTH/8-1:0] wstrb_i,
    input logic                    wlast_i,
    input logic                    wvalid_i,
    input logic                    wready_i,
    input logic [    ID_WIDTH-1:0] bid_i,
    input logic [             1:0] bresp_i,
    input logic                    bvalid_i,
    input logic                    bready_i,
    input logic [    ID_WIDTH-1:0] arid_i,
    input logic [            31:0] araddr_i,
    input logic [             7:0] arlen_i,
    input logic [             2:0] arsize_i,
    input logic [             1:0] arburst_i,
    input logic [             3:0] arcache_i,
    input logic [             2:0] arprot_i,
    input logic                    arvalid_i,
    input logic                    arready_i,
    input logic [    ID_WIDTH-1:0] rid_i,
    input logic [  DATA_WIDTH-1:0] rdata_i,
    input logic [             1:0] rresp_i,
    input logic                    rlast_i,
    input logic                    rvalid_i,
    input logic                    rready_i
);

  localparam int unsigned Ids = 2 ** ID_WIDTH;
  localparam int unsigned SlotBits = $clog2(MAX_PENDING);
  localparam int unsigned CountBits = 32;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [ID_WIDTH-1:0] id_t;
  typedef logic [8:0] beats_t;  // 1 to 256

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid_i && awready_i;
  assign w_fire  = wvalid_i && wready_i;
  assign b_fire  = bvalid_i && bready_i;
  assign ar_fire = arvalid_i && arready_i;
  assign r_fire  = rvalid_i && rready_i;

  // ---------------------------------------------------------------------------
  // WRITE TRACKING
  // ---------------------------------------------------------------------------
  // Writes are numbered in AW order. W bursts follow the same order and can lead their AW.
  count_t aw_total_q;  // AW handshakes since reset
  count_t w_total_q;  // finished W bursts
  count_t b_total_q;  // write responses
  beats_t w_count_q;  // beats of the W burst in progress
  id_t aw_id_q[MAX_PENDING];
  beats_t aw_beats_q[MAX_PENDING];
  beats_t w_beats_q[MAX_PENDING];  // lengths of W bursts that ended before their AW
  count_t b_ready_q[Ids];  // writes with AW and W done and no response, per ID

  count_t complete;  // writes with both AW and W burst done
  logic w_len_known;
  beats_t w_len;
  logic b_expected_known;
  id_t b_expected_id;

  assign complete = (aw_total_q < w_total_q) ? aw_total_q : w_total_q;

  always_comb begin
    w_len_known = 1'b0;
    w_len = '0;
    if (aw_total_q > w_total_q) begin
      w_len_known = 1'b1;
      w_len = aw_beats_q[slot_t'(w_total_q)];
    end else if (aw_fire && aw_total_q == w_total_q) begin
      w_len_known = 1'b1;
      w_len = beats_t'(awlen_i) + beats_t'(1);
    end
  end

  always_comb begin
    b_expected_known = complete > b_total_q;
    b_expected_id = aw_id_q[slot_t'(b_total_q)];
  end

  // one write at most becomes complete per edge
  count_t aw_total_d;
  count_t w_total_d;
  count_t complete_d;
  id_t completing_id;
  count_t b_ready_d[Ids];

  always_comb begin
    aw_total_d = aw_total_q + count_t'(aw_fire);
    w_total_d = w_total_q + count_t'(w_fire && wlast_i);
    complete_d = (aw_total_d < w_total_d) ? aw_total_d : w_total_d;
    completing_id = (complete == aw_total_q) ? awid_i : aw_id_q[slot_t'(complete)];
    for (int unsigned id = 0; id < Ids; id++) begin
      b_ready_d[id] = b_ready_q[id];
      if (complete_d != complete && completing_id == id_t'(id)) b_ready_d[id] = b_ready_d[id] + 1;
      if (b_fire && bid_i == id_t'(id)) b_ready_d[id] = b_ready_d[id] - 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_total_q <= '0;
      w_total_q  <= '0;
      b_total_q  <= '0;
      w_count_q  <= '0;
      for (int unsigned id = 0; id < Ids; id++) b_ready_q[id] <= '0;
    end else begin
      if (aw_fire) begin
        aw_id_q[slot_t'(aw_total_q)]    <= awid_i;
        aw_beats_q[slot_t'(aw_total_q)] <= beats_t'(awlen_i) + beats_t'(1);
      end
      if (w_fire) begin
        if (wlast_i) begin
          w_count_q <= '0;
          w_beats_q[slot_t'(w_total_q)] <= w_count_q + beats_t'(1);
        end else begin
          w_count_q <= w_count_q + beats_t'(1);
        end
      end
      aw_total_q <= aw_total_d;
      w_total_q  <= w_total_d;
      for (int unsigned id = 0; id < Ids; id++) b_ready_q[id] <= b_ready_d[id];
      if (b_fire) b_total_q <= b_total_q + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // READ TRACKING
  // ---------------------------------------------------------------------------
  count_t ar_total_q;
  count_t r_total_q;  // finished read bursts
  id_t ar_id_q[MAX_PENDING];
  beats_t ar_beats_q[Ids][MAX_PENDING];  // burst lengths per ID, in order
  slot_t ar_head_q[Ids];
  slot_t ar_tail_q[Ids];
  count_t ar_open_q[Ids];
  beats_t r_count_q[Ids];  // beats of the burst in progress per ID

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_total_q <= '0;
      r_total_q  <= '0;
      for (int unsigned id = 0; id < Ids; id++) begin
        ar_head_q[id] <= '0;
        ar_tail_q[id] <= '0;
        ar_open_q[id] <= '0;
        r_count_q[id] <= '0;
      end
    end else begin
      for (int unsigned id = 0; id < Ids; id++) begin
        if (ar_fire && arid_i == id_t'(id)) begin
          ar_beats_q[id][ar_tail_q[id]] <= beats_t'(arlen_i) + beats_t'(1);
          ar_tail_q[id] <= ar_tail_q[id] + slot_t'(1);
        end
        if (r_fire && rid_i == id_t'(id)) begin
          if (rlast_i) begin
            r_count_q[id] <= '0;
            ar_head_q[id] <= ar_head_q[id] + slot_t'(1);
          end else begin
            r_count_q[id] <= r_count_q[id] + beats_t'(1);
          end
        end
        ar_open_q[id] <= ar_open_q[id] + count_t'(ar_fire && arid_i == id_t'(id))
                         - count_t'(r_fire && rlast_i && rid_i == id_t'(id));
      end
      if (ar_fire) begin
        ar_id_q[slot_t'(ar_total_q)] <= arid_i;
        ar_total_q <= ar_total_q + 1;
      end
      if (r_fire && rlast_i) r_total_q <= r_total_q + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // VALID AND PAYLOAD HELD UNTIL READY
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i && !awready_i |=> awvalid_i)
  else $error("%s: AWVALID dropped before AWREADY", NAME);
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i && !awready_i |=> $stable(
      {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i}
  ))
  else $error("%s: AW payload changed while waiting", NAME);

  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i && !wready_i |=> wvalid_i)
  else $error("%s: WVALID dropped before WREADY", NAME);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i && !wready_i |=> $stable(
      {wdata_i, wstrb_i, wlast_i}
  ))
  else $error("%s: W payload changed while waiting", NAME);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i && !bready_i |=> bvalid_i)
  else $error("%s: BVALID dropped before BREADY", NAME);
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i && !bready_i |=> $stable(
      {bid_i, bresp_i}
  ))
  else $error("%s: B payload changed while waiting", NAME);

  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i && !arready_i |=> arvalid_i)
  else $error("%s: ARVALID dropped before ARREADY", NAME);
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i && !arready_i |=> $stable(
      {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i}
  ))
  else $error("%s: AR payload changed while waiting", NAME);

  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i && !rready_i |=> rvalid_i)
  else $error("%s: RVALID dropped before RREADY", NAME);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i && !rready_i |=> $stable(
      {rid_i, rdata_i, rresp_i, rlast_i}
  ))
  else $error("%s: R payload changed while waiting", NAME);

  // ---------------------------------------------------------------------------
  // KNOWN VALUES
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {awvalid_i, wvalid_i, bvalid_i, arvalid_i, rvalid_i}
  ))
  else $error("%s: X on a valid", NAME);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {awready_i, wready_i, bready_i, arready_i, rready_i}
  ))
  else $error("%s: X on a ready", NAME);
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i |-> !$isunknown(
      {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i}
  ))
  else $error("%s: X on the AW payload", NAME);
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i |-> !$isunknown(
      {wstrb_i, wlast_i}
  ))
  else $error("%s: X on the W strobes or WLAST", NAME);
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i |-> !$isunknown(
      {arid_i, araddr_i, arlen_i, arsize_i, arburst_i}
  ))
  else $error("%s: X on the AR payload", NAME);
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |-> !$isunknown(
      {bid_i, bresp_i}
  ))
  else $error("%s: X on the B payload", NAME);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |-> !$isunknown(
      {rid_i, rresp_i, rlast_i}
  ))
  else $error("%s: X on the R payload", NAME);

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk_i) !rst_ni |-> !awvalid_i && !wvalid_i && !arvalid_i)
  else $error("%s: master valid high in reset", NAME);
  assert property (@(posedge clk_i) !rst_ni |-> !bvalid_i && !rvalid_i)
  else $error("%s: slave valid high in reset", NAME);
  if (DESIGN_IS_SLAVE) begin : gen_slave_reset
    assert property (@(posedge clk_i) !rst_ni |-> !awready_i && !wready_i && !arready_i)
    else $error("%s: slave ready high in reset", NAME);
  end

  // ---------------------------------------------------------------------------
  // BURST LENGTHS
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire && w_len_known |->
      wlast_i == (w_count_q + beats_t'(1) == w_len))
  else $error("%s: WLAST on beat %0d of a %0d-beat write", NAME, w_count_q + 1, w_len);
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire && !w_len_known |->
      w_count_q != beats_t'(256))
  else $error("%s: W burst longer than 256 beats", NAME);
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire && aw_total_q < w_total_q |->
      beats_t'(awlen_i) + beats_t'(1) == w_beats_q[slot_t'(aw_total_q)])
  else $error("%s: AW length differs from its W burst, which came first", NAME);
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire && ar_open_q[rid_i] != 0 |->
      rlast_i == (r_count_q[rid_i] + beats_t'(1) == ar_beats_q[rid_i][ar_head_q[rid_i]]))
  else $error("%s: RLAST wrong on beat %0d of ID %0d", NAME, r_count_q[rid_i] + 1, rid_i);

  // ---------------------------------------------------------------------------
  // RESPONSES AGAINST REQUESTS
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |-> b_ready_q[bid_i] != 0)
  else $error("%s: write response with ID %0d and no finished write of that ID", NAME, bid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |-> ar_open_q[rid_i] != 0)
  else $error("%s: read data with ID %0d and no read of that ID", NAME, rid_i);
  if (IN_ORDER) begin : gen_in_order
    assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |->
        b_expected_known && bid_i == b_expected_id)
    else $error("%s: write response ID %0d out of request order", NAME, bid_i);
    assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |->
        ar_total_q > r_total_q && rid_i == ar_id_q[slot_t'(r_total_q)])
    else $error("%s: read data ID %0d out of request order", NAME, rid_i);
  end

  // ---------------------------------------------------------------------------
  // CHECKER CAPACITY
  // ---------------------------------------------------------------------------
  logic [2:0] room;
  assign room[0] = aw_total_q - b_total_q < count_t'(MAX_PENDING);
  assign room[1] = ar_total_q - r_total_q < count_t'(MAX_PENDING);
  assign room[2] = (w_total_q > aw_total_q ? w_total_q - aw_total_q : aw_total_q - w_total_q) <
      count_t'(MAX_PENDING);

  assert property (@(posedge clk_i) disable iff (!rst_ni) &room)
  else $error("%s: more than %0d transactions open, beyond the checker", NAME, MAX_PENDING);

endmodule
