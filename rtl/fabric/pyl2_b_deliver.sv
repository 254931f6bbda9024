// B delivery: each bank's multicast probe waits in a hold register whose target
// bits clear as each client's B queue takes its copy; client B ports are driven
// from those queues.

module pyl2_b_deliver
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic   [BANKS-1:0] bank_valid_i,
    output logic   [BANKS-1:0] bank_ready_o,
    input  b_msg_t [BANKS-1:0] bank_msg_i,

    output logic [CLIENTS-1:0]                 client_b_valid_o,
    input  logic [CLIENTS-1:0]                 client_b_ready_i,
    output logic [CLIENTS-1:0][B_OPCODE_W-1:0] client_b_opcode_o,
    output logic [CLIENTS-1:0][ ADDR_BITS-1:0] client_b_address_o
);
  localparam int unsigned QUEUE_DEPTH = 2;

  typedef struct packed {
    b_opcode_e opcode;
    line_t     line;
  } probe_t;

  // A hold register per bank, rather than accepting b_in only when every target
  // queue has room in the same cycle: targets drain independently, so banks with
  // overlapping target sets cannot starve each other, and a bank's next probe
  // loads only after all copies of the previous one are queued (per-bank order).
  probe_t [BANKS-1:0] hold_q;
  client_mask_t [BANKS-1:0] pending_q;  // targets still to be queued
  client_mask_t [BANKS-1:0] delivered;  // targets queued this cycle
  logic [CLIENTS-1:0][BANKS-1:0] client_request;
  logic [CLIENTS-1:0][BANKS-1:0] client_grant;
  logic [CLIENTS-1:0][BANKS-1:0] client_pick;  // grant in use: held while the queue refuses
  logic [CLIENTS-1:0] refused_q;
  logic [CLIENTS-1:0][BANKS-1:0] refused_pick_q;
  logic [CLIENTS-1:0][BANKS-1:0] arb_request;  // the held pick alone while refused
  logic [CLIENTS-1:0] queue_in_valid;
  logic [CLIENTS-1:0] queue_in_ready;
  probe_t [CLIENTS-1:0] queue_in;
  probe_t [CLIENTS-1:0] queue_out;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    client_mask_t pending_next;

    // Ready when the register is empty or its last targets are queued now
    assign pending_next = pending_q[b] & ~delivered[b];
    assign bank_ready_o[b] = (pending_next == '0);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        pending_q[b] <= '0;
      end else if (bank_valid_i[b] && bank_ready_o[b]) begin
        pending_q[b] <= bank_msg_i[b].targets;  // no targets: nothing to deliver
      end else begin
        pending_q[b] <= pending_next;
      end
    end

    always_ff @(posedge clk_i) begin
      if (bank_valid_i[b] && bank_ready_o[b]) begin
        hold_q[b] <= '{opcode: bank_msg_i[b].opcode, line: bank_msg_i[b].line};
      end
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    logic [BANK_W-1:0] unused_grant_index;
    logic [$clog2(QUEUE_DEPTH+1)-1:0] unused_count;

    for (genvar b = 0; b < BANKS; b++) begin : g_request
      assign client_request[c][b] = pending_q[b][c];
      assign delivered[b][c] = client_pick[c][b] && queue_in_ready[c];
    end

    // A refused queue input keeps its bank, so the payload holds until taken
    assign client_pick[c] = refused_q[c] ? refused_pick_q[c] : client_grant[c];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        refused_q[c] <= 1'b0;
        refused_pick_q[c] <= '0;
      end else begin
        refused_q[c] <= queue_in_valid[c] && !queue_in_ready[c];
        refused_pick_q[c] <= client_pick[c];
      end
    end

    // While refused, the arbiter sees only the held pick, so the delivery that ends the
    // refusal moves the priority past that bank: a queue that takes one copy in two
    // cycles still rotates among the banks
    assign arb_request[c] = refused_q[c] ? refused_pick_q[c] : client_request[c];

    pyl2_rr_arb #(
        .N(BANKS)
    ) u_rr (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(arb_request[c]),
        .advance_i(queue_in_ready[c]),
        .grant_o(client_grant[c]),
        .grant_index_o(unused_grant_index)
    );

    assign queue_in_valid[c] = client_request[c] != '0;

    always_comb begin
      queue_in[c] = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (client_pick[c][b]) queue_in[c] = queue_in[c] | hold_q[b];
      end
    end

    pyl2_fifo #(
        .T(probe_t),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(queue_in_valid[c]),
        .in_ready_o(queue_in_ready[c]),
        .in_data_i(queue_in[c]),
        .out_valid_o(client_b_valid_o[c]),
        .out_ready_i(client_b_ready_i[c]),
        .out_data_o(queue_out[c]),
        .count_o(unused_count)
    );

    assign client_b_opcode_o[c]  = queue_out[c].opcode;
    assign client_b_address_o[c] = {queue_out[c].line, {OFFSET_BITS{1'b0}}};
  end

endmodule
