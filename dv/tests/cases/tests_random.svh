// Random tests on fixed seeds (included in tb_top): backpressure on every channel, random
// memory latency, and per test contention, evictions, memory errors or atomics.

task rand_common();
  stress_knobs();
  l1_capacity = 8;
  for (int c = 0; c < NCL; c++) rnd_issue_pct[c] = 40;
endtask

task run_random_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "rand_mix", "rand_init": begin
      rand_common();
      footprint_lines(96);
    end
    "rand_hot": begin
      rand_common();
      footprint_lines(4);
      pct_store = 50;
    end
    "rand_evict": begin
      // few sets, more lines than ways: dirty victims, back-invalidation, writebacks
      rand_common();
      footprint_sets(2, NWAYS + 4);
      pct_store = 40;
    end
    "rand_memerr": begin
      rand_common();
      footprint_lines(96);
      for (int k = 0; k < 96; k += 11) begin
        if (k % 2) mem_rerr[footprint[k]] = 8'(1 << (k % NBEATS));
        else mem_poison[footprint[k]] = 8'(1 << (k % NBEATS));
      end
      mem_bresp_err_pct = 5;
    end
    "rand_amo": begin
      rand_common();
      footprint_lines(24);
      pct_amo = 20;
    end
    default: found = 1'b0;
  endcase
  if (!found) return;
  run_random(len, int'(max_cycles));
  end_check();
  details = {details, $sformatf(" ops/client=%0d", len)};
endtask
