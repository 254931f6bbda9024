// Free list of AXI IDs for one port and direction. The next ID is picked one cycle
// ahead by a priority encoder over the free mask (with the ID on offer masked out),
// so taking an ID is a register read.

module pyl2_id_pool #(
    parameter int unsigned ID_BITS = 6
) (
    input logic clk_i,
    input logic rst_ni,

    output logic               avail_o,  // id_o may be taken this cycle
    output logic [ID_BITS-1:0] id_o,
    input  logic               take_i,

    input logic               free_i,    // an outstanding ID returns
    input logic [ID_BITS-1:0] free_id_i,

    output logic [(1<<ID_BITS)-1:0] busy_o
);
  localparam int unsigned IDS = 1 << ID_BITS;

  logic [IDS-1:0] free_q;
  logic [IDS-1:0] offer_mask;
  logic [IDS-1:0] next_mask;
  logic [ID_BITS-1:0] offer_q;
  logic offer_valid_q;
  logic [ID_BITS-1:0] next_id;
  logic next_valid;

  assign offer_mask = offer_valid_q ? (IDS'(1) << offer_q) : '0;
  assign next_mask  = free_q & ~offer_mask;

  // Lowest free ID other than the one on offer
  always_comb begin
    next_id = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (next_mask[i]) next_id = ID_BITS'(i);
    end
  end
  assign next_valid = |next_mask;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_q <= '1;
      offer_q <= '0;
      offer_valid_q <= 1'b0;
    end else begin
      free_q <= (free_q & ~((take_i && offer_valid_q) ? offer_mask : '0)) |
          (free_i ? (IDS'(1) << free_id_i) : '0);
      if (take_i || !offer_valid_q) begin
        offer_q <= next_id;
        offer_valid_q <= next_valid;
      end
    end
  end

  assign avail_o = offer_valid_q;
  assign id_o = offer_q;
  assign busy_o = ~free_q;

endmodule
