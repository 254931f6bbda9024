// Bound checker for pyl2_mshr, simulation side of the formal one-MSHR-per-line check: no
// two MSHRs hold one line as request line or as victim line (one_mshr_per_line in
// pyl2_mshr_sva covers the first two cases; this adds two victims of one line).

module pyl2_mshr_line_sva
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

  one_mshr_per_line_or_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !two_holders);

endmodule

bind pyl2_mshr pyl2_mshr_line_sva u_mshr_line_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .mshr_line(mshr_line),
    .mshr_vline(mshr_vline),
    .mshr_holds(mshr_holds),
    .mshr_vheld(mshr_vheld)
);
