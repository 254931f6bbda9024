// Per-bank stride prefetcher: one stream per client (PF_STREAMS = CLIENTS, indexed by the
// client, so no search or replacement) over bank-local line indices, trained on demand
// misses and first hits of prefetched lines; a confirmed stride keeps up to PF_DEGREE
// prefetches ahead, inside the 4 KiB page of the last miss.

module pyl2_pf
  import pyl2_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input bank_t bank_id_i,
    input logic  enable_i,   // CTRL.PF_EN

    // training: a demand acquire or atomic that missed, or hit a prefetched line (S2)
    input logic    train_valid_i,
    input client_t train_client_i,
    input line_t   train_line_i,

    // prefetch request to S0 (an MSHR is reserved when S0 takes it)
    output logic pf_valid_o,
    output req_t pf_req_o,
    input  logic pf_take_i
);
  localparam int unsigned STREAM_W = width_of(PF_STREAMS);
  localparam int unsigned BUDGET_W = $clog2(PF_DEGREE + 1);
  localparam int unsigned PAGE_SHIFT = 6 - BANK_BITS;  // 64 lines a page, BANKS of them here

  typedef logic signed [PF_STRIDE_W-1:0] stride_t;
  typedef logic [STREAM_W-1:0] stream_id_t;
  typedef logic [BUDGET_W-1:0] budget_t;

  function automatic logic same_page(input idx_t a, input idx_t b);
    return (a >> PAGE_SHIFT) == (b >> PAGE_SHIFT);
  endfunction

  // a - b fits a nonzero stride
  function automatic logic stride_fits(input idx_t a, input idx_t b);
    idx_t diff = a - b;
    logic [IDX_W-PF_STRIDE_W:0] top = diff[IDX_W-1:PF_STRIDE_W-1];
    return ((top == '0) || (top == '1)) && (diff != '0);
  endfunction

  function automatic idx_t step(input idx_t idx, input stride_t stride);
    return idx + idx_t'(signed'(stride));  // sign-extended add
  endfunction

  // ---------------------------------------------------------------------------
  // Training input, registered
  // ---------------------------------------------------------------------------
  logic train_valid_q;
  client_t train_client_q;
  idx_t train_idx_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) train_valid_q <= 1'b0;
    else train_valid_q <= train_valid_i && enable_i;
  end

  always_ff @(posedge clk_i) begin
    train_client_q <= train_client_i;
    train_idx_q <= idx_of(train_line_i);
  end

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  logic [PF_STREAMS-1:0] valid_q;  // the client has trained since reset
  idx_t [PF_STREAMS-1:0] last_q;  // index of the last training event
  stride_t [PF_STREAMS-1:0] stride_q;
  logic [PF_STREAMS-1:0] confirmed_q;  // the last two deltas were equal
  idx_t [PF_STREAMS-1:0] next_q;  // next line to prefetch
  budget_t [PF_STREAMS-1:0] budget_q;  // prefetches still to issue

  // output candidate
  logic out_valid_q;
  stream_id_t out_stream_q;
  idx_t out_idx_q;
  client_t out_client_q;

  logic take;
  assign take = pf_take_i && out_valid_q;

  // Stream s is client s's: a decode of the client, no compare over streams
  logic [PF_STREAMS-1:0] train_here;  // this stream's client trains now
  logic [PF_STREAMS-1:0] match;  // ... and the stream is live
  logic [PF_STREAMS-1:0] start;  // ... for the first time
  always_comb begin
    for (int s = 0; s < PF_STREAMS; s++) begin
      train_here[s] = train_valid_q && (train_client_q == client_t'(s));
    end
  end
  assign match = train_here & valid_q;
  assign start = train_here & ~valid_q;

  // next state per stream: the take's advance first, then training on top
  idx_t [PF_STREAMS-1:0] next_d;
  budget_t [PF_STREAMS-1:0] budget_d;
  stride_t [PF_STREAMS-1:0] stride_d;
  logic [PF_STREAMS-1:0] confirmed_d;
  idx_t [PF_STREAMS-1:0] last_d;

  always_comb begin
    for (int s = 0; s < PF_STREAMS; s++) begin
      idx_t delta;
      logic fits;
      logic repeats;
      logic ahead_ok;
      next_d[s] = next_q[s];
      budget_d[s] = budget_q[s];
      stride_d[s] = stride_q[s];
      confirmed_d[s] = confirmed_q[s];
      last_d[s] = last_q[s];
      if (take && (out_stream_q == stream_id_t'(s)) && (next_q[s] == out_idx_q) &&
          (budget_q[s] != '0)) begin
        next_d[s]   = step(next_q[s], stride_q[s]);
        budget_d[s] = budget_q[s] - 1'b1;
      end
      delta = train_idx_q - last_q[s];
      fits = stride_fits(train_idx_q, last_q[s]);
      repeats = fits && (stride_t'(delta) == stride_q[s]);
      // the prefetch pointer is still ahead of this event: in a confirmed stream it
      // stays a whole number of strides ahead in the stride's direction, so a nonzero
      // fitting distance is enough
      ahead_ok = stride_fits(next_d[s], train_idx_q);
      if (match[s] && (delta != '0)) begin
        last_d[s] = train_idx_q;
        if (repeats) begin
          confirmed_d[s] = 1'b1;
          if (confirmed_q[s] && ahead_ok) begin
            // steady stream: one more ahead per event, at most PF_DEGREE
            if (budget_d[s] != budget_t'(PF_DEGREE)) budget_d[s] = budget_d[s] + 1'b1;
          end else begin
            next_d[s]   = step(train_idx_q, stride_q[s]);
            budget_d[s] = budget_t'(PF_DEGREE);
          end
        end else begin
          stride_d[s] = fits ? stride_t'(delta) : '0;
          confirmed_d[s] = 1'b0;
          budget_d[s] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
      confirmed_q <= '0;
      budget_q <= '0;
    end else if (!enable_i) begin
      budget_q <= '0;
    end else begin
      valid_q <= valid_q | start;
      confirmed_q <= confirmed_d & ~start;
      budget_q <= budget_d;
      for (int s = 0; s < PF_STREAMS; s++) begin
        if (start[s]) budget_q[s] <= '0;
      end
    end
  end

  // stream payload: read only under valid_q / confirmed_q / budget_q
  always_ff @(posedge clk_i) begin
    next_q   <= next_d;
    stride_q <= stride_d;
    last_q   <= last_d;
    for (int s = 0; s < PF_STREAMS; s++) begin
      if (start[s]) begin
        last_q[s]   <= train_idx_q;
        stride_q[s] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: round-robin over streams with budget left inside their page
  // ---------------------------------------------------------------------------
  logic [PF_STREAMS-1:0] want;
  logic [PF_STREAMS-1:0] grant;
  logic [STREAM_W-1:0] grant_index;
  logic load;

  always_comb begin
    for (int s = 0; s < PF_STREAMS; s++) begin
      want[s] = valid_q[s] && confirmed_q[s] && (budget_q[s] != '0) &&
          same_page(next_q[s], last_q[s]);
    end
  end
  assign load = enable_i && !out_valid_q && (want != '0);

  pyl2_rr_arb #(
      .N(PF_STREAMS)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(want),
      .advance_i(load),
      .grant_o(grant),
      .grant_index_o(grant_index)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (!enable_i || take) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_stream_q <= grant_index;
      out_idx_q <= next_q[grant_index];
      out_client_q <= client_t'(grant_index);
    end
  end

  always_comb begin
    pf_req_o = '0;
    pf_req_o.kind = REQ_PREFETCH;
    pf_req_o.client = out_client_q;
    pf_req_o.line = line_of(bank_id_i, out_idx_q);
  end
  assign pf_valid_o = out_valid_q && enable_i;

  logic unused_grant;
  assign unused_grant = ^grant;

endmodule
