// One DTCM read port from AC1 to R: bank request, read data capture, correction and error report.
`include "hii_assert.svh"

module hii_dmem_port #(
    parameter  int unsigned BANKS      = 16,
    parameter  int unsigned ADDR_WIDTH = 15,
    parameter  int unsigned WAIT_BOUND = 64,
    localparam int unsigned BankWidth  = $clog2(BANKS),
    localparam int unsigned RowWidth   = ADDR_WIDTH - BankWidth,
    localparam int unsigned CodeWidth  = hii_pkg::WordWidth + hii_pkg::DmemCheckWidth
) (
    input logic clk_i,
    input logic rst_ni,
    // pipeline
    input hii_pkg::dm_read_t rd_i,
    input logic ac1_valid_i,
    input logic ac1_advance_i,
    input logic ac2_advance_i,
    input logic r_advance_i,
    input logic flush_i,
    // arbiter
    output logic [1:0] req_valid_o,
    output logic [1:0][BankWidth-1:0] req_bank_o,
    output logic [RowWidth-1:0] req_row_o,
    input logic grant_i,
    // granted writes to the words of each stage
    output logic [1:0][BankWidth-1:0] ac2_bank_o,
    output logic [RowWidth-1:0] ac2_row_o,
    input logic [1:0] ac1_hit_i,
    input logic [1:0] ac2_hit_i,
    input logic [1:0] r_hit_i,
    // banks
    input logic [BANKS-1:0][CodeWidth-1:0] sram_rdata_i,
    // R stage
    output hii_pkg::dm_rdata_t rdata_o,
    output logic [1:0] err_valid_o,
    output logic [1:0] err_uncorr_o,
    output logic [1:0][BankWidth-1:0] err_bank_o,
    output logic [RowWidth-1:0] err_row_o,
    output logic [1:0][hii_pkg::DmemCheckWidth-1:0] err_syndrome_o,
    output logic [1:0] wb_valid_o,
    output logic [1:0][hii_pkg::WordWidth-1:0] wb_data_o,
    output logic [1:0] checks_o,  // granted reads not yet checked
    output logic done_o  // the read of the packet in AC1 is made
);

  typedef struct packed {
    logic                      wide;
    logic [1:0][BankWidth-1:0] bank;
    logic [RowWidth-1:0]       row;
  } slot_t;

  // ADDRESS OF THE PORT IN AC1
  logic [ADDR_WIDTH-1:0] addr;
  slot_t ac1;
  logic pending;

  assign addr = rd_i.addr[ADDR_WIDTH-1:0];

  always_comb begin
    ac1.wide    = rd_i.wide;
    ac1.row     = addr[RowWidth:1];
    ac1.bank[0] = {addr[ADDR_WIDTH-1:RowWidth+1], addr[0] & !rd_i.wide};
    ac1.bank[1] = {addr[ADDR_WIDTH-1:RowWidth+1], 1'b1};
  end

  logic done_q;

  assign pending        = ac1_valid_i && rd_i.valid && !done_q;
  assign req_valid_o[0] = pending;
  assign req_valid_o[1] = pending && rd_i.wide;
  assign req_bank_o     = ac1.bank;
  assign req_row_o      = ac1.row;

  // WRITES SEEN BY EACH STAGE
  slot_t ac2_q;
  slot_t r_q;
  logic ac2_valid_q, ac2_valid_d;
  logic r_valid_q, r_valid_d;
  logic [1:0] hit_ac1;
  logic [1:0] hit_ac2;

  assign ac2_bank_o = ac2_q.bank;
  assign ac2_row_o  = ac2_q.row;
  assign hit_ac1    = ac1_hit_i;
  assign hit_ac2    = ac2_hit_i;

  // CAPTURE OF THE READ CYCLE
  logic cap_q;
  logic cap_ac2_q;  // its packet has moved on to AC2
  logic [1:0][BankWidth-1:0] cap_bank_q;
  logic [1:0][CodeWidth-1:0] sram_word;
  logic cap_ac1;
  logic cap_ac2;

  assign sram_word[0] = sram_rdata_i[cap_bank_q[0]];
  assign sram_word[1] = sram_rdata_i[cap_bank_q[1]];
  assign cap_ac1      = cap_q && !cap_ac2_q;
  assign cap_ac2      = cap_q && cap_ac2_q;

  // STAGE DATA
  logic [1:0][CodeWidth-1:0] raw_ac1_q, raw_ac1_d;
  logic [1:0][CodeWidth-1:0] raw_ac2_q, raw_ac2_d;
  logic [1:0][CodeWidth-1:0] raw_r_q, raw_r_d;
  logic [1:0] stale_ac1_q, stale_ac1_d;
  logic [1:0] stale_ac2_q, stale_ac2_d;
  logic [1:0] stale_r_q, stale_r_d;
  logic got_ac1_q, got_ac1_d;
  logic got_ac2_q, got_ac2_d;
  logic  done_d;
  slot_t ac2_d;
  slot_t r_d;
  logic r_first_q, r_first_d;
  logic read_done;

  assign read_done = done_q || grant_i;

  always_comb begin
    // AC1
    done_d      = (ac1_advance_i || flush_i) ? 1'b0 : read_done;
    raw_ac1_d   = cap_ac1 ? sram_word : raw_ac1_q;
    got_ac1_d   = (ac1_advance_i || flush_i) ? 1'b0 : (got_ac1_q || cap_ac1);
    stale_ac1_d = (ac1_advance_i || flush_i) ? 2'b00 : (stale_ac1_q | ({2{done_q}} & hit_ac1));

    // AC2
    ac2_d       = ac2_q;
    ac2_valid_d = ac2_valid_q;
    raw_ac2_d   = raw_ac2_q;
    got_ac2_d   = got_ac2_q;
    stale_ac2_d = stale_ac2_q | hit_ac2;
    if (ac1_advance_i) begin
      ac2_d       = ac1;
      ac2_valid_d = rd_i.valid && read_done;
      raw_ac2_d   = cap_ac1 ? sram_word : raw_ac1_q;
      got_ac2_d   = got_ac1_q || cap_ac1;
      stale_ac2_d = stale_ac1_q | ({2{done_q}} & hit_ac1);
    end else if (ac2_advance_i) begin
      ac2_valid_d = 1'b0;
    end else if (cap_ac2) begin
      raw_ac2_d = sram_word;
      got_ac2_d = 1'b1;
    end
    if (flush_i) begin
      ac2_valid_d = 1'b0;
    end

    // R
    r_d       = r_q;
    r_valid_d = r_valid_q;
    raw_r_d   = raw_r_q;
    stale_r_d = stale_r_q | r_hit_i;
    r_first_d = 1'b0;
    if (r_advance_i) begin
      r_valid_d = 1'b0;
    end
    if (ac2_advance_i) begin
      r_d       = ac2_q;
      r_valid_d = ac2_valid_q;
      raw_r_d   = cap_ac2 ? sram_word : raw_ac2_q;
      stale_r_d = stale_ac2_q | hit_ac2;
      r_first_d = ac2_valid_q && !flush_i;
    end
    if (flush_i) begin
      r_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q      <= 1'b0;
      cap_q       <= 1'b0;
      cap_ac2_q   <= 1'b0;
      got_ac1_q   <= 1'b0;
      got_ac2_q   <= 1'b0;
      ac2_valid_q <= 1'b0;
      r_valid_q   <= 1'b0;
      r_first_q   <= 1'b0;
      stale_ac1_q <= '0;
      stale_ac2_q <= '0;
      stale_r_q   <= '0;
    end else begin
      done_q      <= done_d;
      cap_q       <= grant_i && !flush_i;
      cap_ac2_q   <= ac1_advance_i;
      got_ac1_q   <= got_ac1_d;
      got_ac2_q   <= got_ac2_d;
      ac2_valid_q <= ac2_valid_d;
      r_valid_q   <= r_valid_d;
      r_first_q   <= r_first_d;
      stale_ac1_q <= stale_ac1_d;
      stale_ac2_q <= stale_ac2_d;
      stale_r_q   <= stale_r_d;
    end
  end

  always_ff @(posedge clk_i) begin
    cap_bank_q <= ac1.bank;
    raw_ac1_q  <= raw_ac1_d;
    raw_ac2_q  <= raw_ac2_d;
    raw_r_q    <= raw_r_d;
    ac2_q      <= ac2_d;
    r_q        <= r_d;
  end

  // CORRECTION IN R
  logic [1:0][hii_pkg::WordWidth-1:0] data;
  logic [1:0][hii_pkg::DmemCheckWidth-1:0] syndrome;
  logic [1:0] single;
  logic [1:0] double;
  logic [1:0] word_valid;

  for (genvar half = 0; half < 2; half++) begin : gen_dec
    hii_secded_dec #(
        .DATA_WIDTH (hii_pkg::WordWidth),
        .CHECK_WIDTH(hii_pkg::DmemCheckWidth)
    ) u_dec (
        .code_i    (raw_r_q[half]),
        .data_o    (data[half]),
        .syndrome_o(syndrome[half]),
        .single_o  (single[half]),
        .double_o  (double[half])
    );
  end

  assign word_valid[0] = r_valid_q;
  assign word_valid[1] = r_valid_q && r_q.wide;

  always_comb begin
    for (int unsigned half = 0; half < 2; half++) begin
      rdata_o.data[16*half+:16] = word_valid[half] ? data[half] : '0;
      rdata_o.corr[half] = word_valid[half] && single[half];
      rdata_o.uncorr[half] = word_valid[half] && double[half];
      err_valid_o[half] = r_first_q && word_valid[half] && (single[half] || double[half]);
      err_uncorr_o[half] = double[half];
      wb_valid_o[half] = r_first_q && word_valid[half] && single[half] && !stale_r_q[half] &&
          !r_hit_i[half];
    end
  end

  assign checks_o       = 2'(done_q) + 2'(ac2_valid_q) + 2'(r_first_q);
  assign done_o         = done_q;

  assign err_bank_o     = r_q.bank;
  assign err_row_o      = r_q.row;
  assign err_syndrome_o = syndrome;
  assign wb_data_o      = data;

  // INVARIANTS
  logic [$clog2(WAIT_BOUND+1)-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (pending && !grant_i) begin
      if (32'(wait_q) < WAIT_BOUND) begin
        wait_q <= wait_q + 1'b1;
      end
    end else begin
      wait_q <= '0;
    end
  end

  `HII_ASSERT(ReadWithinBound_A, 32'(wait_q) < WAIT_BOUND, clk_i, rst_ni)
  `HII_ASSERT(StableWhileRead_A, done_q |-> $stable(rd_i), clk_i, rst_ni)
  `HII_ASSERT(AdvanceAfterRead_A, ac1_advance_i && !flush_i && rd_i.valid |-> read_done, clk_i,
              rst_ni)
  `HII_ASSERT(DataBeforeR_A, ac2_advance_i && ac2_valid_q && !flush_i |-> got_ac2_q || cap_ac2,
              clk_i, rst_ni)
  `HII_ASSERT(Ac2FreeOnAdvance_A, ac1_advance_i && ac2_valid_q |-> ac2_advance_i, clk_i, rst_ni)
  `HII_ASSERT(RFreeOnAdvance_A, ac2_advance_i && ac2_valid_q && r_valid_q |-> r_advance_i, clk_i,
              rst_ni)

endmodule
