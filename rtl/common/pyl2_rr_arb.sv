// Round-robin arbiter: one-hot grant among requests, priority rotates past the
// last winner when advance_i is set (the grant was used).

module pyl2_rr_arb #(
    parameter int unsigned N = 2
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] request_i,
    input  logic         advance_i,
    output logic [N-1:0] grant_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] grant_index_o
);
  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] priority_mask;  // ones above the last winner
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic [N:0] at_or_below_winner;

  assign masked_request = request_i & priority_mask;

  // Lowest set bit of each request vector
  assign masked_grant = masked_request & (~masked_request + 1'b1);
  assign plain_grant = request_i & (~request_i + 1'b1);
  assign grant_o = (masked_request != '0) ? masked_grant : plain_grant;

  always_comb begin
    grant_index_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant_o[i]) grant_index_o = INDEX_W'(i);
    end
  end

  assign at_or_below_winner = ({1'b0, grant_o} << 1) - 1'b1;  // bit N is the shift's carry

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      priority_mask <= '1;
    end else if (advance_i && (request_i != '0)) begin
      // ones strictly above the winner
      priority_mask <= ~at_or_below_winner[N-1:0];
    end
  end

endmodule
