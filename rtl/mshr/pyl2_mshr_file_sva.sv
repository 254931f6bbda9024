// Bound checker for pyl2_mshr_file: entry-state invariants, true in simulation and used by the
// k-induction proof of one MSHR per line as strengthening (concurrent, one expression each).

module pyl2_mshr_file_sva
  import pyl2_pkg::*;
#(
    localparam int unsigned STATE_W  = 4,
    localparam int unsigned VSTATE_W = 2
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic     [MSHRS-1:0][ STATE_W-1:0] state,
    input logic     [MSHRS-1:0][VSTATE_W-1:0] vstate,
    input logic     [MSHRS-1:0]               holds,
    input logic     [MSHRS-1:0]               waits,
    input logic     [MSHRS-1:0][   MSHRS-1:0] arrived,
    input logic                               alloc_s1_valid,
    input mshr_id_t                           alloc_s1_id
);
  // encodings of pyl2_mshr_file
  localparam logic [STATE_W-1:0] M_FREE = 4'd0;
  localparam logic [STATE_W-1:0] M_PIPE = 4'd1;
  localparam logic [STATE_W-1:0] M_PARK_LINE = 4'd2;
  localparam logic [STATE_W-1:0] M_PARK_SET = 4'd3;
  localparam logic [STATE_W-1:0] M_RETRY = 4'd4;
  localparam logic [STATE_W-1:0] M_MISS = 4'd7;
  localparam logic [STATE_W-1:0] M_CMO_WB = 4'd9;
  localparam logic [STATE_W-1:0] M_DMA = 4'd10;
  localparam logic [VSTATE_W-1:0] V_NONE = 2'd0;

  // the request arrives at S1 for the MSHR its S0 allocation took, which is in the pipe
  alloc_request_into_pipe_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_s1_valid || (state[alloc_s1_id] == M_PIPE));

  for (genvar i = 0; i < MSHRS; i++) begin : g_entry
    mshr_state_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) state[i] <= M_DMA);
    // a line is held only by an entry in the pipe, probing, missing or writing back
    holder_is_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !holds[i] || !(state[i] inside {M_FREE, M_PARK_LINE, M_PARK_SET, M_RETRY}));
    victim_only_while_evicting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (vstate[i] == V_NONE) || (state[i] == M_MISS) || (state[i] == M_CMO_WB));
    // of two MSHRs in line (holders or waiters) exactly one took its place first
    for (genvar j = 0; j < MSHRS; j++) begin : g_other
      if (j != i) begin : g_pair
        arrival_order_total :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            !((holds[i] || waits[i]) && (holds[j] || waits[j])) || (arrived[i][j] != arrived[j][i]));
      end
    end
  end

endmodule

bind pyl2_mshr_file pyl2_mshr_file_sva u_mshr_file_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state(state_q),
    .vstate(vstate_q),
    .holds(holds_q),
    .waits(waits_q),
    .arrived(arrived_q),
    .alloc_s1_valid(alloc_s1_q),
    .alloc_s1_id(alloc_s1_id_q)
);
