// Bound checker of pyl2_data: one access per sub-bank per cycle (the RMW write
// included), no access to a word while its RMW is in flight, read latency, AMO
// alignment.

module pyl2_data_sva
  import pyl2_pkg::*;
#(
    parameter int unsigned SB_BITS = 2
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                req_valid,
    input logic  [        1:0] req_op,
    input set_t                req_set,
    input way_t                req_way,
    input beat_t               req_beat,
    input logic                req_amo,
    input logic                req_amo_double,
    input logic  [        2:0] req_amo_offset_low,
    input beat_t               req_amo_offset_beat,  // the offset's beat index
    input logic                rd_valid,
    input logic                access_valid,         // stage A macro access
    input logic  [SB_BITS-1:0] access_sb,
    input logic                rmw_write_valid,      // stage W macro write
    input logic  [SB_BITS-1:0] rmw_write_sb
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic is_read;
  logic is_rmw;
  assign is_read = req_valid && (req_op != DATA_WRITE);
  assign is_rmw  = req_valid && (req_op == DATA_RMW);

  // Words of the last RMW_LAT requests that were RMWs, to find accesses inside
  // an RMW's read-to-write window
  typedef struct packed {
    logic  valid;
    set_t  set;
    way_t  way;
    beat_t beat;
  } word_ref_t;
  word_ref_t [RMW_LAT-1:0] recent_rmw;
  logic hazard;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      recent_rmw <= '0;
    end else begin
      recent_rmw <= {recent_rmw[RMW_LAT-2:0], word_ref_t'{is_rmw, req_set, req_way, req_beat}};
    end
  end

  always_comb begin
    hazard = 1'b0;
    for (int unsigned i = 0; i < RMW_LAT; i++) begin
      hazard = hazard || (recent_rmw[i].valid && recent_rmw[i].set == req_set &&
                          recent_rmw[i].way == req_way && recent_rmw[i].beat == req_beat);
    end
  end

  one_access_per_subbank :
  assert property (access_valid && rmw_write_valid |-> access_sb != rmw_write_sb);

  no_access_inside_rmw_window :
  assert property (req_valid |-> !hazard);

  legal_op :
  assert property (req_valid |-> req_op <= DATA_RMW);

  amo_naturally_aligned :
  assert property (is_rmw && req_amo |->
      (req_amo_double ? req_amo_offset_low == 3'd0 : req_amo_offset_low[1:0] == 2'd0));

  amo_offset_in_beat :
  assert property (is_rmw && req_amo |-> req_amo_offset_beat == req_beat);

  read_data_after_latency :
  assert property (is_read |-> ##DATA_RD_LAT rd_valid);

  read_data_only_when_asked :
  assert property (rd_valid |-> $past(is_read, DATA_RD_LAT));

  no_x_on_valids :
  assert property (!$isunknown({req_valid, rd_valid}));

endmodule

bind pyl2_data pyl2_data_sva #(
    .SB_BITS(SB_BITS)
) u_data_sva (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .req_valid          (data.req_valid),
    .req_op             (data.req_op),
    .req_set            (data.req_set),
    .req_way            (data.req_way),
    .req_beat           (data.req_beat),
    .req_amo            (data.req_amo),
    .req_amo_double     (data.req_amo_double),
    .req_amo_offset_low (data.req_amo_offset[2:0]),
    .req_amo_offset_beat(data.req_amo_offset[OFFSET_BITS-1:BEAT_OFFSET_W]),
    .rd_valid           (data.rd_valid),
    .access_valid       (a_valid_q),
    .access_sb          (a_sb_q),
    .rmw_write_valid    (w_valid_q),
    .rmw_write_sb       (w_sb_q)
);
