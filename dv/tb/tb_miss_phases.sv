// Miss-path phase monitor for bench_miss_bw: timestamps each memory read miss at S0,
// S2, the port's AR and R handshakes and the MSHR free (bound into the banks and
// the memory ports' read sides); a benchmark figure only, it checks nothing.

package tb_miss_pkg;
  localparam int PHASES = 6;
  localparam int MAX_BANKS = 8;
  localparam int MAX_MSHRS = 32;
  localparam string PHASE_NAME[PHASES] = '{
      "s0_to_s2",
      "s2_to_ar",
      "ar_to_first_r",
      "first_to_last_r",
      "last_r_to_free",
      "free_to_next_s0"
  };

  logic on = 1'b0;  // sums count only while set
  longint phase_sum[PHASES];
  longint phase_count[PHASES];
  longint credit_wait_cycles;  // read-cycles a started miss waited for a fill credit
  longint reads;

  // per bank and MSHR: port handshakes of its read in flight
  longint port_ar[MAX_BANKS][MAX_MSHRS];
  longint port_r_first[MAX_BANKS][MAX_MSHRS];
  longint port_r_last[MAX_BANKS][MAX_MSHRS];

  function automatic void clear();
    for (int p = 0; p < PHASES; p++) begin
      phase_sum[p]   = 0;
      phase_count[p] = 0;
    end
    credit_wait_cycles = 0;
    reads = 0;
  endfunction

  function automatic void add(input int phase, input longint cycles);
    if (!on) return;
    phase_sum[phase] += cycles;
    phase_count[phase]++;
  endfunction

  function automatic real mean(input int phase);
    return (phase_count[phase] == 0) ? 0.0 : real'(phase_sum[phase]) / real'(phase_count[phase]);
  endfunction
endpackage

// One memory port's read side: AR and R handshakes, by the bank and tag they serve
module tb_miss_port_mon
  import pyl2_pkg::*;
#(
    parameter int unsigned IDS = 64
) (
    input logic                   clk_i,
    input logic                   arvalid,
    input logic                   arready,
    input logic [MEM_ID_BITS-1:0] arid,
    input logic                   rvalid,
    input logic                   rready,
    input logic [MEM_ID_BITS-1:0] rid,
    input logic                   rlast,
    input logic                   ar_push,
    input logic [MEM_ID_BITS-1:0] push_id,
    input bank_t                  push_bank,
    input logic [  MEM_TAG_W-1:0] push_tag
);
  longint cycle = 0;
  int owner_bank[IDS];
  int owner_tag[IDS];
  bit started[IDS];

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (ar_push) begin
      owner_bank[push_id] = int'(push_bank);
      owner_tag[push_id]  = int'(push_tag);
    end
    if (arvalid && arready) begin
      tb_miss_pkg::port_ar[owner_bank[arid]][owner_tag[arid]%tb_miss_pkg::MAX_MSHRS] = cycle;
      started[arid] = 1'b0;
    end
    if (rvalid && rready) begin
      if (!started[rid]) tb_miss_pkg::port_r_first[owner_bank[rid]][owner_tag[rid]%tb_miss_pkg::MAX_MSHRS] = cycle;
      started[rid] = 1'b1;
      if (rlast) tb_miss_pkg::port_r_last[owner_bank[rid]][owner_tag[rid]%tb_miss_pkg::MAX_MSHRS] = cycle;
    end
  end
endmodule

// One bank: reservation, S2 miss, MSHR free, fill-credit waits
module tb_miss_bank_mon
  import pyl2_pkg::*;
(
    input logic                 clk_i,
    input bank_t                bank_id,
    input logic                 alloc_valid,
    input mshr_id_t             alloc_id,
    input logic                 out_valid,
    input outcome_t             outcome,
    input logic     [MSHRS-1:0] free_now,
    input logic     [MSHRS-1:0] rd_pend,
    input logic                 new_read,
    input logic                 rd_credit
);
  longint cycle = 0;
  longint t_alloc[MSHRS];
  longint t_s2[MSHRS];
  longint t_free[MSHRS];
  bit is_read[MSHRS];
  bit was_read[MSHRS];  // freed after a memory read: its next reservation is timed
  logic [MSHRS-1:0] free_q = '1;

  always @(posedge clk_i) begin
    int b;
    b = int'(bank_id);
    cycle <= cycle + 1;
    for (int m = 0; m < MSHRS; m++) begin
      // free: the first cycle the entry reads free (before a reservation in that cycle)
      if (free_now[m] && !free_q[m] && is_read[m]) begin
        t_free[m] = cycle;
        was_read[m] = 1'b1;
        is_read[m] = 1'b0;
        tb_miss_pkg::add(0, t_s2[m] - t_alloc[m]);
        tb_miss_pkg::add(1, tb_miss_pkg::port_ar[b][m] - t_s2[m]);
        tb_miss_pkg::add(2, tb_miss_pkg::port_r_first[b][m] - tb_miss_pkg::port_ar[b][m]);
        tb_miss_pkg::add(3, tb_miss_pkg::port_r_last[b][m] - tb_miss_pkg::port_r_first[b][m]);
        tb_miss_pkg::add(4, cycle - tb_miss_pkg::port_r_last[b][m]);
      end
    end
    if (alloc_valid) begin
      t_alloc[alloc_id] = cycle;
      is_read[alloc_id] = 1'b0;
      if (was_read[alloc_id]) tb_miss_pkg::add(5, cycle - t_free[alloc_id]);
      was_read[alloc_id] = 1'b0;
    end
    if (out_valid && (outcome.kind == OUT_MISS) && !outcome.wb_hit) begin
      t_s2[outcome.mshr] = cycle;
      is_read[outcome.mshr] = 1'b1;
      if (tb_miss_pkg::on) tb_miss_pkg::reads++;
    end
    free_q <= free_now;
    if (tb_miss_pkg::on && !rd_credit) tb_miss_pkg::credit_wait_cycles += $countones(rd_pend) + int'(new_read);
  end
endmodule

bind pyl2_mem_rd tb_miss_port_mon u_tb_miss_port_mon (
    .clk_i(clk_i),
    .arvalid(arvalid_o),
    .arready(arready_i),
    .arid(arid_o),
    .rvalid(rvalid_i),
    .rready(rready_o),
    .rid(rid_i),
    .rlast(rlast_i),
    .ar_push(ar_push),
    .push_id(id_offer),
    .push_bank(grant_bank),
    .push_tag(req_tag_i[grant_bank])
);

bind pyl2_bank tb_miss_bank_mon u_tb_miss_bank_mon (
    .clk_i(clk_i),
    .bank_id(bank_id_i),
    .alloc_valid(pipe_mshr.alloc_valid),
    .alloc_id(pipe_mshr.alloc_id),
    .out_valid(pipe_mshr.out_valid),
    .outcome(pipe_mshr.outcome),
    .free_now(u_mshr.u_file.free_now),
    .rd_pend(u_mshr.u_file.rd_pend_q),
    .new_read(u_mshr.u_file.new_read),
    .rd_credit(u_mshr.u_file.rd_credit_i)
);
