// Read side of one memory port: round-robin AR over the banks, an ID pool and ID
// table, a register slice on AR and on R, and R beats routed to the bank by ID.
// Each fill gets BEATS beats by count, whatever RLAST says (error beats pad an early one).

module pyl2_mem_rd
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Line reads of the banks that map to this port
    input  logic  [BANKS-1:0]                req_valid_i,
    output logic  [BANKS-1:0]                req_ready_o,
    input  line_t [BANKS-1:0]                req_line_i,
    input  logic  [BANKS-1:0][MEM_TAG_W-1:0] req_tag_i,

    // This port's R lane of every bank
    output logic       [    BANKS-1:0] r_valid_o,
    input  logic       [    BANKS-1:0] r_ready_i,
    output logic       [MEM_TAG_W-1:0] r_tag_o,
    output beat_data_t                 r_data_o,
    output logic                       r_poison_o,
    output logic                       r_error_o,
    output logic                       r_last_o,

    // AXI4 AR and R
    output logic [MEM_ID_BITS-1:0] arid_o,
    output logic [  ADDR_BITS-1:0] araddr_o,
    output logic                   arvalid_o,
    input  logic                   arready_i,
    input  logic [MEM_ID_BITS-1:0] rid_i,
    input  logic [  DATA_BITS-1:0] rdata_i,
    input  logic [            1:0] rresp_i,
    input  logic                   rlast_i,
    input  logic                   ruser_i,
    input  logic                   rvalid_i,
    output logic                   rready_o,

    output err_rpt_t err_o  // R beat with no outstanding burst, or RLAST off the line's last beat
);
  localparam int unsigned IDS = 1 << MEM_ID_BITS;

  typedef logic [MEM_ID_BITS-1:0] mem_id_t;

  typedef struct packed {
    mem_id_t id;
    line_t   line;
  } ar_t;

  typedef struct packed {
    bank_t bank;
    logic [MEM_TAG_W-1:0] tag;
  } owner_t;

  typedef struct packed {
    mem_id_t id;
    owner_t owner;  // looked up on arrival: fixed while the ID is outstanding
    beat_data_t data;
    logic error;  // RRESP 1x: SLVERR, DECERR; EXOKAY counts as good
    logic last;
    logic poison;
  } r_t;

  // ---------------------------------------------------------------------------
  // AR: one bank per cycle, round-robin; needs a free ID and room in the slice
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0] grant;
  bank_t grant_bank;
  logic id_avail;
  mem_id_t id_offer;
  logic ar_in_ready;
  logic ar_push;
  logic [IDS-1:0] id_busy;
  logic id_free;
  mem_id_t id_free_id;
  ar_t ar_in;
  ar_t ar_out;

  pyl2_rr_arb #(
      .N(BANKS)
  ) u_ar_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(req_valid_i),
      .advance_i(ar_push),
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
      .take_i(ar_push),
      .free_i(id_free),
      .free_id_i(id_free_id),
      .busy_o(id_busy)
  );

  assign ar_push = (|req_valid_i) && id_avail && ar_in_ready;
  assign req_ready_o = grant & {BANKS{id_avail && ar_in_ready}};
  assign ar_in.id = id_offer;
  assign ar_in.line = req_line_i[grant_bank];

  pyl2_mem_slice #(
      .T(ar_t)
  ) u_ar_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(ar_push),
      .in_ready_o(ar_in_ready),
      .in_data_i(ar_in),
      .out_valid_o(arvalid_o),
      .out_ready_i(arready_i),
      .out_data_o(ar_out)
  );

  assign arid_o   = ar_out.id;
  assign araddr_o = {ar_out.line, OFFSET_BITS'(0)};

  // ID table: who owns each outstanding read ID
  owner_t owner_q[IDS];

  always_ff @(posedge clk_i) begin
    if (ar_push) begin
      owner_q[id_offer] <= '{bank: grant_bank, tag: req_tag_i[grant_bank]};
    end
  end

  // ---------------------------------------------------------------------------
  // R: slice first, so RREADY comes from flops; the head beat goes to its owner's lane.
  // Per ID, registered like the owner table: the next beat of the line and whether
  // the fill still takes beats. RLAST before the line's last beat: the fill gets its
  // remaining beats as error beats, inserted here while RREADY is low, then the ID
  // frees. No RLAST on the line's last beat: later beats are dropped and the ID
  // stays busy until RLAST. Both are reported.
  // ---------------------------------------------------------------------------
  r_t r_in;
  r_t r_head;
  logic r_in_valid;
  logic r_in_ready;
  logic r_head_valid;
  logic r_pop;
  logic head_known;
  logic head_open;
  beat_t head_beat;
  logic head_line_last;
  owner_t head_owner;
  logic pop_fill;
  logic pop_drop;
  logic pop_stray;
  logic line_end;
  logic early_last;
  logic late_last;
  logic [IDS-1:0] open_q;
  beat_t beat_q[IDS];

  // error beats for a burst that RLAST ended early
  logic pad_q;
  mem_id_t pad_id_q;
  owner_t pad_owner_q;
  beat_t pad_beat_q;
  logic pad_take;
  logic pad_done;

  assign r_in = '{
          id: rid_i,
          owner: owner_q[rid_i],
          data: rdata_i,
          error: rresp_i[1],
          last: rlast_i,
          poison: ruser_i
      };
  assign r_in_valid = rvalid_i && !pad_q;
  assign rready_o = r_in_ready && !pad_q;

  pyl2_mem_slice #(
      .T(r_t)
  ) u_r_slice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(r_in_valid),
      .in_ready_o(r_in_ready),
      .in_data_i(r_in),
      .out_valid_o(r_head_valid),
      .out_ready_i(r_pop),
      .out_data_o(r_head)
  );

  assign head_known = id_busy[r_head.id];
  assign head_open = open_q[r_head.id];
  assign head_beat = beat_q[r_head.id];
  assign head_line_last = head_beat == beat_t'(BEATS - 1);
  assign head_owner = r_head.owner;

  always_comb begin
    r_valid_o = '0;
    if (pad_q) r_valid_o[pad_owner_q.bank] = 1'b1;
    else r_valid_o[head_owner.bank] = r_head_valid && head_open;
  end

  // A beat with no open fill (no outstanding burst, or past the line) is dropped at once
  assign r_pop = r_head_valid && !pad_q && (!head_open || r_ready_i[head_owner.bank]);
  assign r_tag_o = pad_q ? pad_owner_q.tag : head_owner.tag;
  assign r_data_o = pad_q ? '0 : r_head.data;
  assign r_poison_o = r_head.poison && !pad_q;
  assign r_error_o = r_head.error || pad_q;
  assign r_last_o = pad_q ? (pad_beat_q == beat_t'(BEATS - 1)) : head_line_last;

  assign pop_fill = r_pop && head_open;
  assign pop_drop = r_pop && head_known && !head_open;
  assign pop_stray = r_pop && !head_known;
  assign line_end = pop_fill && (r_head.last || head_line_last);
  assign early_last = pop_fill && r_head.last && !head_line_last;
  assign late_last = pop_fill && !r_head.last && head_line_last;

  assign pad_take = pad_q && r_ready_i[pad_owner_q.bank];
  assign pad_done = pad_take && (pad_beat_q == beat_t'(BEATS - 1));

  // A pad ends while nothing pops, so one free port serves both
  assign id_free = pad_done || (pop_fill && r_head.last && head_line_last) ||
      (pop_drop && r_head.last);
  assign id_free_id = pad_q ? pad_id_q : r_head.id;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
      for (int i = 0; i < IDS; i++) beat_q[i] <= '0;
      pad_q <= 1'b0;
      pad_id_q <= '0;
      pad_owner_q <= '0;
      pad_beat_q <= '0;
    end else begin
      // the ID taken is free, so never the head's
      open_q <= (open_q & ~(line_end ? (IDS'(1) << r_head.id) : '0)) |
          (ar_push ? (IDS'(1) << id_offer) : '0);
      if (pop_fill) beat_q[r_head.id] <= line_end ? '0 : head_beat + 1'b1;
      if (early_last) begin
        pad_q <= 1'b1;
        pad_id_q <= r_head.id;
        pad_owner_q <= head_owner;
        pad_beat_q <= head_beat + 1'b1;
      end else if (pad_take) begin
        pad_q <= !pad_done;
        pad_beat_q <= pad_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= '0;
      if (pop_stray || early_last || late_last) begin
        err_o.valid <= 1'b1;
        err_o.kind  <= ERR_PROTOCOL;
      end
    end
  end

  logic unused_rresp;
  assign unused_rresp = rresp_i[0];

endmodule
