// One bank's DMA port: requests to the pipe's S0; the write-byte lookup, read beats
// and completions shared by the pipe (first: its slots are fixed by S0 booking) and
// the MSHR unit (fill entries of read misses, write misses, SLVERR answers). An MSHR-side
// user kept waiting holds new DMA requests out of S0 until it is served.

module pyl2_bank_dma
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    pyl2_dma_if.bank dma,

    // pipe
    output logic        pipe_req_valid_o,
    output logic        pipe_hold_o,        // S0 takes no DMA request (MSHR side starved)
    output req_t        pipe_req_o,
    input  logic        pipe_req_ready_i,
    input  logic        pipe_wr_claim_i,
    input  dma_lookup_t pipe_wr_i,
    input  logic        pipe_rd_valid_i,
    input  dma_beat_t   pipe_rd_i,
    input  logic        pipe_done_valid_i,
    input  dma_done_t   pipe_done_i,

    // MSHR unit
    input  logic        mshr_wr_valid_i,
    output logic        mshr_wr_free_o,
    input  dma_lookup_t mshr_wr_i,
    input  logic        fill_rd_valid_i,
    input  dma_beat_t   fill_rd_i,
    input  logic        fill_rd_last_i,
    output logic        fill_rd_grant_o,
    input  logic        mshr_done_valid_i,
    input  dma_done_t   mshr_done_i,
    output logic        mshr_done_grant_o,

    // write bytes to both users
    output beat_data_t wr_data_o,
    output beat_strb_t wr_strb_o
);
  assign pipe_req_valid_o = dma.req_valid;
  assign pipe_req_o = dma.req;
  assign dma.req_ready = pipe_req_ready_i;

  // write-byte lookup
  dma_lookup_t lookup;
  assign mshr_wr_free_o = !pipe_wr_claim_i;
  assign lookup = pipe_wr_claim_i ? pipe_wr_i : mshr_wr_i;
  assign dma.wr_lookup = pipe_wr_claim_i || mshr_wr_valid_i;
  assign dma.wr_tag = lookup.tag;
  assign dma.wr_beat = lookup.beat;
  assign wr_data_o = dma.wr_data;
  assign wr_strb_o = dma.wr_strb;

  // read beats: a fill entry's last beat also needs the done port
  logic fill_done;
  assign fill_rd_grant_o = fill_rd_valid_i && !pipe_rd_valid_i &&
      !(fill_rd_last_i && pipe_done_valid_i);
  assign fill_done = fill_rd_grant_o && fill_rd_last_i;

  dma_beat_t rd;
  assign rd = pipe_rd_valid_i ? pipe_rd_i : fill_rd_i;
  assign dma.rd_valid = pipe_rd_valid_i || fill_rd_grant_o;
  assign dma.rd_tag = rd.tag;
  assign dma.rd_beat = rd.beat;
  assign dma.rd_data = rd.data;
  assign dma.rd_error = rd.error;

  // completions
  dma_done_t done;
  assign mshr_done_grant_o = mshr_done_valid_i && !pipe_done_valid_i && !fill_done;
  always_comb begin
    if (pipe_done_valid_i) done = pipe_done_i;
    else if (fill_done) done = '{tag: fill_rd_i.tag, error: 1'b0};
    else done = mshr_done_i;
  end
  assign dma.done_valid = pipe_done_valid_i || fill_done || mshr_done_grant_o;
  assign dma.done_tag   = done.tag;
  assign dma.done_error = done.error;

  // Starvation guard: back-to-back DMA hits can fill every lookup, beat or done cycle;
  // one counter per MSHR-side user
  localparam int unsigned WAIT_LIMIT = 8;
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1);
  localparam int unsigned USERS = 3;  // fill-entry beats, write-miss W lookups, MSHR dones
  logic [USERS-1:0] user_waits;
  logic [USERS-1:0][WAIT_W-1:0] wait_q;
  logic [USERS-1:0] starved;

  assign user_waits = {
    mshr_done_valid_i && !mshr_done_grant_o,
    mshr_wr_valid_i && !mshr_wr_free_o,
    fill_rd_valid_i && !fill_rd_grant_o
  };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int u = 0; u < USERS; u++) begin
        if (!user_waits[u]) wait_q[u] <= '0;
        else if (!starved[u]) wait_q[u] <= wait_q[u] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int u = 0; u < USERS; u++) starved[u] = (wait_q[u] == WAIT_W'(WAIT_LIMIT));
  end
  assign pipe_hold_o = |starved;

endmodule
