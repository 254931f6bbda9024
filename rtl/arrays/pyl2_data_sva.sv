// Bound checker of pyl2_data: one access per sub-bank per cycle (the RMW write
// included), no access to a word while its RMW is in flight, read latency, AMO
// alignment, scrub rewrite rule, error injection pulse.

module pyl2_data_sva
  import pyl2_pkg::*;
#(
    parameter int unsigned SB_BITS = 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     req_valid,
    input logic       [        1:0] req_op,
    input set_t                     req_set,
    input way_t                     req_way,
    input beat_t                    req_beat,
    input logic                     req_amo,
    input logic                     req_amo_double,
    input logic       [        2:0] req_amo_offset_low,
    input beat_t                    req_amo_offset_beat,  // the offset's beat index
    input logic                     rd_valid,
    input logic                     access_valid,         // stage A macro access
    input logic       [SB_BITS-1:0] access_sb,
    input logic                     rmw_write_valid,      // stage W macro write
    input logic       [SB_BITS-1:0] rmw_write_sb,
    input logic                     full_write_valid,     // stage A macro write
    input word_mask_t               rd_ce,
    input word_mask_t               rd_ue,
    input logic                     inject_arm,
    input logic                     injected
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic is_read;
  logic is_rmw;
  assign is_read = req_valid && (req_op != DATA_WRITE);
  assign is_rmw  = req_valid && (req_op == DATA_RMW);

  logic is_scrub;
  logic is_newer_write;
  assign is_scrub = req_valid && (req_op == DATA_SCRUB);
  assign is_newer_write = req_valid && (req_op == DATA_WRITE || req_op == DATA_RMW);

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

  // Scrubs in flight by age (requested i+1 cycles ago): cancelled by a WRITE or RMW of
  // the same word up to RMW_LAT-1 cycles later, rewritten only if the read was correctable
  typedef struct packed {
    logic  valid;
    set_t  set;
    way_t  way;
    beat_t beat;
    logic  cancelled;
    logic  correctable;
  } scrub_ref_t;
  localparam int unsigned SCRUB_AGES = RMW_LAT + 1;  // the write is in the cycle after age RMW_LAT
  scrub_ref_t [SCRUB_AGES-1:0] scrub_age;
  scrub_ref_t [SCRUB_AGES-1:0] scrub_next;

  always_comb begin
    scrub_next[0] = '{is_scrub, req_set, req_way, req_beat, 1'b0, 1'b0};
    for (int unsigned i = 1; i < SCRUB_AGES; i++) begin
      scrub_next[i] = scrub_age[i-1];
      // age i-1 seen this cycle is i cycles old: a write request now is i cycles behind it
      if (i < RMW_LAT && is_newer_write && scrub_age[i-1].set == req_set &&
          scrub_age[i-1].way == req_way && scrub_age[i-1].beat == req_beat) begin
        scrub_next[i].cancelled = 1'b1;
      end
      if (i == DATA_RD_LAT) scrub_next[i].correctable = (|rd_ce) && !(|rd_ue);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) scrub_age <= '0;
    else scrub_age <= scrub_next;
  end

  logic scrub_writes_now;  // the scrub requested RMW_LAT + 1 cycles ago is due to write
  assign scrub_writes_now = scrub_age[SCRUB_AGES-1].valid && !scrub_age[SCRUB_AGES-1].cancelled &&
      scrub_age[SCRUB_AGES-1].correctable;

  scrub_rewrites_only_correctable_uncancelled :
  assert property (scrub_age[SCRUB_AGES-1].valid |-> rmw_write_valid == scrub_writes_now);

  rmw_write_only_for_rmw_or_scrub :
  assert property (rmw_write_valid |-> $past(
      req_valid && (req_op == DATA_RMW || req_op == DATA_SCRUB), RMW_LAT + 1
  ));

  rmw_always_writes :
  assert property (is_rmw |-> ##(RMW_LAT+1) rmw_write_valid);

  // Error injection: a pulse in a write cycle while armed, and every armed write takes it
  injected_only_on_armed_write :
  assert property (injected |-> inject_arm && (rmw_write_valid || full_write_valid));

  armed_write_is_injected :
  assert property (inject_arm && (rmw_write_valid || full_write_valid) |-> injected);

  one_access_per_subbank :
  assert property (access_valid && rmw_write_valid |-> access_sb != rmw_write_sb);

  no_access_inside_rmw_window :
  assert property (req_valid |-> !hazard);

  legal_op :
  assert property (req_valid |-> !$isunknown(req_op));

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
    .rmw_write_sb       (w_sb_q),
    .full_write_valid   (a_write),
    .rd_ce              (data.rd_ce),
    .rd_ue              (data.rd_ue),
    .inject_arm         (inject_arm_i && !inject_tag_i),  // TAG: the tag array takes it
    .injected           (injected_o)
);
