// Bound checker for pyl2_mshr_dma: a write miss's wait on a writeback entry starts on a
// live entry and ends in the cycle after that entry is first seen free, so it lasts no
// longer than the writeback it met, whatever takes the entry next.

module pyl2_mshr_dma_sva
  import pyl2_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      out_valid,
    input outcome_t                  outcome,
    input logic     [WB_ENTRIES-1:0] wb_live,
    input logic     [     MSHRS-1:0] wb_wait,
    input wb_id_t   [     MSHRS-1:0] wb_wait_id
);
  logic [MSHRS-1:0] new_wait;  // OUT_DMA_WRITE with a writeback match: the wait starts next cycle
  logic [MSHRS-1:0] entry_gone;  // waiting on an entry that is not live now
  logic [MSHRS-1:0] new_write;
  logic [MSHRS-1:0] started_q;
  logic [MSHRS-1:0] released_q;

  always_comb begin
    new_write = '0;
    if (out_valid && (outcome.kind == OUT_DMA_WRITE)) new_write[outcome.mshr] = 1'b1;
    new_wait = outcome.wb_hit ? new_write : '0;
    for (int i = 0; i < MSHRS; i++) entry_gone[i] = wb_wait[i] && !wb_live[wb_wait_id[i]];
  end

  // registered copies of last cycle's starts and releases
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q  <= '0;
      released_q <= '0;
    end else begin
      started_q  <= new_wait;
      released_q <= entry_gone & ~new_write;
    end
  end

  for (genvar i = 0; i < MSHRS; i++) begin : g_mshr
    // the cam's pin keeps the entry met at S1 live through S2 and the next cycle
    dma_wait_starts_on_live_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     started_q[i] && wb_wait[i] |-> wb_live[wb_wait_id[i]]);
  end

  dma_wait_ends_when_entry_frees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wb_wait & released_q) == '0);

endmodule

bind pyl2_mshr_dma pyl2_mshr_dma_sva u_mshr_dma_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .out_valid(out_valid_i),
    .outcome(outcome_i),
    .wb_live(wb_live_i),
    .wb_wait(wb_wait_q),
    .wb_wait_id(wb_wait_id_q)
);
