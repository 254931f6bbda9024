// Waiter wakeup of one bank. Lock holders that free report their line; one cycle
// later each report wakes the first to arrive of the waiters parked on that line and every
// waiter parked on that set. The grant-ack table wakes the first retry waiter when it keeps an
// entry for it.
// A way claim that ends wakes the set's waiters that parked for a claim, not for a holder.
// MSHRs still in the pipe are flagged so that a park decided there replays at once.

module pyl2_mshr_wake
  import pyl2_pkg::*;
#(
    parameter int unsigned EVENTS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  [EVENTS-1:0] ev_valid_i,
    input line_t [EVENTS-1:0] ev_line_i,
    input logic               retry_wake_i,       // a grant-ack entry is kept for a retry waiter
    input logic               claim_freed_i,      // a waiter's way claim shrank or ended
    input line_t              claim_freed_line_i,

    input line_t [MSHRS-1:0] mshr_line_i,  // an MSHR allocated last cycle: its incoming line
    input logic [MSHRS-1:0] park_line_i,
    input logic [MSHRS-1:0] park_set_i,
    input logic [MSHRS-1:0] retry_i,
    input logic [MSHRS-1:0] claim_blocked_i,
    input logic [MSHRS-1:0][MSHRS-1:0] arrived_i,  // [i][j]: i took its place at its line first

    output logic [MSHRS-1:0] wake_o,    // parked waiters to replay
    output logic [MSHRS-1:0] set_hit_o  // a holder of the MSHR's set freed
);
  logic  [EVENTS-1:0] ev_valid_q;
  line_t [EVENTS-1:0] ev_line_q;
  logic               claim_freed_q;
  line_t              claim_freed_line_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ev_valid_q    <= '0;
      claim_freed_q <= 1'b0;
    end else begin
      ev_valid_q    <= ev_valid_i;
      claim_freed_q <= claim_freed_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ev_line_q <= ev_line_i;
    claim_freed_line_q <= claim_freed_line_i;
  end

  // arrived_before[i][j]: j took its place before i (arrived_i transposed once for every pick);
  // waiters are in line, so every two of them are ordered
  logic [MSHRS-1:0][MSHRS-1:0] arrived_before;
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = 0; j < MSHRS; j++) arrived_before[i][j] = arrived_i[j][i];
    end
  end

  // the first of a set of MSHRs: no other member arrived before it
  function automatic logic [MSHRS-1:0] oldest_of(input logic [MSHRS-1:0] members,
                                                 input logic [MSHRS-1:0][MSHRS-1:0] earlier);
    logic [MSHRS-1:0] pick;
    for (int i = 0; i < MSHRS; i++) pick[i] = members[i] && ((members & earlier[i]) == '0);
    return pick;
  endfunction

  always_comb begin
    wake_o = '0;
    set_hit_o = '0;
    for (int e = 0; e < EVENTS; e++) begin
      logic [MSHRS-1:0] line_hit;
      logic [MSHRS-1:0] set_hit;
      for (int i = 0; i < MSHRS; i++) begin
        set_hit[i]  = ev_valid_q[e] && (set_of(mshr_line_i[i]) == set_of(ev_line_q[e]));
        line_hit[i] = ev_valid_q[e] && (mshr_line_i[i] == ev_line_q[e]);
      end
      wake_o = wake_o | oldest_of(line_hit & park_line_i, arrived_before) | (set_hit & park_set_i);
      set_hit_o = set_hit_o | set_hit;
    end
    for (int i = 0; i < MSHRS; i++) begin
      if (claim_freed_q && (set_of(mshr_line_i[i]) == set_of(claim_freed_line_q))) begin
        wake_o[i] = wake_o[i] | (park_set_i[i] && claim_blocked_i[i]);
        set_hit_o[i] = 1'b1;
      end
    end
    if (retry_wake_i) wake_o = wake_o | oldest_of(retry_i, arrived_before);
  end

endmodule
