// Write side of one memory port: round-robin AW over the banks, an ID pool and ID
// table, W beats taken from the banks in AW order, register slices on AW and W,
// and B routed to the bank by ID.

module pyl2_mem_wr
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Line writes of the banks that map to this port (a bank with a write in its
    // data phase on any port is masked off by the caller)
    input  logic  [BANKS-1:0]                req_valid_i,
    output logic  [BANKS-1:0]                req_ready_o,
    input  line_t [BANKS-1:0]                req_line_i,
    input  logic  [BANKS-1:0][MEM_TAG_W-1:0] req_tag_i,

    // Write data of every bank; this port takes only the banks it has queued
    input  logic       [BANKS-1:0] w_valid_i,
    output logic       [BANKS-1:0] w_ready_o,
    input  beat_data_t [BANKS-1:0] w_data_i,
    input  beat_strb_t [BANKS-1:0] w_strb_i,
    input  logic       [BANKS-1:0] w_poison_i,
    input  logic       [BANKS-1:0] w_last_i,     // checked against the beat count only
    output logic       [BANKS-1:0] data_phase_o, // bank has a write queued here for W

    // This port's B lane of every bank
    output logic [    BANKS-1:0] b_valid_o,
    output logic [MEM_TAG_W-1:0] b_tag_o,
    output logic                 b_error_o,

    // AXI4 AW, W and B
    output logic [MEM_ID_BITS-1:0] awid_o,
    output logic [  ADDR_BITS-1:0] awaddr_o,
    output logic                   awvalid_o,
    input  logic                   awready_i,
    output logic [  DATA_BITS-1:0] wdata_o,
    output logic [  STRB_BITS-1:0] wstrb_o,
    output logic                   wlast_o,
    output logic                   wuser_o,
    output logic                   wvalid_o,
    input  logic                   wready_i,
    input  logic [MEM_ID_BITS-1:0] bid_i,
    input  logic [            1:0] bresp_i,
    input  logic                   bvalid_i,

    output err_rpt_t err_o  // B with no outstanding burst
);
  localparam int unsigned IDS = 1 << MEM_ID_BITS;

  typedef logic [MEM_ID_BITS-1:0] mem_id_t;

  typedef struct packed {
    mem_id_t id;
    line_t   line;
  } aw_t;

  typedef struct packed {
    beat_data_t data;
    beat_strb_t strb;
    logic last;
    logic poison;
  } w_t;

  typedef struct packed {
    bank_t bank;
    logic [MEM_TAG_W-1:0] tag;
  } owner_t;

  // ---------------------------------------------------------------------------
  // AW: one bank per cycle, round-robin; needs a free ID, room in the AW slice
  // and room in the W order queue (never short: a bank is queued at most once)
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0] grant;
  bank_t grant_bank;
  logic id_avail;
  mem_id_t id_offer;
  logic aw_in_ready;
  logic order_in_ready;
  logic aw_push;
  logic [IDS-1:0] id_busy;
  logic id_free;
  mem_id_t id_free_id;
  aw_t aw_in;
  aw_t aw_out;

  pyl2_rr_arb #(
      .N(BANKS)
  ) u_aw_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(req_valid_i),
      .advance_i(aw_push),
      .grant_o(grant),
      .grant_index_o(grant_bank)
  );

  pyl2_id_pool #(
      .ID_BITS(MEM_ID_BITS)
  ) u_id_pool (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .avail_o(id_avail),
      .id_o(id_offer),
      .take_i(aw_push),
      .free_i(id_free),
      .free_id_i(id_free_id),
      .busy_o(id_busy)
  );

  logic aw_can_push;
  assign aw_can_push = id_avail && aw_in_ready && order_in_ready;
  assign aw_push = (|req_valid_i) && aw_can_push;
  assign req_ready_o = grant & {BANKS{aw_can_push}};
  assign aw_in.id = id_offer;
  assign aw_in.line = req_line_i[grant_bank];

  pyl2_mem_slice #(
      .T(aw_t)
  ) u_aw_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(aw_push),
      .in_ready_o(aw_in_ready),
      .in_data_i(aw_in),
      .out_valid_o(awvalid_o),
      .out_ready_i(awready_i),
      .out_data_o(aw_out)
  );

  assign awid_o   = aw_out.id;
  assign awaddr_o = {aw_out.line, OFFSET_BITS'(0)};

  // ID table: who owns each outstanding write ID
  owner_t owner_q[IDS];

  always_ff @(posedge clk_i) begin
    if (aw_push) begin
      owner_q[id_offer] <= '{bank: grant_bank, tag: req_tag_i[grant_bank]};
    end
  end

  // ---------------------------------------------------------------------------
  // W: the banks in AW order, BEATS beats each; WLAST from the beat count
  // ---------------------------------------------------------------------------
  localparam int unsigned ORDER_DEPTH = BANKS;

  logic order_valid;
  bank_t order_bank;
  logic order_pop;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic w_in_ready;
  logic w_push;
  logic w_beat_last;
  beat_t w_beat_q;
  w_t w_in;
  w_t w_out;
  logic [BANKS-1:0] data_phase_q;

  pyl2_fifo #(
      .T(bank_t),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(aw_push),
      .in_ready_o(order_in_ready),
      .in_data_i(grant_bank),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o(order_bank),
      .count_o(order_count)
  );

  assign w_push = order_valid && w_valid_i[order_bank] && w_in_ready;
  assign w_beat_last = (w_beat_q == beat_t'(BEATS - 1));
  assign order_pop = w_push && w_beat_last;

  always_comb begin
    w_ready_o = '0;
    w_ready_o[order_bank] = order_valid && w_in_ready;
  end

  assign w_in = '{
          data: w_data_i[order_bank],
          strb: w_strb_i[order_bank],
          last: w_beat_last,
          poison: w_poison_i[order_bank]
      };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
      data_phase_q <= '0;
    end else begin
      if (w_push) w_beat_q <= w_beat_last ? '0 : w_beat_q + 1'b1;
      data_phase_q <= (data_phase_q | (aw_push ? grant : '0)) &
          ~(order_pop ? (BANKS'(1) << order_bank) : '0);
    end
  end

  assign data_phase_o = data_phase_q;

  pyl2_mem_slice #(
      .T(w_t)
  ) u_w_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(w_push),
      .in_ready_o(w_in_ready),
      .in_data_i(w_in),
      .out_valid_o(wvalid_o),
      .out_ready_i(wready_i),
      .out_data_o(w_out)
  );

  assign wdata_o = w_out.data;
  assign wstrb_o = w_out.strb;
  assign wlast_o = w_out.last;
  assign wuser_o = w_out.poison;

  // ---------------------------------------------------------------------------
  // B: always taken, registered, then routed by ID
  // ---------------------------------------------------------------------------
  logic b_valid_q;
  mem_id_t b_id_q;
  logic b_error_q;  // BRESP 1x: SLVERR, DECERR; EXOKAY counts as good
  logic b_known;
  owner_t b_owner;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      b_error_q <= 1'b0;
    end else begin
      b_valid_q <= bvalid_i;
      if (bvalid_i) begin
        b_id_q <= bid_i;
        b_error_q <= bresp_i[1];
      end
    end
  end

  assign b_known = id_busy[b_id_q];
  assign b_owner = owner_q[b_id_q];

  always_comb begin
    b_valid_o = '0;
    b_valid_o[b_owner.bank] = b_valid_q && b_known;
  end

  assign b_tag_o = b_owner.tag;
  assign b_error_o = b_error_q;
  assign id_free = b_valid_q && b_known;
  assign id_free_id = b_id_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= '0;
      if (b_valid_q && !b_known) begin
        err_o.valid <= 1'b1;
        err_o.kind  <= ERR_PROTOCOL;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{order_count, w_last_i, bresp_i[0]};

endmodule
