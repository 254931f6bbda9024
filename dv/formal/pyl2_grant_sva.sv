// Bound checkers for grant delivery, simulation side of pyl2_formal_grant: a fill entry's grants
// are done, and the entry freed, within a bound of its first beat; a pool slot's message is done
// within a bound of its open. Hang bounds (20,000 cycles); +sva_fill_bound=N and
// +sva_pool_bound=N set others (selftest).

module pyl2_fillq_grant_sva
  import pyl2_pkg::*;
#(
    parameter int unsigned ENTRIES = FILLQ
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [ENTRIES-1:0] live,
    input logic [ENTRIES-1:0] grant,
    input logic [ENTRIES-1:0] d_done
);
  localparam int unsigned AGE_W = 16;
  int unsigned bound;
  initial if (!$value$plusargs("sva_fill_bound=%d", bound)) bound = 20000;

  logic [ENTRIES-1:0][AGE_W-1:0] age_q;  // cycles since the entry's first beat
  logic grant_late_q;
  logic free_late_q;
  int unsigned longest_grant;  // reported at the end, beside the formal bound (int starts at 0)
  int unsigned longest_life;
  final $display("fill queue: longest grant %0d cycles, longest entry life %0d cycles",
                 longest_grant, longest_life);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_q <= '0;
      grant_late_q <= 1'b0;
      free_late_q <= 1'b0;
    end else begin
      grant_late_q <= 1'b0;
      free_late_q <= 1'b0;
      for (int f = 0; f < ENTRIES; f++) begin
        age_q[f] <= (live[f] && age_q[f] != '1) ? age_q[f] + 1'b1 : (live[f] ? age_q[f] : '0);
        if (live[f] && grant[f] && !d_done[f] && 32'(age_q[f]) >= bound) grant_late_q <= 1'b1;
        if (live[f] && grant[f] && !d_done[f] && 32'(age_q[f]) + 1 > longest_grant)
          longest_grant <= 32'(age_q[f]) + 1;
        if (live[f] && 32'(age_q[f]) + 1 > longest_life) longest_life <= 32'(age_q[f]) + 1;
        // the FILL pass and the last grant's done each take a share: twice the bound
        if (live[f] && 32'(age_q[f]) >= 2 * bound) free_late_q <= 1'b1;
      end
    end
  end

  fill_grants_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_late_q);
  fill_freed_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !free_late_q);
endmodule

module pyl2_dpool_grant_sva
  import pyl2_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [DPOOL-1:0][1:0] state  // slot states; 2 is open: header in, until its done
);
  localparam logic [1:0] SLOT_OPEN = 2'd2;
  logic [DPOOL-1:0] open;
  always_comb for (int s = 0; s < DPOOL; s++) open[s] = (state[s] == SLOT_OPEN);

  localparam int unsigned AGE_W = 16;
  int unsigned bound;
  initial if (!$value$plusargs("sva_pool_bound=%d", bound)) bound = 20000;

  logic [DPOOL-1:0][AGE_W-1:0] age_q;  // cycles since the slot opened
  logic late_q;
  int unsigned longest;  // int starts at 0
  final $display("D pool: longest slot %0d cycles from open to done", longest);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_q  <= '0;
      late_q <= 1'b0;
    end else begin
      late_q <= 1'b0;
      for (int s = 0; s < DPOOL; s++) begin
        age_q[s] <= (open[s] && age_q[s] != '1) ? age_q[s] + 1'b1 : (open[s] ? age_q[s] : '0);
        if (open[s] && 32'(age_q[s]) >= bound) late_q <= 1'b1;
        if (open[s] && 32'(age_q[s]) + 1 > longest) longest <= 32'(age_q[s]) + 1;
      end
    end
  end

  pool_done_in_bound : assert property (@(posedge clk_i) disable iff (!rst_ni) !late_q);
endmodule

bind pyl2_fillq pyl2_fillq_grant_sva #(
    .ENTRIES(ENTRIES)
) u_fillq_grant_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .live(live_q),
    .grant(grant_q),
    .d_done(d_done_q)
);

bind pyl2_pipe_dpool pyl2_dpool_grant_sva u_dpool_grant_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .state(state)
);
