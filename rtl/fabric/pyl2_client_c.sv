// Client C adapter: port FIFO of beats, each tagged at entry with its message
// header (taken from the first beat), its bank and a last-beat flag.

module pyl2_client_c
  import pyl2_pkg::*;
#(
    parameter int unsigned CLIENT = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  c_valid_i,
    output logic                  c_ready_o,
    input  logic [C_OPCODE_W-1:0] c_opcode_i,
    input  logic [ C_PARAM_W-1:0] c_param_i,
    input  logic [ ADDR_BITS-1:0] c_address_i,
    input  logic [ DATA_BITS-1:0] c_data_i,
    input  logic                  c_corrupt_i,

    // Head beat, offered to its bank's C arbiter
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output bank_t      out_bank_o,
    output c_hdr_t     out_hdr_o,
    output beat_data_t out_data_o,
    output logic       out_corrupt_o,
    output logic       out_last_o
);
  localparam int unsigned PORT_DEPTH = 2;

  typedef struct packed {
    bank_t      bank;
    c_hdr_t     hdr;
    beat_data_t data;
    logic       corrupt;
    logic       last;
  } c_beat_t;

  logic push;
  logic [BEAT_W-1:0] beat_count_q;  // beats of the current message already taken
  c_hdr_t first_hdr_q;  // header of the current message, from its first beat
  bank_t first_bank_q;
  c_hdr_t port_hdr;
  bank_t port_bank;
  c_hdr_t beat_hdr;
  bank_t beat_bank;
  logic beat_last;
  c_beat_t in_beat;
  c_beat_t out_beat;
  logic [$clog2(PORT_DEPTH+1)-1:0] unused_count;

  // The fabric counts beats by opcode: data messages are BEATS beats
  function automatic logic [BEAT_W-1:0] last_beat_index(input c_opcode_e opcode);
    return ((opcode == C_PROBE_ACK_DATA) || (opcode == C_RELEASE_DATA)) ? BEAT_W'(BEATS - 1) : '0;
  endfunction

  assign port_hdr = '{
          opcode: c_opcode_e'(c_opcode_i),
          param: mesi_e'(c_param_i),
          client: client_t'(CLIENT),
          line: c_address_i[ADDR_BITS-1:OFFSET_BITS]
      };
  assign port_bank = bank_of(c_address_i[ADDR_BITS-1:OFFSET_BITS]);

  // Later beats keep the first beat's header and bank, so a message never splits
  assign beat_hdr = (beat_count_q == '0) ? port_hdr : first_hdr_q;
  assign beat_bank = (beat_count_q == '0) ? port_bank : first_bank_q;
  assign beat_last = (beat_count_q == last_beat_index(beat_hdr.opcode));

  assign in_beat = '{
          bank: beat_bank,
          hdr: beat_hdr,
          data: c_data_i,
          corrupt: c_corrupt_i,
          last: beat_last
      };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
    end else if (push) begin
      beat_count_q <= beat_last ? '0 : beat_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && (beat_count_q == '0)) begin
      first_hdr_q  <= port_hdr;
      first_bank_q <= port_bank;
    end
  end

  pyl2_fifo #(
      .T(c_beat_t),
      .DEPTH(PORT_DEPTH)
  ) u_port_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(c_valid_i),
      .in_ready_o(c_ready_o),
      .in_data_i(in_beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o(out_beat),
      .count_o(unused_count)
  );

  // The line offset carries no meaning on C
  logic [OFFSET_BITS-1:0] unused_offset;
  assign unused_offset = c_address_i[OFFSET_BITS-1:0];

  assign push = c_valid_i && c_ready_o;
  assign out_bank_o = out_beat.bank;
  assign out_hdr_o = out_beat.hdr;
  assign out_data_o = out_beat.data;
  assign out_corrupt_o = out_beat.corrupt;
  assign out_last_o = out_beat.last;

endmodule
