// Register slice (skid buffer) for one valid/ready channel: the output payload and
// valid come straight from flops, ready upstream is a flop, full throughput.

module pyl2_mem_slice #(
    parameter type T = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);
  logic out_valid_q;
  logic skid_valid_q;
  T out_q;
  T skid_q;
  logic out_load;
  logic push;

  assign in_ready_o = !skid_valid_q;
  assign push = in_valid_i && !skid_valid_q;
  assign out_load = !out_valid_q || out_ready_i;  // the output flop is free this cycle

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q  <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;  // output stalled: park the new beat
    end
  end

  // Payload flops need no reset: read only where the valid flops say they hold data
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= skid_valid_q ? skid_q : in_data_i;
    end else if (push) begin
      skid_q <= in_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_q;

endmodule
