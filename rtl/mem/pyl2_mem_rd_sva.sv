// Bound checker for pyl2_mem_rd: every fill gets BEATS beats with its last flagged on
// the BEATS-th, an ID frees only with its line complete, beats past the line never
// reach a bank, and every stray beat and every RLAST off the line's last beat is reported.

module pyl2_mem_rd_sva
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // slice head
    input logic [MEM_ID_BITS-1:0] head_id,
    input logic                   head_last,
    input logic                   r_pop,

    // ID pool and error beats
    input logic [(1<<MEM_ID_BITS)-1:0] id_busy,
    input logic                        id_free,
    input logic [     MEM_ID_BITS-1:0] id_free_id,
    input logic                        pad_q,
    input logic [     MEM_ID_BITS-1:0] pad_id_q,

    // lanes and report
    input logic     [BANKS-1:0] r_valid_o,
    input logic     [BANKS-1:0] r_ready_i,
    input logic                 r_last_o,
    input err_rpt_t             err_o
);
  localparam int unsigned IDS = 1 << MEM_ID_BITS;
  localparam int unsigned SEEN_W = $clog2(BEATS + 1);

  // Reference per ID: R beats of the burst seen at the head (saturating at BEATS, back to
  // 0 at RLAST) and beats of the line given to the bank
  logic [IDS-1:0][SEEN_W-1:0] seen_q;
  logic [IDS-1:0][BEAT_W-1:0] given_q;
  logic [SEEN_W-1:0] seen;
  logic known;
  logic early;
  logic late;
  logic past_line;
  logic stray;
  logic lane_fire;
  logic [MEM_ID_BITS-1:0] lane_id;
  logic lane_line_last;
  logic free_line_done;

  assign seen = seen_q[head_id];
  assign known = id_busy[head_id];
  assign early = r_pop && known && head_last && (seen < SEEN_W'(BEATS - 1));
  assign late = r_pop && known && !head_last && (seen == SEEN_W'(BEATS - 1));
  assign past_line = r_pop && known && (seen == SEEN_W'(BEATS));
  assign stray = r_pop && !known;
  assign lane_fire = |(r_valid_o & r_ready_i);
  assign lane_id = pad_q ? pad_id_q : head_id;
  assign lane_line_last = given_q[lane_id] == BEAT_W'(BEATS - 1);
  // the freeing cycle may carry the line's last beat itself
  assign free_line_done = (lane_fire && lane_id == id_free_id) ?
      (given_q[id_free_id] == BEAT_W'(BEATS - 1)) : (given_q[id_free_id] == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seen_q  <= '0;
      given_q <= '0;
    end else begin
      if (r_pop && known) begin
        seen_q[head_id] <= head_last ? '0 : ((seen == SEEN_W'(BEATS)) ? seen : seen + 1'b1);
      end
      if (lane_fire) given_q[lane_id] <= lane_line_last ? '0 : given_q[lane_id] + 1'b1;
    end
  end

  rlast_fault_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   early || late |=> err_o.valid && err_o.kind == ERR_PROTOCOL);
  stray_beat_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stray |=> err_o.valid && err_o.kind == ERR_PROTOCOL);
  report_has_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_o.valid |-> $past(
      early || late || stray
  ));
  beat_past_line_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_line |-> r_valid_o == '0);
  lane_beat_of_busy_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_fire |-> id_busy[lane_id]);
  lane_last_by_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_fire |-> r_last_o == lane_line_last);
  id_freed_with_line_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) id_free |-> free_line_done);
endmodule

bind pyl2_mem_rd pyl2_mem_rd_sva u_mem_rd_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .head_id(r_head.id),
    .head_last(r_head.last),
    .r_pop(r_pop),
    .id_busy(id_busy),
    .id_free(id_free),
    .id_free_id(id_free_id),
    .pad_q(pad_q),
    .pad_id_q(pad_id_q),
    .r_valid_o(r_valid_o),
    .r_ready_i(r_ready_i),
    .r_last_o(r_last_o),
    .err_o(err_o)
);
