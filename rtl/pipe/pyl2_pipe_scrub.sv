// Scrub source of one bank: a queue of beats whose reads were corrected, a walker over
// (set, way, beat) under SCRUB_EN, and the SCRUB_INTERVAL counter for forced S0 slots,
// with the registered distance to them that S0 reserves by.

module pyl2_pipe_scrub
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic enable_i,  // CTRL.SCRUB_EN: walk, and forced slots
    input logic [15:0] interval_i,  // forced slot after max(this, SCRUB_MIN) cycles; 0: none

    // S5: a demand, victim or AMO read was corrected in this beat
    input logic  push_i,
    input set_t  push_set_i,
    input way_t  push_way_i,
    input beat_t push_beat_i,

    // S0 candidate
    output logic         valid_o,
    output scrub_sched_t sched_o,  // forced slot: due, and how far off
    output scrub_pos_t   pos_o,    // held while the forced slot is near
    input  logic         take_i,

    // S2 result of a queued reread: done (issued, or the way is empty) or retry later
    input logic                   s2_queue_i,
    input logic [SCRUB_QID_W-1:0] s2_qid_i,
    input logic                   s2_retry_i,

    output logic [SCRUB_QUEUE-1:0] queue_valid_o  // checker
);
  localparam int unsigned WAY_LAST = WAYS - 1;
  localparam int unsigned BEAT_LAST = BEATS - 1;

  scrub_until_t until_q;  // cycles until the forced slot, registered

  // ---------------------------------------------------------------------------
  // Queue: unordered entries; one queued reread in flight at a time
  // ---------------------------------------------------------------------------
  typedef struct packed {
    set_t  set;
    way_t  way;
    beat_t beat;
  } entry_t;

  entry_t [SCRUB_QUEUE-1:0] entry_q;
  logic [SCRUB_QUEUE-1:0] entry_valid_q;
  logic [SCRUB_QID_W-1:0] next_q;  // round-robin start, so a locked entry does not block others
  logic in_flight_q;

  logic [SCRUB_QUEUE-1:0] free_mask;
  logic push_ok;
  logic [SCRUB_QID_W-1:0] push_id;
  logic queue_pick;  // registered choice of the candidate: a queued beat, else the walk
  logic [SCRUB_QID_W-1:0] pick_id;
  logic [SCRUB_QUEUE-1:0] entry_valid_d;
  logic [SCRUB_QID_W-1:0] next_d;
  logic in_flight_d;
  logic queue_live;  // the choice next cycle, from the next queue state
  logic [SCRUB_QID_W-1:0] live_id;
  logic hold_pick;

  always_comb begin
    free_mask = ~entry_valid_q;
    push_ok   = push_i && (free_mask != '0);  // a full queue drops the new beat
    push_id   = '0;
    for (int i = SCRUB_QUEUE - 1; i >= 0; i--) begin
      if (free_mask[i]) push_id = SCRUB_QID_W'(i);
    end
    entry_valid_d = entry_valid_q;
    next_d = next_q;
    in_flight_d = in_flight_q;
    if (take_i && queue_pick) in_flight_d = 1'b1;
    if (s2_queue_i) begin
      in_flight_d = 1'b0;
      next_d = s2_qid_i + 1'b1;
      if (!s2_retry_i) entry_valid_d[s2_qid_i] = 1'b0;
    end
    if (push_ok) entry_valid_d[push_id] = 1'b1;
    // First valid entry at or after next_d
    queue_live = !in_flight_d && (entry_valid_d != '0);
    live_id = '0;
    for (int k = SCRUB_QUEUE - 1; k >= 0; k--) begin
      if (entry_valid_d[SCRUB_QID_W'(next_d+SCRUB_QID_W'(k))]) begin
        live_id = SCRUB_QID_W'(next_d + SCRUB_QID_W'(k));
      end
    end
  end

  // Near a forced slot S0 has reserved for this candidate's sub-bank: keep it until taken
  // (an entry so held is not in flight, so it stays valid)
  assign hold_pick = !take_i && (until_q <= scrub_until_t'(SCRUB_LEAD));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      next_q <= '0;
      in_flight_q <= 1'b0;
      queue_pick <= 1'b0;
      pick_id <= '0;
    end else begin
      entry_valid_q <= entry_valid_d;
      next_q <= next_d;
      in_flight_q <= in_flight_d;
      if (!hold_pick) begin
        queue_pick <= queue_live;
        pick_id <= live_id;
      end
    end
  end

  // Entry payload needs no reset: read only under its valid bit
  always_ff @(posedge clk_i) begin
    if (push_ok) entry_q[push_id] <= '{set: push_set_i, way: push_way_i, beat: push_beat_i};
  end

  // ---------------------------------------------------------------------------
  // Walker: set fastest, so consecutive beats rotate over the sub-banks
  // ---------------------------------------------------------------------------
  set_t  walk_set_q;
  way_t  walk_way_q;
  beat_t walk_beat_q;
  logic  walk_take;

  assign walk_take = take_i && !queue_pick;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_set_q  <= '0;
      walk_way_q  <= '0;
      walk_beat_q <= '0;
    end else if (walk_take) begin
      walk_set_q <= walk_set_q + 1'b1;  // SETS is a power of two
      if (walk_set_q == set_t'(SETS - 1)) begin
        if (walk_way_q == way_t'(WAY_LAST)) begin
          walk_way_q  <= '0;
          walk_beat_q <= (walk_beat_q == beat_t'(BEAT_LAST)) ? '0 : walk_beat_q + 1'b1;
        end else begin
          walk_way_q <= walk_way_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Forced slot after max(interval_i, SCRUB_MIN) cycles without a take, while enabled
  // ---------------------------------------------------------------------------
  logic [15:0] interval;  // from the register: a compare and a select
  logic [15:0] count_q;
  logic [15:0] count_d;
  logic due_q;
  logic due_d;
  scrub_until_t until_next_q;
  scrub_until_t until_d;
  scrub_until_t until_next_d;
  logic [17:0] left;  // cycles until due, from the next edge

  function automatic scrub_until_t saturate(input logic [17:0] cycles);
    return (cycles >= 18'(SCRUB_FAR)) ? scrub_until_t'(SCRUB_FAR) : scrub_until_t'(cycles);
  endfunction

  assign interval = ((interval_i != '0) && (interval_i < 16'(SCRUB_MIN))) ? 16'(SCRUB_MIN) :
      interval_i;

  always_comb begin
    count_d = count_q;
    due_d   = due_q;
    if (!enable_i || (interval == '0) || take_i) begin
      count_d = '0;
      due_d   = 1'b0;
    end else if (!due_q) begin
      if (count_q + 1'b1 >= interval) begin
        count_d = '0;
        due_d   = 1'b1;
      end else begin
        count_d = count_q + 1'b1;
      end
    end
    // A lowered interval makes the slot due at the next count
    left = (count_d < interval) ? 18'(interval) - 18'(count_d) : 18'd1;
    if (!enable_i || (interval == '0)) begin
      until_d = scrub_until_t'(SCRUB_FAR);
      until_next_d = scrub_until_t'(SCRUB_FAR);
    end else if (due_d) begin
      until_d = '0;
      // a due slot may wait for C or MSHR work: the next is at least interval + 1 away
      until_next_d = saturate(18'(interval) + 18'd1);
    end else begin
      until_d = saturate(left);
      until_next_d = saturate(left + 18'(interval) + 18'd1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
      due_q <= 1'b0;
      until_q <= scrub_until_t'(SCRUB_FAR);
      until_next_q <= scrub_until_t'(SCRUB_FAR);
    end else begin
      count_q <= count_d;
      due_q <= due_d;
      until_q <= until_d;
      until_next_q <= until_next_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate: a queued beat first, else the walk
  // ---------------------------------------------------------------------------
  assign valid_o = queue_pick || enable_i;
  assign sched_o = '{due: due_q && valid_o, to_due: until_q, to_next: until_next_q};

  always_comb begin
    pos_o = '0;
    if (queue_pick) begin
      pos_o.set  = entry_q[pick_id].set;
      pos_o.way  = entry_q[pick_id].way;
      pos_o.beat = entry_q[pick_id].beat;
      pos_o.qid  = pick_id;
    end else begin
      pos_o.set  = walk_set_q;
      pos_o.way  = walk_way_q;
      pos_o.beat = walk_beat_q;
      pos_o.walk = 1'b1;
    end
  end

  assign queue_valid_o = entry_valid_q;

endmodule
