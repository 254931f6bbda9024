// Maintenance engine: turns a CMO_CMD into per-bank line operations (one by address,
// one by set/way, or a set/way walk of every bank in parallel), counts their ends and
// holds DONE until every writeback live at the last end has its memory B.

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

  typedef enum logic [1:0] {
    PH_IDLE  = 2'd0,
    PH_RUN   = 2'd1,  // issuing and counting line operations
    PH_DRAIN = 2'd2,  // waiting for the B of the writebacks live at the last end
    PH_END   = 2'd3   // report
  } phase_e;

  phase_e phase_q;
  logic error_q;
  logic finish_q;
  logic [1:0] scope_q;

  // Registered bank reports
  logic [BANKS-1:0] take;
  logic [BANKS-1:0][1:0] done_q;
  logic [BANKS-1:0] bank_err_q;
  logic [BANKS-1:0][WB_ENTRIES-1:0] await_q;
  logic [BANKS-1:0][WB_ENTRIES-1:0] b_done_q;

  // Per-bank issue state
  logic [BANKS-1:0] todo_q;  // operations left to issue
  logic [BANKS-1:0][COUNT_W-1:0] inflight_q;
  logic [BANKS-1:0] req_valid;
  req_t [BANKS-1:0] req_q;
  set_t [BANKS-1:0] walk_set_q;
  way_t [BANKS-1:0] walk_way_q;
  logic [BANKS-1:0][WB_ENTRIES-1:0] snap_q;  // writebacks DONE waits for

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

  function automatic req_t cmo_req(input req_kind_e kind, input logic by_way, input line_t line,
                                   input way_t way);
    req_t req;
    req = '0;
    req.kind = kind;
    req.line = line;
    req.cmo_by_way = by_way;
    req.way = way;
    return req;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-bank issue and counting
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0] bank_idle;  // nothing left to issue, nothing in flight
  logic all_idle;
  logic run_over;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic walk_last;
    set_t next_set;
    way_t next_way;
    logic [COUNT_W-1:0] ends;

    assign req_valid[b] = (phase_q == PH_RUN) && todo_q[b] && (32'(inflight_q[b]) < LIMIT);
    assign bank_cmo[b].req_valid = req_valid[b];
    assign bank_cmo[b].req = req_q[b];
    assign take[b] = bank_cmo[b].take;

    // Walk: set fastest, so consecutive operations rotate over the tag sub-banks
    assign walk_last = (32'(walk_set_q[b]) == SETS - 1) && (32'(walk_way_q[b]) == WAYS - 1);
    assign next_set = set_t'(32'(walk_set_q[b]) + 1);  // wraps at SETS (a power of two)
    assign next_way = (32'(walk_set_q[b]) == SETS - 1) ? way_t'(32'(walk_way_q[b]) + 1) :
        walk_way_q[b];
    assign ends = COUNT_W'(done_q[b][0]) + COUNT_W'(done_q[b][1]);
    assign bank_idle[b] = !todo_q[b] && (inflight_q[b] == '0);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        todo_q[b] <= 1'b0;
        inflight_q[b] <= '0;
        done_q[b] <= '0;
        bank_err_q[b] <= 1'b0;
        await_q[b] <= '0;
        b_done_q[b] <= '0;
        snap_q[b] <= '0;
      end else begin
        done_q[b] <= bank_cmo[b].done;
        bank_err_q[b] <= bank_cmo[b].error;
        await_q[b] <= bank_cmo[b].wb_await_b;
        b_done_q[b] <= bank_cmo[b].wb_b_done;
        inflight_q[b] <= inflight_q[b] + COUNT_W'(take[b]) - ends;
        if (phase_q == PH_IDLE && start_i && !cmd_bad) begin
          todo_q[b] <= (cmd_i.scope == CMO_SCOPE_ALL) || (cmd_bank == bank_t'(b));
        end else if (take[b] && ((scope_q != CMO_SCOPE_ALL) || walk_last)) begin
          todo_q[b] <= 1'b0;
        end
        // Writebacks live when the last operation ended; each clears with its B
        if (run_over) snap_q[b] <= await_q[b] & ~b_done_q[b];
        else snap_q[b] <= snap_q[b] & ~b_done_q[b];
      end
    end

    // Payload: loaded at the start and advanced with each take
    always_ff @(posedge clk_i) begin
      if (phase_q == PH_IDLE && start_i) begin
        walk_set_q[b] <= '0;
        walk_way_q[b] <= '0;
        unique case (cmd_i.scope)
          CMO_SCOPE_ADDR: req_q[b] <= cmo_req(cmd_kind, 1'b0, cmd_i.line, '0);
          CMO_SCOPE_SETWAY:
          req_q[b] <= cmo_req(
              cmd_kind, 1'b1, line_of_tag(bank_t'(b), '0, cmd_i.set), way_t'(cmd_i.way)
          );
          default: req_q[b] <= cmo_req(cmd_kind, 1'b1, line_of_tag(bank_t'(b), '0, '0), '0);
        endcase
      end else if (take[b] && (scope_q == CMO_SCOPE_ALL)) begin
        walk_set_q[b] <= next_set;
        walk_way_q[b] <= next_way;
        req_q[b].line <= line_of_tag(bank_t'(b), '0, next_set);
        req_q[b].way  <= next_way;
      end
    end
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
      scope_q  <= '0;
    end else begin
      finish_q <= 1'b0;
      if (phase_q != PH_IDLE && (bank_err_q != '0)) error_q <= 1'b1;
      unique case (phase_q)
        PH_IDLE: begin
          if (start_i) begin
            phase_q <= cmd_bad ? PH_END : PH_RUN;
            error_q <= cmd_bad;
            scope_q <= cmd_i.scope;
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

  assign finish_o = finish_q;
  assign error_o  = error_q;

endmodule
