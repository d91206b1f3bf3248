// Accumulator, t, trn and st0 files with parity, written from the W bus.
`include "hii_assert.svh"

module hii_du_regs
  import hii_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            w_commit_i,
    input  reg_write_t [TraceRegWrites-1:0] w_bus_i,
    output acc_t       [               3:0] acc_o,
    output word_t      [               3:0] t_o,
    output word_t      [               1:0] trn_o,
    output word_t                           st0_o,
    output reg_mask_t                       parity_bad_o  // stored parity fails, by register index
);

  localparam int unsigned NumAcc = 4;
  localparam int unsigned NumT = 4;
  localparam int unsigned NumTrn = 2;

  // Unpacked storage, as in the AGU
  acc_t acc_q[NumAcc];
  logic acc_par_q[NumAcc];
  word_t t_q[NumT];
  logic t_par_q[NumT];
  word_t trn_q[NumTrn];
  logic trn_par_q[NumTrn];
  word_t st0_q[1];
  logic st0_par_q[1];

  acc_t acc_d[NumAcc];
  word_t t_d[NumT];
  word_t trn_d[NumTrn];
  word_t st0_d;
  logic [NumAcc-1:0] acc_we;
  logic [NumT-1:0] t_we;
  logic [NumTrn-1:0] trn_we;
  logic st0_we;

  // ---------------------------------------------------------------------------
  // W BUS
  // ---------------------------------------------------------------------------
  // A later bus entry to the same register wins.
  always_comb begin
    for (int unsigned index = 0; index < NumAcc; index++) begin
      acc_d[index] = acc_q[index];
    end
    for (int unsigned index = 0; index < NumT; index++) begin
      t_d[index] = t_q[index];
    end
    for (int unsigned index = 0; index < NumTrn; index++) begin
      trn_d[index] = trn_q[index];
    end
    st0_d  = st0_q[0];
    acc_we = '0;
    t_we   = '0;
    trn_we = '0;
    st0_we = 1'b0;
    if (w_commit_i) begin
      for (int unsigned entry = 0; entry < TraceRegWrites; entry++) begin
        if (w_bus_i[entry].valid) begin
          unique case (w_bus_i[entry].idx)
            RegA0, RegA1, RegA2, RegA3: begin
              acc_d[w_bus_i[entry].idx[1:0]]  = w_bus_i[entry].value;
              acc_we[w_bus_i[entry].idx[1:0]] = 1'b1;
            end
            RegT0, RegT1, RegT2, RegT3: begin
              t_d[w_bus_i[entry].idx[1:0]]  = w_bus_i[entry].value[WordWidth-1:0];
              t_we[w_bus_i[entry].idx[1:0]] = 1'b1;
            end
            RegTrn0, RegTrn1: begin
              trn_d[w_bus_i[entry].idx==RegTrn1]  = w_bus_i[entry].value[WordWidth-1:0];
              trn_we[w_bus_i[entry].idx==RegTrn1] = 1'b1;
            end
            RegSt0: begin
              st0_d  = w_bus_i[entry].value[WordWidth-1:0] & St0WriteMask;
              st0_we = 1'b1;
            end
            default: ;
          endcase
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < NumAcc; index++) begin
        acc_q[index] <= '0;
        acc_par_q[index] <= 1'b0;
      end
      for (int unsigned index = 0; index < NumT; index++) begin
        t_q[index] <= '0;
        t_par_q[index] <= 1'b0;
      end
      for (int unsigned index = 0; index < NumTrn; index++) begin
        trn_q[index] <= '0;
        trn_par_q[index] <= 1'b0;
      end
      st0_q[0] <= '0;
      st0_par_q[0] <= 1'b0;
    end else begin
      for (int unsigned index = 0; index < NumAcc; index++) begin
        if (acc_we[index]) begin
          acc_q[index] <= acc_d[index];
          acc_par_q[index] <= ^acc_d[index];
        end
      end
      for (int unsigned index = 0; index < NumT; index++) begin
        if (t_we[index]) begin
          t_q[index] <= t_d[index];
          t_par_q[index] <= ^t_d[index];
        end
      end
      for (int unsigned index = 0; index < NumTrn; index++) begin
        if (trn_we[index]) begin
          trn_q[index] <= trn_d[index];
          trn_par_q[index] <= ^trn_d[index];
        end
      end
      if (st0_we) begin
        st0_q[0] <= st0_d;
        st0_par_q[0] <= ^st0_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READ AND CHECK
  // ---------------------------------------------------------------------------
  always_comb begin
    parity_bad_o = '0;
    for (int unsigned index = 0; index < NumAcc; index++) begin
      acc_o[index] = acc_q[index];
      parity_bad_o[32'(RegA0)+index] = acc_par_q[index] != ^acc_q[index];
    end
    for (int unsigned index = 0; index < NumT; index++) begin
      t_o[index] = t_q[index];
      parity_bad_o[32'(RegT0)+index] = t_par_q[index] != ^t_q[index];
    end
    for (int unsigned index = 0; index < NumTrn; index++) begin
      trn_o[index] = trn_q[index];
      parity_bad_o[32'(RegTrn0)+index] = trn_par_q[index] != ^trn_q[index];
    end
    st0_o = st0_q[0];
    parity_bad_o[RegSt0] = st0_par_q[0] != ^st0_q[0];
  end

  `HII_ASSERT_KNOWN(CommitKnown_A, w_commit_i, clk_i, rst_ni)

endmodule
