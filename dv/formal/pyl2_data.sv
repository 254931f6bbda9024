// Formal stand-in for the data arrays: the same timing as rtl/arrays/pyl2_data.sv
// (read data and flags DATA_RD_LAT cycles after a READ or RMW request), data always 0,
// no errors. The proofs are about control; the array's values play no part in them.

module pyl2_data
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    pyl2_data_if.arrays data,

    input logic inject_arm_i,  // error injection: unused, the stand-in stores no data
    input logic inject_double_i,
    input logic inject_tag_i,
    output logic injected_o
);
  logic [DATA_RD_LAT-1:0] read_q;  // one bit per cycle of the read pipeline

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= {read_q[DATA_RD_LAT-2:0], data.req_valid && (data.req_op != DATA_WRITE)};
    end
  end

  assign data.rd_valid = read_q[DATA_RD_LAT-1];
  assign data.rd_data  = '0;
  assign data.rd_ce    = '0;
  assign data.rd_ue    = '0;
  assign injected_o    = 1'b0;

  logic unused_inject;
  assign unused_inject = inject_arm_i ^ inject_double_i ^ inject_tag_i;

endmodule
