// Synchronous FIFO in flops with registered outputs: valid/ready on both sides,
// full throughput, no combinational path from push to pop.

module pyl2_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o,

    output logic [$clog2(DEPTH+1)-1:0] count_o
);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  T entries[DEPTH];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic [COUNT_W-1:0] count;
  logic push;
  logic pop;

  assign in_ready_o = (count != COUNT_W'(DEPTH));
  assign out_valid_o = (count != '0);
  assign out_data_o = entries[read_ptr];
  assign count_o = count;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      if (push) write_ptr <= next_ptr(write_ptr);
      if (pop) read_ptr <= next_ptr(read_ptr);
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Payload storage needs no reset: it is read only where count says it was written
  always_ff @(posedge clk_i) begin
    if (push) entries[write_ptr] <= in_data_i;
  end

endmodule
