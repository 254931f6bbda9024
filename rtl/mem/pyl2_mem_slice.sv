// Register slice (skid buffer) for one valid/ready channel: a beat passes straight
// through in the cycle it arrives while the slice is empty and the output takes it,
// else it waits in a flop; ready upstream is a flop, full throughput.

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
  logic head_valid_q;
  logic skid_valid_q;
  T head_q;
  T skid_q;
  logic push;

  assign in_ready_o = !skid_valid_q;
  assign push = in_valid_i && !skid_valid_q;

  // Valid never waits on ready: the output shows the held beat, else the input one
  assign out_valid_o = head_valid_q || in_valid_i;
  assign out_data_o = head_valid_q ? head_q : in_data_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (!head_valid_q) begin
      head_valid_q <= push && !out_ready_i;  // kept only if it did not pass through
    end else if (out_ready_i) begin
      head_valid_q <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;  // output stalled: park the new beat
    end
  end

  // Payload flops need no reset: read only where the valid flops say they hold data
  always_ff @(posedge clk_i) begin
    if (!head_valid_q) begin
      head_q <= in_data_i;
    end else if (out_ready_i) begin
      head_q <= skid_valid_q ? skid_q : in_data_i;
    end else if (push) begin
      skid_q <= in_data_i;
    end
  end

endmodule
