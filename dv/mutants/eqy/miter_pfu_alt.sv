module miter_pfu_alt
  import hii_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input iq_window_t            window_i,
    input logic                  head_ok_i,
    input logic                  user_i,
    input logic       [1:0]      alt_idle_i,
    input logic       [1:0]      alt_busy_i,
    input logic       [1:0][1:0] alt_left_i,
    input logic                  alt_older_i,
    input logic                  itcm_ext_i,
    input logic                  cand_valid_i,
    input logic                  cand_alt_i,
    input logic                  cand_jump_i,
    input logic       [2:1]      flight_alt_i,
    input logic       [2:1]      flight_tag_i,
    input logic                  dispatch_i
);

  alt_fill_t [1:0] alt_fill;
  logic [1:0] alt_tag;
  logic [1:0] own;
  logic [1:0] own_tag;
  logic [1:0] block;
  logic [1:0][1:0] release_tag;
  logic [1:0] bcc_next;

  hii_pfu_alt gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .window_i    (window_i),
      .head_ok_i   (head_ok_i),
      .user_i      (user_i),
      .alt_idle_i  (alt_idle_i),
      .alt_busy_i  (alt_busy_i),
      .alt_left_i  (alt_left_i),
      .alt_older_i (alt_older_i),
      .itcm_ext_i  (itcm_ext_i),
      .cand_valid_i(cand_valid_i),
      .cand_alt_i  (cand_alt_i),
      .cand_jump_i (cand_jump_i),
      .flight_alt_i(flight_alt_i),
      .flight_tag_i(flight_tag_i),
      .dispatch_i  (dispatch_i),
      .alt_fill_o  (alt_fill[0]),
      .alt_tag_o   (alt_tag[0]),
      .own_o       (own[0]),
      .own_tag_o   (own_tag[0]),
      .block_o     (block[0]),
      .release_o   (release_tag[0]),
      .bcc_next_o  (bcc_next[0])
  );

  hii_pfu_alt mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .window_i    (window_i),
      .head_ok_i   (head_ok_i),
      .user_i      (user_i),
      .alt_idle_i  (alt_idle_i),
      .alt_busy_i  (alt_busy_i),
      .alt_left_i  (alt_left_i),
      .alt_older_i (alt_older_i),
      .itcm_ext_i  (itcm_ext_i),
      .cand_valid_i(cand_valid_i),
      .cand_alt_i  (cand_alt_i),
      .cand_jump_i (cand_jump_i),
      .flight_alt_i(flight_alt_i),
      .flight_tag_i(flight_tag_i),
      .dispatch_i  (dispatch_i),
      .alt_fill_o  (alt_fill[1]),
      .alt_tag_o   (alt_tag[1]),
      .own_o       (own[1]),
      .own_tag_o   (own_tag[1]),
      .block_o     (block[1]),
      .release_o   (release_tag[1]),
      .bcc_next_o  (bcc_next[1])
  );

  // RESET AND CANDIDATE
  logic started_q;
  logic settled_q;

  initial started_q = 1'b0;
  initial settled_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    settled_q <= started_q;
  end

  always @(posedge clk_i) begin
    // reset in the first cycle only
    assume (rst_ni == started_q);

    // D has no candidate before the queue head holds a byte or an entry waits, and both reset empty
    if (!settled_q) begin
      assume (!cand_valid_i);
    end

    // OUTPUTS
    assert (alt_fill[0] == alt_fill[1]);
    assert (alt_tag[0] == alt_tag[1]);
    assert (own[0] == own[1]);
    assert (own_tag[0] == own_tag[1]);
    assert (block[0] == block[1]);
    assert (release_tag[0] == release_tag[1]);
    assert (bcc_next[0] == bcc_next[1]);
  end

endmodule

config miter_pfu_alt_mutant;
  design work.miter_pfu_alt;
  default liblist work;
  instance miter_pfu_alt.mutant liblist mutant;
endconfig
