// I/O adapter write side: AW intake, W beats counted against AWLEN and merged into line
// buffers (one line operation per line a burst touches), and B in burst order once every
// line is written.

module pyl2_dma_write
  import pyl2_pkg::*;
  import pyl2_dma_pkg::*;
#(
    // Line buffers: one per adapter tag; fewer only in a reduced-size unit layout
    parameter int unsigned BUFFERS = DIR_TAGS
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  DMA_ID_BITS-1:0] dma_awid_i,
    input  logic [    ADDR_BITS-1:0] dma_awaddr_i,
    input  logic [        LEN_W-1:0] dma_awlen_i,
    input  logic [              2:0] dma_awsize_i,
    input  logic [              1:0] dma_awburst_i,
    input  logic                     dma_awvalid_i,
    output logic                     dma_awready_o,
    input  logic [DMA_DATA_BITS-1:0] dma_wdata_i,
    input  logic [DMA_STRB_BITS-1:0] dma_wstrb_i,
    input  logic                     dma_wlast_i,
    input  logic                     dma_wvalid_i,
    output logic                     dma_wready_o,
    output logic [  DMA_ID_BITS-1:0] dma_bid_o,
    output logic [              1:0] dma_bresp_o,
    output logic                     dma_bvalid_o,
    input  logic                     dma_bready_i,

    // Closed line buffers, one a cycle, to the bank request queues
    output logic     op_valid_o,
    output tag_idx_t op_idx_o,
    output line_t    op_line_o,

    output line_t [BUFFERS-1:0] tag_line_o,

    // Write-byte lookups and completions, per bank
    input  tag_idx_t   [BANKS-1:0] lookup_idx_i,
    input  beat_t      [BANKS-1:0] lookup_beat_i,
    output beat_data_t [BANKS-1:0] lookup_data_o,
    output beat_strb_t [BANKS-1:0] lookup_strb_o,
    input  logic       [BANKS-1:0] done_valid_i,
    input  tag_idx_t   [BANKS-1:0] done_idx_i,
    input  logic       [BANKS-1:0] done_error_i,

    // DMA protocol error: a burst refused with no access (on AW, combinational) or a W beat
    // count that differs from AWLEN+1 (registered; AW waits while it is out)
    output err_rpt_t err_o
);
  localparam int unsigned BURST_PTR_W = $clog2(WBURSTS);
  localparam int unsigned BURST_COUNT_W = $clog2(WBURSTS + 1);

  typedef logic [BURST_PTR_W-1:0] burst_ptr_t;
  typedef logic [LINE_BYTES-1:0][7:0] line_bytes_t;
  typedef logic [LINE_BYTES-1:0] line_strb_t;

  logic running_q;  // readies stay low in reset

  always_ff @(posedge clk_i) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Burst table, in AW order: W fills from w_ptr, B leaves from b_ptr
  // ---------------------------------------------------------------------------
  burst_t bursts_q[WBURSTS];
  logic [WBURSTS-1:0] all_issued_q;  // every line operation of the burst was sent
  logic [WBURSTS-1:0] error_q;
  logic [WBURSTS-1:0][OPS_W-1:0] issued_q;
  logic [WBURSTS-1:0][OPS_W-1:0] done_q;
  burst_ptr_t aw_ptr_q;
  burst_ptr_t w_ptr_q;
  burst_ptr_t b_ptr_q;
  logic [BURST_COUNT_W-1:0] used_q;  // AW taken, B not yet
  logic [BURST_COUNT_W-1:0] w_pending_q;  // AW taken, WLAST not yet

  logic aw_take;
  logic b_take;
  burst_t aw_burst;

  assign aw_burst = burst_of(dma_awid_i, dma_awaddr_i, dma_awlen_i, dma_awsize_i, dma_awburst_i);
  err_rpt_t count_err_q;  // W beat count error of the previous cycle

  assign dma_awready_o = running_q && (used_q != BURST_COUNT_W'(WBURSTS)) && !count_err_q.valid;
  assign aw_take = dma_awvalid_i && dma_awready_o;

  // AW is held while a count error goes out, so the two reports never meet
  always_comb begin
    if (count_err_q.valid) begin
      err_o = count_err_q;
    end else begin
      err_o = '0;
      err_o.valid = aw_take && aw_burst.illegal;
      err_o.kind = ERR_PROTOCOL;
      err_o.line = line_of_addr(dma_awaddr_i);
    end
  end

  // ---------------------------------------------------------------------------
  // W walker: the address of each beat comes from the burst, not from W
  // ---------------------------------------------------------------------------
  burst_t w_burst;
  logic w_first_q;
  logic [ADDR_BITS-1:0] w_addr_q;
  logic [ADDR_BITS-1:0] beat_addr;
  line_t beat_line;
  logic w_have;
  logic w_take;
  logic w_data;  // a taken beat inside the burst's AWLEN+1
  logic w_take_legal;
  logic w_done_burst;

  // Beat count against AWLEN: the data ends at beat AWLEN or at an earlier WLAST; beats after
  // beat AWLEN are taken and dropped up to WLAST. Either mismatch makes B SLVERR.
  logic [LEN_W-1:0] w_count_q;  // data beats of the W burst taken so far
  logic w_drop_q;  // past beat AWLEN with no WLAST yet
  logic count_end;
  logic data_last;
  logic w_early;
  logic w_late;

  // The open line buffer takes beats until the burst leaves its line or ends. A WRAP that
  // will come back to its first line holds that buffer aside, so each line is one operation.
  logic open_valid_q;
  logic open_last_q;  // its burst's last beat is in: close next cycle
  logic open_first_q;  // it holds the burst's first line
  tag_idx_t open_idx_q;
  line_t open_line_q;
  burst_ptr_t open_burst_q;
  logic held_valid_q;
  tag_idx_t held_idx_q;
  line_t held_line_q;
  logic same_line;
  logic to_held;
  logic alloc;
  logic reopen;
  logic park;
  logic close;
  logic held_flush_q;  // an early end left the held buffer: send it next, W waits
  logic held_issue;

  logic [BUFFERS-1:0] free_q;
  tag_idx_t alloc_idx;
  burst_ptr_t tag_burst_q[BUFFERS];
  line_t [BUFFERS-1:0] tag_line_q;

  assign w_burst = bursts_q[w_ptr_q];
  assign w_have = (w_pending_q != '0);
  assign beat_addr = w_first_q ? w_burst.addr : w_addr_q;
  assign beat_line = line_of_addr(beat_addr);
  assign same_line = open_valid_q && !open_last_q && (open_line_q == beat_line);
  assign to_held = !same_line && held_valid_q && (held_line_q == beat_line);
  assign dma_wready_o = w_have && !held_flush_q &&
      (w_drop_q || w_burst.illegal || same_line || to_held || (free_q != '0));
  assign w_take = dma_wvalid_i && dma_wready_o;
  assign w_data = w_take && !w_drop_q;
  assign w_take_legal = w_data && !w_burst.illegal;
  assign w_done_burst = w_take && dma_wlast_i;
  assign count_end = (w_count_q == w_burst.len);
  assign data_last = dma_wlast_i || count_end;
  assign w_early = w_data && dma_wlast_i && !count_end;
  assign w_late = w_data && count_end && !dma_wlast_i;
  assign alloc = w_take_legal && !same_line && !to_held;
  assign reopen = w_take_legal && to_held;
  assign park = open_valid_q && !open_last_q && open_first_q && wrap_returns(w_burst) && alloc;
  assign close = open_valid_q && (open_last_q || ((alloc || reopen) && !park));
  assign held_issue = held_flush_q && !close;

  always_comb begin
    alloc_idx = '0;
    for (int i = BUFFERS - 1; i >= 0; i--) begin
      if (free_q[i]) alloc_idx = tag_idx_t'(i);
    end
  end

  assign op_valid_o = close || held_issue;
  assign op_idx_o   = close ? open_idx_q : held_idx_q;
  assign op_line_o  = close ? open_line_q : held_line_q;
  assign tag_line_o = tag_line_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_first_q <= 1'b1;
      w_addr_q <= '0;
      w_count_q <= '0;
      w_drop_q <= 1'b0;
      held_flush_q <= 1'b0;
      open_valid_q <= 1'b0;
      open_last_q <= 1'b0;
      open_first_q <= 1'b0;
      open_idx_q <= '0;
      open_line_q <= '0;
      open_burst_q <= '0;
      held_valid_q <= 1'b0;
      held_idx_q <= '0;
      held_line_q <= '0;
    end else begin
      if (w_data) begin
        w_first_q <= data_last;
        w_addr_q  <= next_addr(beat_addr, w_burst);
        w_count_q <= data_last ? '0 : w_count_q + 1'b1;
      end
      if (w_late) w_drop_q <= 1'b1;
      else if (w_done_burst) w_drop_q <= 1'b0;
      // A WRAP that ends before it comes back to its first line: that line goes out too
      if (w_take_legal && data_last && (park || (held_valid_q && !reopen))) held_flush_q <= 1'b1;
      else if (held_issue) held_flush_q <= 1'b0;
      if (park) begin
        held_valid_q <= 1'b1;
        held_idx_q   <= open_idx_q;
        held_line_q  <= open_line_q;
      end else if (reopen || held_issue) begin
        held_valid_q <= 1'b0;
      end
      if (alloc || reopen) begin
        open_valid_q <= 1'b1;
        open_last_q  <= data_last;
        open_first_q <= alloc && w_first_q;
        open_idx_q   <= reopen ? held_idx_q : alloc_idx;
        open_line_q  <= beat_line;
        open_burst_q <= w_ptr_q;
      end else if (close) begin
        open_valid_q <= 1'b0;
        open_last_q  <= 1'b0;
      end else if (w_take_legal) begin
        open_last_q <= data_last;
      end
    end
  end

  // Per-tag burst and line: written at allocation, read until the tag's done
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      tag_burst_q[alloc_idx] <= w_ptr_q;
      tag_line_q[alloc_idx]  <= beat_line;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (done_valid_i[b]) free_q[done_idx_i[b]] <= 1'b1;
      end
      if (alloc) free_q[alloc_idx] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Line buffers: flops, one write port (W), one read port per bank
  // ---------------------------------------------------------------------------
  line_bytes_t buf_data_q[BUFFERS];
  line_strb_t buf_strb_q[BUFFERS];
  tag_idx_t write_idx;
  logic [CHUNK_W-1:0] chunk;
  lane_mask_t lanes;
  line_strb_t placed;

  assign write_idx = alloc ? alloc_idx : (reopen ? held_idx_q : open_idx_q);
  assign chunk = beat_addr[OFFSET_BITS-1:LANE_BITS];
  assign lanes = lane_mask(beat_addr[LANE_BITS-1:0], w_burst.size) & dma_wstrb_i;
  assign placed = line_strb_t'(lanes) << (chunk * DMA_STRB_BITS);

  // Strobes start from this beat's at allocation, so no reset is needed
  always_ff @(posedge clk_i) begin
    if (w_take_legal) begin
      for (int i = 0; i < DMA_STRB_BITS; i++) begin
        if (lanes[i]) buf_data_q[write_idx][chunk*DMA_STRB_BITS+i] <= dma_wdata_i[i*8+:8];
      end
      buf_strb_q[write_idx] <= alloc ? placed : (buf_strb_q[write_idx] | placed);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_lookup
    line_bytes_t lookup_line;
    line_strb_t  lookup_line_strb;
    assign lookup_line = buf_data_q[lookup_idx_i[b]];
    assign lookup_line_strb = buf_strb_q[lookup_idx_i[b]];
    assign lookup_data_o[b] = lookup_line[lookup_beat_i[b]*STRB_BITS+:STRB_BITS];
    assign lookup_strb_o[b] = lookup_line_strb[lookup_beat_i[b]*STRB_BITS+:STRB_BITS];
  end

  // ---------------------------------------------------------------------------
  // Burst bookkeeping and B
  // ---------------------------------------------------------------------------
  logic [WBURSTS-1:0][BANKS:0] done_add;  // completions of each burst this cycle
  logic [DMA_ID_BITS-1:0] b_id;
  logic b_illegal;

  always_comb begin
    done_add = '0;
    for (int e = 0; e < WBURSTS; e++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (done_valid_i[b] && tag_burst_q[done_idx_i[b]] == burst_ptr_t'(e)) begin
          done_add[e] = done_add[e] + 1'b1;
        end
      end
    end
  end

  assign b_id = bursts_q[b_ptr_q].id;
  assign b_illegal = bursts_q[b_ptr_q].illegal;
  // B also waits for its WLAST: a burst past AWLEN has its lines written before it
  assign dma_bvalid_o = (used_q != w_pending_q) && all_issued_q[b_ptr_q] &&
      (issued_q[b_ptr_q] == done_q[b_ptr_q]);
  assign dma_bid_o = b_id;
  assign dma_bresp_o = (b_illegal || error_q[b_ptr_q]) ? RESP_SLVERR : RESP_OKAY;
  assign b_take = dma_bvalid_o && dma_bready_i;

  always_ff @(posedge clk_i) begin
    if (aw_take) bursts_q[aw_ptr_q] <= aw_burst;
  end

  // A count error is logged with the burst's AWADDR line
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_err_q <= '0;
    end else begin
      count_err_q <= '0;
      count_err_q.valid <= w_early || w_late;
      count_err_q.kind <= ERR_PROTOCOL;
      count_err_q.line <= line_of_addr(w_burst.addr);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_ptr_q <= '0;
      w_ptr_q <= '0;
      b_ptr_q <= '0;
      used_q <= '0;
      w_pending_q <= '0;
      all_issued_q <= '0;
      error_q <= '0;
      issued_q <= '0;
      done_q <= '0;
    end else begin
      if (aw_take) aw_ptr_q <= aw_ptr_q + 1'b1;
      if (w_done_burst) w_ptr_q <= w_ptr_q + 1'b1;
      if (b_take) b_ptr_q <= b_ptr_q + 1'b1;
      used_q <= used_q + BURST_COUNT_W'(aw_take) - BURST_COUNT_W'(b_take);
      w_pending_q <= w_pending_q + BURST_COUNT_W'(aw_take) - BURST_COUNT_W'(w_done_burst);
      for (int e = 0; e < WBURSTS; e++) begin
        done_q[e] <= done_q[e] + OPS_W'(done_add[e]);
        for (int b = 0; b < BANKS; b++) begin
          if (done_valid_i[b] && done_error_i[b] && tag_burst_q[done_idx_i[b]] == burst_ptr_t'(e))
            error_q[e] <= 1'b1;
        end
      end
      if (close) begin
        issued_q[open_burst_q] <= issued_q[open_burst_q] + 1'b1;
        if (open_last_q && !held_flush_q) all_issued_q[open_burst_q] <= 1'b1;
      end else if (held_issue) begin
        issued_q[tag_burst_q[held_idx_q]] <= issued_q[tag_burst_q[held_idx_q]] + 1'b1;
        all_issued_q[tag_burst_q[held_idx_q]] <= 1'b1;
      end
      if (w_early || w_late) error_q[w_ptr_q] <= 1'b1;
      if (w_done_burst && w_burst.illegal) all_issued_q[w_ptr_q] <= 1'b1;
      // a new burst's entry is free: its B has gone
      if (aw_take) begin
        all_issued_q[aw_ptr_q] <= 1'b0;
        error_q[aw_ptr_q] <= 1'b0;
        issued_q[aw_ptr_q] <= '0;
        done_q[aw_ptr_q] <= '0;
      end
    end
  end

endmodule
