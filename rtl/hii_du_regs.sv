// Accumulator, t, trn and st0 files with parity, written at W.
`include "hii_assert.svh"

module hii_du_regs
  import hii_pkg::*;
  import hii_core_pkg::du_own_t;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             own_commit_i,  // the packet in W commits its X results
    input  du_own_t          own_i,
    input  reg_write_t [1:0] window_i,      // window stores E and F, later wins
    output acc_t       [3:0] acc_o,
    output word_t      [3:0] t_o,
    output word_t      [1:0] trn_o,
    output word_t            st0_o,
    output reg_mask_t        parity_bad_o   // stored parity fails, by register index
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
  logic acc_par_d[NumAcc];
  word_t t_d[NumT];
  logic t_par_d[NumT];
  word_t trn_d[NumTrn];
  logic trn_par_d[NumTrn];
  word_t st0_d;
  logic st0_par_d;
  logic [NumAcc-1:0] acc_we;
  logic [NumT-1:0] t_we;
  logic [NumTrn-1:0] trn_we;
  logic st0_we;

  // ---------------------------------------------------------------------------
  // W WRITES
  // ---------------------------------------------------------------------------
  // Parity is taken from each source beside its value and chosen with it, so
  // no parity tree sits behind the choice.
  logic [1:0] window_acc_par;
  logic [1:0] window_word_par;
  logic [1:0] window_st0_par;

  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      window_acc_par[index]  = ^window_i[index].value;
      window_word_par[index] = ^window_i[index].value[WordWidth-1:0];
      window_st0_par[index]  = ^(window_i[index].value[WordWidth-1:0] & St0WriteMask);
    end
  end

  // A window store wins over the X results, and F over E
  always_comb begin
    for (int unsigned index = 0; index < NumAcc; index++) begin
      acc_d[index] = own_i.acc[index];
      acc_par_d[index] = ^own_i.acc[index];
      acc_we[index] = own_commit_i && own_i.acc_valid[index];
      for (int unsigned port = 0; port < 2; port++) begin
        if (window_i[port].valid && window_i[port].idx == reg_idx_e'(RegA0 + 6'(index))) begin
          acc_d[index] = window_i[port].value;
          acc_par_d[index] = window_acc_par[port];
          acc_we[index] = 1'b1;
        end
      end
    end
    for (int unsigned index = 0; index < NumT; index++) begin
      t_d[index] = own_i.t[index];
      t_par_d[index] = ^own_i.t[index];
      t_we[index] = own_commit_i && own_i.t_valid[index];
      for (int unsigned port = 0; port < 2; port++) begin
        if (window_i[port].valid && window_i[port].idx == reg_idx_e'(RegT0 + 6'(index))) begin
          t_d[index] = window_i[port].value[WordWidth-1:0];
          t_par_d[index] = window_word_par[port];
          t_we[index] = 1'b1;
        end
      end
    end
    for (int unsigned index = 0; index < NumTrn; index++) begin
      trn_d[index] = own_i.trn[index];
      trn_par_d[index] = ^own_i.trn[index];
      trn_we[index] = own_commit_i && own_i.trn_valid[index];
      for (int unsigned port = 0; port < 2; port++) begin
        if (window_i[port].valid && window_i[port].idx == reg_idx_e'(RegTrn0 + 6'(index))) begin
          trn_d[index] = window_i[port].value[WordWidth-1:0];
          trn_par_d[index] = window_word_par[port];
          trn_we[index] = 1'b1;
        end
      end
    end
    st0_d = own_i.st0 & St0WriteMask;
    st0_par_d = ^(own_i.st0 & St0WriteMask);
    st0_we = own_commit_i && own_i.st0_valid;
    for (int unsigned port = 0; port < 2; port++) begin
      if (window_i[port].valid && window_i[port].idx == RegSt0) begin
        st0_d = window_i[port].value[WordWidth-1:0] & St0WriteMask;
        st0_par_d = window_st0_par[port];
        st0_we = 1'b1;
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
          acc_par_q[index] <= acc_par_d[index];
        end
      end
      for (int unsigned index = 0; index < NumT; index++) begin
        if (t_we[index]) begin
          t_q[index] <= t_d[index];
          t_par_q[index] <= t_par_d[index];
        end
      end
      for (int unsigned index = 0; index < NumTrn; index++) begin
        if (trn_we[index]) begin
          trn_q[index] <= trn_d[index];
          trn_par_q[index] <= trn_par_d[index];
        end
      end
      if (st0_we) begin
        st0_q[0] <= st0_d;
        st0_par_q[0] <= st0_par_d;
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

  `HII_ASSERT_KNOWN(CommitKnown_A, own_commit_i, clk_i, rst_ni)

endmodule
