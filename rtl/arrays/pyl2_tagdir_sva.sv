// Bound checker of pyl2_tagdir: reset initialisation and the pipe's access rules.

module pyl2_tagdir_sva #(
    parameter int unsigned SB_BITS = 2,
    parameter int unsigned ROWS = 1
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               rd_valid,
    input logic [SB_BITS-1:0] rd_sb,
    input logic               wr_valid,
    input logic [SB_BITS-1:0] wr_sb,
    input logic               init_done
);
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Requests wait for the reset pass
  no_request_before_init_done :
  assert property (!init_done |-> !rd_valid && !wr_valid);

  no_read_and_write_of_one_subbank :
  assert property (rd_valid && wr_valid |-> rd_sb != wr_sb);

  init_done_after_one_pass :
  assert property ($rose(rst_ni) |-> !init_done [* ROWS] ##1 init_done);

  init_done_stays_high :
  assert property (init_done |=> init_done);

  no_x_on_valids :
  assert property (!$isunknown({rd_valid, wr_valid, init_done}));

endmodule

bind pyl2_tagdir pyl2_tagdir_sva #(
    .SB_BITS(SB_BITS),
    .ROWS(ROWS)
) u_tagdir_sva (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_valid (tagdir.rd_valid),
    .rd_sb    (tagdir.rd_set[SB_BITS-1:0]),
    .wr_valid (tagdir.wr_valid),
    .wr_sb    (tagdir.wr_set[SB_BITS-1:0]),
    .init_done(tagdir.init_done)
);
