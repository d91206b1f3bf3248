// MPU checks of the fetch word in F2 and of the data operands of the packet in AC1.
`include "hii_assert.svh"

module hii_mpu_check
  import hii_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  mpu_cfg_t                  cfg_i,
    input  logic     [MpuRegions-1:0] region_bad_i,
    // F2 fetch word
    input  pc_t                       fetch_addr_i,
    input  logic                      fetch_user_i,
    output logic                      fetch_ok_o,
    output logic                      fetch_parity_o,  // denied for a region with bad parity
    // AC1 packet
    // verilator lint_off UNUSEDSIGNAL
    input  packet_t                   pkt_i,           // memops and mode
    // verilator lint_on UNUSEDSIGNAL
    output logic                      read_ok_o,
    output logic                      write_ok_o,
    output logic                      read_parity_o,
    output logic                      write_parity_o,
    output logic                      ok_o
);

  localparam int unsigned MpuBlockBits = 7;  // 0x8180..0x81FF

  // ---------------------------------------------------------------------------
  // REGIONS WITH BAD PARITY
  // ---------------------------------------------------------------------------
  // Supervisor checks pass over a region with bad parity as if it were disabled, so that the
  // error handlers and their frames never meet the region they must report and rewrite. User
  // checks that read such a region are denied with the parity error.
  mpu_cfg_t cfg_good;

  always_comb begin
    cfg_good = cfg_i;
    for (int unsigned r = 0; r < MpuRegions; r++) begin
      if (region_bad_i[r]) begin
        cfg_good[r].enable = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FETCH
  // ---------------------------------------------------------------------------
  assign fetch_parity_o = fetch_user_i && mpu_reads_bad(cfg_i, region_bad_i, fetch_addr_i, 1'b0);
  assign fetch_ok_o = mpu_allows(
      cfg_good, fetch_addr_i, 1'b0, fetch_user_i, MpuExec
  ) && !fetch_parity_o;

  // ---------------------------------------------------------------------------
  // DATA
  // ---------------------------------------------------------------------------
  // A 32-bit operand needs both words of its pair. The regions do not apply to the MPU
  // registers, which supervisor mode always reaches and user mode never does, so that no map
  // can lock out its own change.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic operand_ok(input mpu_cfg_t cfg, input memop_t op, input logic user,
                                      input mpu_access_e access);
    daddr_t high_word;
    logic   low_ok;
    logic   high_ok;
    logic   mpu_block;
    high_word = {op.addr[DataAddrWidth-1:1], 1'b1};
    low_ok = mpu_allows(cfg, 24'(op.addr), 1'b1, user, access);
    high_ok = !op.wide || mpu_allows(cfg, 24'(high_word), 1'b1, user, access);
    mpu_block = op.addr[DataAddrWidth-1:MpuBlockBits] == MmrMpuBase[DataAddrWidth-1:MpuBlockBits];
    return !op.valid || (mpu_block ? !user : low_ok && high_ok);
  endfunction

  function automatic logic operand_bad(input mpu_cfg_t cfg, input logic [MpuRegions-1:0] bad,
                                       input memop_t op, input logic user);
    daddr_t high_word;
    logic   mpu_block;
    high_word = {op.addr[DataAddrWidth-1:1], 1'b1};
    mpu_block = op.addr[DataAddrWidth-1:MpuBlockBits] == MmrMpuBase[DataAddrWidth-1:MpuBlockBits];
    return op.valid && user && !mpu_block && (mpu_reads_bad(
        cfg, bad, 24'(op.addr), 1'b1
    ) || op.wide && mpu_reads_bad(
        cfg, bad, 24'(high_word), 1'b1
    ));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign read_parity_o = operand_bad(
      cfg_i, region_bad_i, pkt_i.rd_b, pkt_i.user
  ) || operand_bad(
      cfg_i, region_bad_i, pkt_i.rd_c, pkt_i.user
  ) || operand_bad(
      cfg_i, region_bad_i, pkt_i.rd_d, pkt_i.user
  );
  assign write_parity_o = operand_bad(
      cfg_i, region_bad_i, pkt_i.wr_e, pkt_i.user
  ) || operand_bad(
      cfg_i, region_bad_i, pkt_i.wr_f, pkt_i.user
  );

  assign read_ok_o = !read_parity_o && operand_ok(
      cfg_good, pkt_i.rd_b, pkt_i.user, MpuRead
  ) && operand_ok(
      cfg_good, pkt_i.rd_c, pkt_i.user, MpuRead
  ) && operand_ok(
      cfg_good, pkt_i.rd_d, pkt_i.user, MpuRead
  );

  assign write_ok_o = !write_parity_o && operand_ok(
      cfg_good, pkt_i.wr_e, pkt_i.user, MpuWrite
  ) && operand_ok(
      cfg_good, pkt_i.wr_f, pkt_i.user, MpuWrite
  );

  assign ok_o = read_ok_o && write_ok_o;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic [MpuRegions-1:0] enabled;

  for (genvar r = 0; r < MpuRegions; r++) begin : gen_enabled
    assign enabled[r] = cfg_i[r].enable;
  end

  // Supervisor accesses outside every region are allowed
  `HII_ASSERT(SupervisorFetchOpen_A, fetch_user_i || fetch_ok_o || |enabled, clk_i, rst_ni)
  `HII_ASSERT(SupervisorDataOpen_A, pkt_i.user || |enabled || ok_o, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(FetchOkKnown_A, fetch_ok_o, clk_i, rst_ni)
  `HII_ASSERT_KNOWN(DataOkKnown_A, {read_ok_o, write_ok_o} | {2{!pkt_i.valid}}, clk_i, rst_ni)
  `HII_ASSERT(FetchParityDenies_A, fetch_parity_o |-> !fetch_ok_o, clk_i, rst_ni)
  `HII_ASSERT(ParityNeedsBadRegion_A,
              fetch_parity_o || read_parity_o || write_parity_o |-> |region_bad_i, clk_i, rst_ni)
  `HII_COVER(FetchDenied_C, !fetch_ok_o, clk_i, rst_ni)
  `HII_COVER(FetchParity_C, fetch_parity_o, clk_i, rst_ni)
  `HII_COVER(DataParity_C, pkt_i.valid && (read_parity_o || write_parity_o), clk_i, rst_ni)
  `HII_COVER(ReadDenied_C, pkt_i.valid && !read_ok_o, clk_i, rst_ni)
  `HII_COVER(WriteDenied_C, pkt_i.valid && read_ok_o && !write_ok_o, clk_i, rst_ni)

endmodule
