// Memory behind one bank's pyl2_mem_if: reads answered on the mem_port_of lane after a random
// latency (both lanes at once, bursts may interleave), writes acknowledged on B, optional
// r_error/r_poison per beat, and checks of the bank's side (one burst per line, hash, tags, W).

module bank_mem_model
  import pyl2_pkg::*;
  import bank_tb_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input bank_t bank_id_i,
    pyl2_mem_if.mem mem
);
  localparam int unsigned TAG_W = MEM_TAG_W;

  // Knobs, set by the test
  int lat_min = 20;
  int lat_max = 60;
  int b_lat_min = 10;
  int b_lat_max = 40;
  int rd_ready_pct = 80;
  int wr_ready_pct = 80;
  int w_ready_pct = 80;
  int r_valid_pct = 90;
  bit interleave = 1'b1;
  int inject_pct = 0;  // chance per read of one errored or poisoned beat

  // Storage: a line never written holds version 0
  line_data_t store_data[line_t];
  beat_mask_t store_poison[line_t];

  // One-shot injection on the next read of a line
  beat_mask_t inject_error[line_t];
  beat_mask_t inject_poison[line_t];

  // Counters and results
  int errors = 0;
  int reads = 0;
  int writes = 0;
  int reads_of[line_t];
  int writes_of[line_t];
  longint unsigned cycle = 0;
  bit trace = 0;
  initial begin
    trace = $test$plusargs("trace");
    if ($test$plusargs("no_interleave")) interleave = 1'b0;
  end

  write_rec_t done_writes[$];  // completed writes, for the testbench's data checks
  read_rec_t read_log[$];  // accepted reads with the beats they will return corrupt

  typedef struct packed {
    line_t line;
    logic [TAG_W-1:0] tag;
    logic [63:0] due;
    logic [7:0] beat;
    line_data_t data;
    beat_mask_t error;
    beat_mask_t poison;
  } read_t;

  typedef struct packed {
    line_t line;
    logic [TAG_W-1:0] tag;
    logic [63:0] due;
  } resp_t;

  read_t reads_q[MEM_PORTS][$];
  resp_t b_q[MEM_PORTS][$];
  int presenting[MEM_PORTS];  // index in reads_q of the beat on the lane, -1 none

  // Write in its data phase
  bit w_active;
  line_t w_line;
  logic [TAG_W-1:0] w_tag;
  int w_beat;
  line_data_t w_data_acc;
  beat_mask_t w_poison_acc;

  int busy_line[line_t];  // outstanding bursts per line
  bit rd_tag_busy[logic [TAG_W-1:0]];
  bit wr_tag_busy[logic [TAG_W-1:0]];

  task automatic fail(input string msg);
    errors++;
    $display("[%0d] FAIL mem: %s", cycle, msg);
  endtask

  function automatic bit chance(input int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int rand_range(input int lo, input int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic line_data_t read_line(input line_t line);
    if (store_data.exists(line)) return store_data[line];
    return pattern(line, 0);
  endfunction

  function automatic beat_mask_t read_poison(input line_t line);
    if (store_poison.exists(line)) return store_poison[line];
    return '0;
  endfunction

  function automatic bit idle();
    if (w_active) return 0;
    for (int p = 0; p < MEM_PORTS; p++) if (reads_q[p].size() != 0 || b_q[p].size() != 0) return 0;
    return 1;
  endfunction

  function automatic int busy_count(input line_t line);
    return busy_line.exists(line) ? busy_line[line] : 0;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int p = 0; p < MEM_PORTS; p++) begin
        reads_q[p].delete();
        b_q[p].delete();
        presenting[p] = -1;
      end
      busy_line.delete();
      rd_tag_busy.delete();
      wr_tag_busy.delete();
      w_active = 0;
      mem.rd_ready <= 1'b0;
      mem.wr_ready <= 1'b0;
      mem.w_ready <= 1'b0;
      mem.r_valid <= '0;
      mem.r_tag <= '0;
      mem.r_data <= '0;
      mem.r_poison <= '0;
      mem.r_error <= '0;
      mem.r_last <= '0;
      mem.b_valid <= '0;
      mem.b_tag <= '0;
      mem.b_error <= '0;
    end else begin
      cycle++;

      // R beats taken this edge
      for (int p = 0; p < MEM_PORTS; p++) begin
        if (mem.r_valid[p] && mem.r_ready[p]) begin
          int q;
          q = presenting[p];
          reads_q[p][q].beat = reads_q[p][q].beat + 1;
          if (int'(reads_q[p][q].beat) == BEATS) begin
            busy_line[reads_q[p][q].line] = busy_count(reads_q[p][q].line) - 1;
            rd_tag_busy.delete(reads_q[p][q].tag);
            reads_q[p].delete(q);
          end
          presenting[p] = -1;
        end
      end

      // Read requests
      if (mem.rd_valid && mem.rd_ready) begin
        read_t rd;
        logic port;
        if (bank_of(mem.rd_line) != bank_id_i)
          fail($sformatf("read of line %h, which belongs to bank %0d", mem.rd_line,
                         bank_of(mem.rd_line)));
        if (busy_count(mem.rd_line) != 0)
          fail($sformatf("read of line %h while another burst of it is outstanding",
                         mem.rd_line));
        if (rd_tag_busy.exists(mem.rd_tag))
          fail($sformatf("read tag %h reused while outstanding", mem.rd_tag));
        rd_tag_busy[mem.rd_tag] = 1;
        busy_line[mem.rd_line] = busy_count(mem.rd_line) + 1;
        port = mem_port_of(mem.rd_line);
        rd.line = mem.rd_line;
        rd.tag = mem.rd_tag;
        rd.due = 64'(cycle + longint'(rand_range(lat_min, lat_max)));
        rd.beat = 0;
        rd.data = read_line(mem.rd_line);
        rd.poison = read_poison(mem.rd_line);
        rd.error = '0;
        if (inject_error.exists(mem.rd_line)) begin
          rd.error = inject_error[mem.rd_line];
          inject_error.delete(mem.rd_line);
        end
        if (inject_poison.exists(mem.rd_line)) begin
          rd.poison = rd.poison | inject_poison[mem.rd_line];
          inject_poison.delete(mem.rd_line);
        end
        if (chance(inject_pct)) begin
          if (chance(50)) rd.error[$urandom % BEATS] = 1'b1;
          else rd.poison[$urandom % BEATS] = 1'b1;
        end
        begin
          read_rec_t rec;
          rec.line = mem.rd_line;
          rec.corrupt = rd.error | rd.poison;
          read_log.push_back(rec);
        end
        reads_q[port].push_back(rd);
        if (trace) $display("[%0d] M  rd %h tag %h port %0d", cycle, mem.rd_line, mem.rd_tag, port);
        reads++;
        reads_of[mem.rd_line] = (reads_of.exists(mem.rd_line) ? reads_of[mem.rd_line] : 0) + 1;
      end

      // Write requests and data
      if (mem.wr_valid && mem.wr_ready) begin
        if (bank_of(mem.wr_line) != bank_id_i)
          fail($sformatf("write of line %h, which belongs to bank %0d", mem.wr_line,
                         bank_of(mem.wr_line)));
        if (busy_count(mem.wr_line) != 0)
          fail($sformatf("write of line %h while another burst of it is outstanding",
                         mem.wr_line));
        if (mem.wr_tag[TAG_W-1])
          fail($sformatf("DMA write tag %h from a bank with no DMA traffic", mem.wr_tag));
        if (wr_tag_busy.exists(mem.wr_tag))
          fail($sformatf("write tag %h reused while outstanding", mem.wr_tag));
        wr_tag_busy[mem.wr_tag] = 1;
        if (trace) $display("[%0d] M  wr %h tag %h", cycle, mem.wr_line, mem.wr_tag);
        busy_line[mem.wr_line] = busy_count(mem.wr_line) + 1;
        w_active = 1;
        w_line = mem.wr_line;
        w_tag = mem.wr_tag;
        w_beat = 0;
        w_poison_acc = '0;
      end else if (mem.w_valid && mem.w_ready) begin
        w_data_acc[w_beat*DATA_BITS+:DATA_BITS] = mem.w_data;
        w_poison_acc[w_beat] = mem.w_poison;
        if (mem.w_strb != '1) fail($sformatf("writeback of %h with strobes %h", w_line, mem.w_strb));
        if (mem.w_last != (w_beat == BEATS - 1))
          fail($sformatf("w_last %0d on beat %0d of %h", mem.w_last, w_beat, w_line));
        w_beat++;
        if (w_beat == BEATS) begin
          resp_t b;
          write_rec_t rec;
          store_data[w_line] = w_data_acc;
          store_poison[w_line] = w_poison_acc;
          rec.line = w_line;
          rec.data = w_data_acc;
          rec.poison = w_poison_acc;
          done_writes.push_back(rec);
          writes++;
          writes_of[w_line] = (writes_of.exists(w_line) ? writes_of[w_line] : 0) + 1;
          b.line = w_line;
          b.tag = w_tag;
          b.due = 64'(cycle + longint'(rand_range(b_lat_min, b_lat_max)));
          b_q[mem_port_of(w_line)].push_back(b);
          w_active = 0;
        end
      end

      // B responses: one per lane per cycle, the oldest due
      for (int p = 0; p < MEM_PORTS; p++) begin
        if (b_q[p].size() != 0 && b_q[p][0].due <= 64'(cycle)) begin
          mem.b_valid[p] <= 1'b1;
          mem.b_tag[p] <= b_q[p][0].tag;
          mem.b_error[p] <= 1'b0;
          busy_line[b_q[p][0].line] = busy_count(b_q[p][0].line) - 1;
          wr_tag_busy.delete(b_q[p][0].tag);
          b_q[p].delete(0);
        end else begin
          mem.b_valid[p] <= 1'b0;
        end
      end

      // R lanes: hold a presented beat until taken, else pick a due burst
      for (int p = 0; p < MEM_PORTS; p++) begin
        if (presenting[p] < 0 && chance(r_valid_pct)) begin
          int pick;
          int due_count;
          pick = -1;
          due_count = 0;
          for (int q = 0; q < reads_q[p].size(); q++) begin
            if (reads_q[p][q].due <= 64'(cycle)) begin
              // without interleave finish a started burst first
              if (!interleave && reads_q[p][q].beat != 0) begin
                pick = q;
                break;
              end
              due_count++;
              if (pick < 0 || (interleave && ($urandom % due_count) == 0)) pick = q;
            end
          end
          presenting[p] = pick;
        end
        if (presenting[p] >= 0) begin
          read_t rd;
          int beat;
          rd = reads_q[p][presenting[p]];
          beat = int'(rd.beat);
          mem.r_valid[p] <= 1'b1;
          mem.r_tag[p] <= rd.tag;
          mem.r_data[p] <= beat_of(rd.data, beat);
          mem.r_poison[p] <= rd.poison[beat];
          mem.r_error[p] <= rd.error[beat];
          mem.r_last[p] <= (beat == BEATS - 1);
        end else begin
          mem.r_valid[p] <= 1'b0;
        end
      end

      mem.rd_ready <= chance(rd_ready_pct);
      mem.wr_ready <= !w_active && chance(wr_ready_pct);
      mem.w_ready <= w_active && chance(w_ready_pct);
    end
  end

endmodule
