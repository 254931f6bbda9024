// Formal checker bound into pyl2_mshr: one MSHR per line. No two MSHRs hold
// one line, as request line or as victim line while evicting. Immediate assertion,
// as Yosys proves it; one_mshr_per_line in rtl/mshr/pyl2_mshr_sva.sv is the same for Verilator.

module pyl2_formal_mshr_check
  import pyl2_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input line_t [MSHRS-1:0] mshr_line,
    input line_t [MSHRS-1:0] mshr_vline,
    input logic  [MSHRS-1:0] mshr_holds,
    input logic  [MSHRS-1:0] mshr_vheld
);
  logic two_holders;

  always_comb begin
    two_holders = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = 0; j < MSHRS; j++) begin
        if (i != j) begin
          if (mshr_holds[i] && mshr_holds[j] && (mshr_line[i] == mshr_line[j])) two_holders = 1'b1;
          if (mshr_vheld[i] && mshr_holds[j] && (mshr_vline[i] == mshr_line[j])) two_holders = 1'b1;
          if (mshr_vheld[i] && mshr_vheld[j] && (mshr_vline[i] == mshr_vline[j]))
            two_holders = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) one_mshr_per_line : assert (!two_holders);
  end

endmodule

bind pyl2_mshr pyl2_formal_mshr_check u_formal_mshr_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .mshr_line(mshr_line),
    .mshr_vline(mshr_vline),
    .mshr_holds(mshr_holds),
    .mshr_vheld(mshr_vheld)
);
