// Bound checker for pyl2_fillq: fill credits account for every entry, a read
// starts only with a credit, and so memory R and the forward lane are never held off.

module pyl2_fillq_sva
  import pyl2_pkg::*;
#(
    parameter int unsigned LANES = MEM_PORTS + 1
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [$clog2(FILLQ+1)-1:0] credits,
    input logic [          FILLQ-1:0] live,
    input logic                       rd_credit,
    input logic                       rd_credit_take,
    input logic                       fwd_credit,
    input logic                       fwd_credit_take,
    input logic [          LANES-1:0] first_beat,       // a lane took a new entry
    input logic [      MEM_PORTS-1:0] r_valid,
    input logic [      MEM_PORTS-1:0] r_ready,
    input logic                       fwd_valid,
    input logic                       fwd_ready
);
  localparam int unsigned COUNT_W = $clog2(FILLQ + LANES + 2);

  // reads started whose first beat has not arrived yet
  logic [COUNT_W-1:0] reserved_q;
  logic [COUNT_W-1:0] live_count;
  logic [COUNT_W-1:0] first_count;

  always_comb begin
    live_count = '0;
    for (int f = 0; f < FILLQ; f++) live_count = live_count + COUNT_W'(live[f]);
    first_count = '0;
    for (int l = 0; l < LANES; l++) first_count = first_count + COUNT_W'(first_beat[l]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + COUNT_W'(rd_credit_take) + COUNT_W'(fwd_credit_take) - first_count;
    end
  end

  fill_credits_account_for_every_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (COUNT_W'(credits) + reserved_q + live_count) == COUNT_W'(FILLQ));
  fill_first_beat_was_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_count <= reserved_q);
  rd_credit_taken_only_when_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_credit_take |-> rd_credit);
  fwd_credit_taken_only_when_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_credit_take |-> fwd_credit);
  fwd_credit_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_credit_take && fwd_credit_take |-> (credits >= 2));

  // every beat has a place: RREADY never needs to drop (wait-freedom of memory R)
  for (genvar p = 0; p < MEM_PORTS; p++) begin : g_port
    memory_r_never_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid[p] |-> r_ready[p]);
  end
  forward_never_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid |-> fwd_ready);

endmodule

bind pyl2_fillq pyl2_fillq_sva u_fillq_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .credits(credits_q),
    .live(live_q),
    .rd_credit(rd_credit_o),
    .rd_credit_take(rd_credit_take_i),
    .fwd_credit(fwd_credit_o),
    .fwd_credit_take(fwd_credit_take_i),
    .first_beat(accept & got),
    .r_valid(r_valid_i),
    .r_ready(r_ready_o),
    .fwd_valid(fwd_valid_i),
    .fwd_ready(fwd_ready_o)
);
