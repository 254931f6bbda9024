// Valid/ready rule checker: once valid rises it stays up, with a stable
// payload, until ready. Instantiated from bound unit checkers.

module pyl2_handshake_sva #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);
  valid_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid);
  payload_stable_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> $stable(payload));
  no_x_on_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid));
endmodule
