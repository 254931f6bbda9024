// Maintenance engine: turns a CMO_CMD into per-bank line operations (one by address,
// one by set/way, or a walk of every bank in parallel: one row op per set, then set/way
// operations for the ways its answer names), counts their ends and holds DONE until
// every writeback live at the last end has its memory B.

module pyl2_cmo
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Command from the register block (CMO_CMD written while not busy)
    input  logic     start_i,
    input  cmo_cmd_t cmd_i,
    output logic     finish_o,  // the command ended (one cycle)
    output logic     error_o,   // with finish_o: it ended with ERROR

    pyl2_cmo_if.engine bank_cmo[BANKS]
);
  // Line operations in flight per bank; the rest of the MSHRs stay with demand traffic
  localparam int unsigned LIMIT = max_u(MSHRS / 2, 1);
  localparam int unsigned COUNT_W = $clog2(LIMIT + 1);
  localparam int unsigned ENDS_W = 2;  // up to three ends a cycle: two line ends, one row
  // Walk row answers queued per bank (row ops in flight count against it)
  localparam int unsigned ROWQ = 4;
  localparam int unsigned ROW_CREDIT_W = $clog2(ROWQ + 1);

  typedef enum logic [1:0] {
    PH_IDLE  = 2'd0,
    PH_RUN   = 2'd1,  // issuing and counting line operations
    PH_DRAIN = 2'd2,  // waiting for the B of the writebacks live at the last end
    PH_END   = 2'd3   // report
  } phase_e;

  phase_e phase_q;
  logic error_q;
  logic finish_q;

  // Registered bank reports
  logic [BANKS-1:0] take;
  logic [BANKS-1:0][1:0] done_q;
  logic [BANKS-1:0] row_valid_q;
  cmo_row_t [BANKS-1:0] row_q;
  logic [BANKS-1:0] bank_err_q;
  logic [BANKS-1:0][WB_ENTRIES-1:0] await_q;
  logic [BANKS-1:0][WB_ENTRIES-1:0] b_done_q;

  // Per-bank issue state
  logic [BANKS-1:0][COUNT_W-1:0] inflight_q;
  logic [BANKS-1:0] req_valid;
  logic [BANKS-1:0] offer_valid_q;  // an operation is offered to S0
  req_t [BANKS-1:0] req_q;
  logic [BANKS-1:0] walk_rows_q;  // walk: row ops left to issue
  set_t [BANKS-1:0] walk_set_q;  // walk: set of the next row op
  logic [BANKS-1:0][ROW_CREDIT_W-1:0] row_credit_q;  // row answers the queue can still take
  set_t [BANKS-1:0] cur_set_q;  // row being expanded into set/way operations
  way_mask_t [BANKS-1:0] cur_ways_q;  // its ways not yet offered
  logic [BANKS-1:0][WB_ENTRIES-1:0] snap_q;  // writebacks DONE waits for
  logic [BANKS-1:0] row_push_ready;  // checker: the row queue has a place
  // ---------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------
  logic cmd_bad;
  bank_t cmd_bank;
  req_kind_e cmd_kind;

  always_comb begin
    cmd_bad = (cmd_i.op == 2'd3) || (cmd_i.scope == 2'd3) ||
        ((cmd_i.scope == CMO_SCOPE_SETWAY) && (32'(cmd_i.way) >= WAYS));
    cmd_bank = (cmd_i.scope == CMO_SCOPE_ADDR) ? bank_of(cmd_i.line) : cmd_i.bank;
    unique case (cmd_i.op)
      CMO_OP_CLEAN: cmd_kind = REQ_CMO_CLEAN;
      CMO_OP_INVAL: cmd_kind = REQ_CMO_INVAL;
      default: cmd_kind = REQ_CMO_FLUSH;
    endcase
  end

  function automatic req_t cmo_req(input req_kind_e kind, input logic by_way, input logic row,
                                   input line_t line, input way_t way);
    req_t req;
    req = '0;
    req.kind = kind;
    req.line = line;
    req.cmo_by_way = by_way;
    req.cmo_row = row;
    req.way = way;
    return req;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-bank issue and counting
  // ---------------------------------------------------------------------------
  // A walk sends one row op per set; its answer (the ways needing an operation, the
  // held ways and those with a parity error) waits in a short queue and is expanded
  // into set/way operations, which go first so that the queue drains.
  logic [BANKS-1:0] bank_idle;  // nothing left to issue, nothing in flight
  logic all_idle;
  logic run_over;
  logic start_ok;
  req_kind_e kind_q;

  assign start_ok = (phase_q == PH_IDLE) && start_i && !cmd_bad;

  always_ff @(posedge clk_i) begin
    if (start_i && (phase_q == PH_IDLE)) kind_q <= cmd_kind;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [ENDS_W-1:0] ends;
    logic offer_free;
    logic load_line;
    logic load_row;
    way_t line_way;
    way_mask_t line_onehot;
    logic cur_last;
    logic pop_row;
    logic queue_in_ready;
    logic queue_valid;
    cmo_row_t queue_head;
    logic [$clog2(ROWQ+1)-1:0] queue_count;
    logic push_row;
    logic empty_row;

    assign req_valid[b] = (phase_q == PH_RUN) && offer_valid_q[b] && (32'(inflight_q[b]) < LIMIT);
    assign bank_cmo[b].req_valid = req_valid[b];
    assign bank_cmo[b].req = req_q[b];
    assign take[b] = bank_cmo[b].take;

    // Lowest way left in the row being expanded
    always_comb begin
      line_way = '0;
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (cur_ways_q[b][w]) line_way = way_t'(w);
      end
    end
    assign line_onehot = way_mask_t'(1) << line_way;
    assign cur_last = (cur_ways_q[b] == line_onehot);

    assign offer_free = !offer_valid_q[b] || take[b];
    assign load_line = (phase_q == PH_RUN) && offer_free && (cur_ways_q[b] != '0);
    assign load_row = (phase_q == PH_RUN) && offer_free && (cur_ways_q[b] == '0) &&
        walk_rows_q[b] && (row_credit_q[b] != '0);
    assign pop_row = queue_valid && ((cur_ways_q[b] == '0) || (load_line && cur_last));
    assign push_row = row_valid_q[b] && (row_q[b].ways != '0);
    assign empty_row = row_valid_q[b] && (row_q[b].ways == '0);

    pyl2_fifo #(
        .T(cmo_row_t),
        .DEPTH(ROWQ)
    ) u_row_queue (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(push_row),
        .in_ready_o(queue_in_ready),
        .in_data_i(row_q[b]),
        .out_valid_o(queue_valid),
        .out_ready_i(pop_row),
        .out_data_o(queue_head),
        .count_o(queue_count)
    );

    assign ends = ENDS_W'(done_q[b][0]) + ENDS_W'(done_q[b][1]) + ENDS_W'(row_valid_q[b]);
    assign bank_idle[b] = !offer_valid_q[b] && !walk_rows_q[b] && (cur_ways_q[b] == '0) &&
        !queue_valid && (inflight_q[b] == '0);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        inflight_q[b] <= '0;
        done_q[b] <= '0;
        row_valid_q[b] <= 1'b0;
        bank_err_q[b] <= 1'b0;
        await_q[b] <= '0;
        b_done_q[b] <= '0;
        snap_q[b] <= '0;
        offer_valid_q[b] <= 1'b0;
        walk_rows_q[b] <= 1'b0;
        row_credit_q[b] <= ROW_CREDIT_W'(ROWQ);
        cur_ways_q[b] <= '0;
      end else begin
        done_q[b] <= bank_cmo[b].done;
        row_valid_q[b] <= bank_cmo[b].row_valid;
        bank_err_q[b] <= bank_cmo[b].error;
        await_q[b] <= bank_cmo[b].wb_await_b;
        b_done_q[b] <= bank_cmo[b].wb_b_done;
        inflight_q[b] <= COUNT_W'(32'(inflight_q[b]) + 32'(take[b]) - 32'(ends));
        row_credit_q[b] <= ROW_CREDIT_W'(32'(row_credit_q[b]) - 32'(load_row) +
                                         32'(empty_row) + 32'(pop_row));
        if (start_ok) begin
          offer_valid_q[b] <= (cmd_i.scope != CMO_SCOPE_ALL) && (cmd_bank == bank_t'(b));
          walk_rows_q[b] <= (cmd_i.scope == CMO_SCOPE_ALL);
        end else begin
          if (take[b]) offer_valid_q[b] <= 1'b0;
          if (load_line || load_row) offer_valid_q[b] <= 1'b1;
          if (load_row && (32'(walk_set_q[b]) == SETS - 1)) walk_rows_q[b] <= 1'b0;
        end
        if (pop_row) cur_ways_q[b] <= queue_head.ways;
        else if (load_line) cur_ways_q[b] <= cur_ways_q[b] & ~line_onehot;
        // Writebacks live when the last operation ended; each clears with its B
        if (run_over) snap_q[b] <= await_q[b] & ~b_done_q[b];
        else snap_q[b] <= snap_q[b] & ~b_done_q[b];
      end
    end

    // Payload: by address and by set/way loaded at the start, walk operations as offered
    always_ff @(posedge clk_i) begin
      if (bank_cmo[b].row_valid) row_q[b] <= bank_cmo[b].row;
      if (pop_row) cur_set_q[b] <= queue_head.set;
      if (phase_q == PH_IDLE && start_i) begin
        walk_set_q[b] <= '0;
        unique case (cmd_i.scope)
          CMO_SCOPE_ADDR: req_q[b] <= cmo_req(cmd_kind, 1'b0, 1'b0, cmd_i.line, '0);
          CMO_SCOPE_SETWAY:
          req_q[b] <= cmo_req(
              cmd_kind, 1'b1, 1'b0, line_of_tag(bank_t'(b), '0, cmd_i.set), way_t'(cmd_i.way)
          );
          default: req_q[b] <= '0;
        endcase
      end else if (load_line) begin
        req_q[b] <= cmo_req(kind_q, 1'b1, 1'b0, line_of_tag(bank_t'(b), '0, cur_set_q[b]),
                            line_way);
      end else if (load_row) begin
        req_q[b] <= cmo_req(kind_q, 1'b1, 1'b1, line_of_tag(bank_t'(b), '0, walk_set_q[b]), '0);
        walk_set_q[b] <= set_t'(32'(walk_set_q[b]) + 1);  // wraps at SETS (a power of two)
      end
    end

    assign row_push_ready[b] = queue_in_ready;
    logic unused_queue;
    assign unused_queue = ^queue_count;
  end

  assign all_idle = (bank_idle == '1);
  assign run_over = (phase_q == PH_RUN) && all_idle;

  // ---------------------------------------------------------------------------
  // Command phase
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q  <= PH_IDLE;
      error_q  <= 1'b0;
      finish_q <= 1'b0;
    end else begin
      finish_q <= 1'b0;
      if (phase_q != PH_IDLE && (bank_err_q != '0)) error_q <= 1'b1;
      unique case (phase_q)
        PH_IDLE: begin
          if (start_i) begin
            phase_q <= cmd_bad ? PH_END : PH_RUN;
            error_q <= cmd_bad;
          end
        end
        PH_RUN:   if (all_idle) phase_q <= PH_DRAIN;
        PH_DRAIN: if (snap_q == '0) phase_q <= PH_END;
        default: begin
          phase_q  <= PH_IDLE;
          finish_q <= 1'b1;
        end
      endcase
    end
  end

  logic unused_checker_only;
  assign unused_checker_only = ^row_push_ready;

  assign finish_o = finish_q;
  assign error_o  = error_q;

endmodule
