// Unit test of the arrays: SECDED against a reference code built from its
// definition, PLRU, tag/directory arrays and data arrays against behavioral models.

module pyl2_arrays_tb;
  import pyl2_pkg::*;

  localparam int unsigned SB_COUNT = (SETS < SUBBANKS) ? SETS : SUBBANKS;
  localparam int unsigned SB_BITS = $clog2(SB_COUNT);
  localparam int unsigned ROWS = SETS / SB_COUNT;
  localparam int unsigned ROW_BITS = $bits(tag_row_t);
  localparam int unsigned ENTRY_BITS = $bits(dir_entry_t);
  localparam int unsigned CODE_BITS = DATA_BITS + BEAT_ECC_BITS;
  localparam int unsigned WORD_KEYS = SETS * WAYS * BEATS;
`ifdef PYL2_ASAP7_MACROS
  localparam bit INJECT = 1'b0;  // macro tiles: no behavioral array to flip bits in
`else
  localparam bit INJECT = 1'b1;
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  always #5 clk = !clk;

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned checks;
  int unsigned errors;

  task automatic expect_true(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 8) $display("  mismatch at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic start_test();
    checks = 0;
    errors = 0;
  endtask

  // A test with no checks counts as failed: it could not have failed otherwise
  task automatic end_test(input string name);
    if (errors == 0 && checks > 0) begin
      passed++;
      $display("PASS %s (%0d checks)", name, checks);
    end else begin
      failed++;
      $display("FAIL %s: %0d of %0d checks failed", name, errors, checks);
    end
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
  endtask

  // ===========================================================================
  // SECDED
  // ===========================================================================
  logic [63:0] enc_data;
  logic enc_poison;
  logic [7:0] enc_check;
  logic [63:0] dec_data_in;
  logic [7:0] dec_check_in;
  logic [63:0] dec_data;
  logic dec_ce;
  logic dec_ue;
  logic [7:0] dec_syndrome;

  pyl2_secded_enc u_enc (
      .data_i  (enc_data),
      .poison_i(enc_poison),
      .check_o (enc_check)
  );

  pyl2_secded_dec u_dec (
      .data_i    (dec_data_in),
      .check_i   (dec_check_in),
      .data_o    (dec_data),
      .ce_o      (dec_ce),
      .ue_o      (dec_ue),
      .syndrome_o(dec_syndrome)
  );

  // Reference code from its definition: data columns are the weight-3 patterns
  // in lexicographic order, then weight-5 runs {k..k+4 mod 8}; check bit i is 1 << i.
  logic [7:0] code_column[72];

  function automatic void build_code();
    int n = 0;
    for (int i = 0; i < 8; i++) begin
      for (int j = i + 1; j < 8; j++) begin
        for (int k = j + 1; k < 8; k++) code_column[n++] = 8'((1 << i) | (1 << j) | (1 << k));
      end
    end
    for (int k = 0; k < 8; k++) begin
      logic [7:0] column = '0;
      for (int b = 0; b < 5; b++) column[(k+b)%8] = 1'b1;
      code_column[n++] = column;
    end
    for (int i = 0; i < 8; i++) code_column[64+i] = 8'(1 << i);
  endfunction

  // Row by row: check bit i is the parity of the data bits whose column has bit i
  function automatic logic [7:0] ref_check(input logic [63:0] data);
    logic [7:0] check = '0;
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < 64; j++) if (code_column[j][i]) check[i] ^= data[j];
    end
    return check;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  task automatic drive_decoder(input logic [71:0] word);
    dec_data_in  = word[63:0];
    dec_check_in = word[71:64];
    #1;
  endtask

  task automatic test_secded_clean();
    start_test();
    for (int n = 0; n < 3000; n++) begin
      logic [63:0] data = (n == 0) ? '0 : (n == 1) ? '1 : random64();
      enc_data   = data;
      enc_poison = 1'b0;
      #1;
      expect_true(enc_check == ref_check(data), $sformatf(
                  "check of %h: %h, reference %h", data, enc_check, ref_check(data)));
      drive_decoder({enc_check, data});
      expect_true(!dec_ce && !dec_ue && dec_data == data, $sformatf(
                  "clean %h decoded ce %b ue %b", data, dec_ce, dec_ue));
    end
    end_test("secded_clean_words");
  endtask

  task automatic test_secded_single();
    start_test();
    for (int position = 0; position < 72; position++) begin
      for (int n = 0; n < 40; n++) begin
        logic [63:0] data = random64();
        logic [71:0] word = {ref_check(data), data};
        word[position] = !word[position];
        drive_decoder(word);
        expect_true(dec_ce && !dec_ue && dec_data == data, $sformatf(
                    "bit %0d of %h: ce %b ue %b data %h", position, data, dec_ce, dec_ue, dec_data
                    ));
        expect_true(dec_syndrome == code_column[position], $sformatf(
                    "bit %0d: syndrome %h, column %h", position, dec_syndrome, code_column[position]
                    ));
      end
    end
    end_test("secded_single_bit_exhaustive");
  endtask

  task automatic test_secded_double();
    start_test();
    for (int n = 0; n < 6000; n++) begin
      logic [63:0] data = random64();
      logic [71:0] word = {ref_check(data), data};
      int first = $urandom % 72;
      int second = (first + 1 + ($urandom % 71)) % 72;
      word[first]  = !word[first];
      word[second] = !word[second];
      drive_decoder(word);
      expect_true(dec_ue && !dec_ce, $sformatf(
                  "bits %0d,%0d of %h: ce %b ue %b", first, second, data, dec_ce, dec_ue));
    end
    end_test("secded_double_bit_random");
  endtask

  task automatic test_secded_poison();
    start_test();
    for (int n = 0; n < 3000; n++) begin
      logic [63:0] data = (n == 0) ? '0 : (n == 1) ? '1 : random64();
      enc_data   = data;
      enc_poison = 1'b1;
      #1;
      expect_true(enc_check == ~ref_check(data), $sformatf("poison check of %h: %h", data, enc_check
                  ));
      drive_decoder({enc_check, data});
      expect_true(dec_ue && !dec_ce && dec_data == data, $sformatf(
                  "poisoned %h decoded ce %b ue %b", data, dec_ce, dec_ue));
    end
    end_test("secded_poison_uncorrectable");
  endtask

  // ===========================================================================
  // PLRU, at several way counts
  // ===========================================================================
  pyl2_plru_check #(.WAYS(2)) u_plru2 ();
  pyl2_plru_check #(.WAYS(4)) u_plru4 ();
  pyl2_plru_check #(.WAYS(8)) u_plru8 ();
  pyl2_plru_check #(.WAYS(12)) u_plru12 ();
  pyl2_plru_check #(.WAYS(16)) u_plru16 ();

  task automatic add_counts(input int unsigned run_checks, input int unsigned run_errors);
    checks += run_checks;
    errors += run_errors;
  endtask

  task automatic test_plru();
    int unsigned run_checks;
    int unsigned run_errors;
    start_test();
    u_plru2.run(run_checks, run_errors);
    add_counts(run_checks, run_errors);
    u_plru4.run(run_checks, run_errors);
    add_counts(run_checks, run_errors);
    u_plru8.run(run_checks, run_errors);
    add_counts(run_checks, run_errors);
    u_plru12.run(run_checks, run_errors);
    add_counts(run_checks, run_errors);
    u_plru16.run(run_checks, run_errors);
    add_counts(run_checks, run_errors);
    end_test("plru_pick_touch");
  endtask

  // ===========================================================================
  // Tag/directory arrays
  // ===========================================================================
  pyl2_tagdir_if tagdir_bus ();

  logic tag_inject_arm;
  logic [3:0] tag_inject_way;
  logic tag_injected;

  pyl2_tagdir u_tagdir (
      .clk_i (clk),
      .rst_ni(rst_n),
      .tagdir(tagdir_bus),
      .inject_arm_i(tag_inject_arm),
      .inject_way_i(tag_inject_way),
      .injected_o(tag_injected)
  );

  // ERR_INJECT as the register block keeps it: ARM clears on the reported write
  always @(posedge clk) if (tag_injected) tag_inject_arm <= 1'b0;

  tag_row_t tag_model[SETS];

  function automatic tag_row_t random_row();
    logic [ROW_BITS+31:0] bits;
    for (int i = 0; i < ROW_BITS; i += 32) bits[i+:32] = $urandom;
    return tag_row_t'(bits[ROW_BITS-1:0]);
  endfunction

  task automatic tag_idle();
    tagdir_bus.rd_valid = 1'b0;
    tagdir_bus.wr_valid = 1'b0;
    tagdir_bus.rd_set   = '0;
    tagdir_bus.wr_set   = '0;
    tagdir_bus.wr_row   = '0;
  endtask

  // Reset, then expect init_done exactly SETS / sub-banks cycles later
  task automatic tag_reset_and_init();
    int waited = 0;
    rst_n = 1'b0;
    step();  // a request still driven in the first reset cycle is harmless
    tag_idle();
    repeat (3) step();
    expect_true(!tagdir_bus.init_done, "init_done high in reset");
    rst_n = 1'b1;
    while (!tagdir_bus.init_done && waited < 4 * ROWS + 10) begin
      step();
      waited++;
    end
    expect_true(waited == ROWS, $sformatf("init_done after %0d cycles, expected %0d", waited, ROWS
                ));
    for (int s = 0; s < SETS; s++) tag_model[s] = '0;
  endtask

  // Reads every set back-to-back and compares with the model
  task automatic tag_read_all();
    for (int s = 0; s <= SETS; s++) begin
      if (s < SETS) begin
        tagdir_bus.rd_valid = 1'b1;
        tagdir_bus.rd_set   = set_t'(s);
      end else begin
        tagdir_bus.rd_valid = 1'b0;
      end
      step();
      if (s < SETS) begin
        expect_true(tagdir_bus.rd_row == tag_model[s] && tagdir_bus.rd_parity_err == '0, $sformatf(
                    "set %0d read %h parity_err %b, model %h",
                    s,
                    tagdir_bus.rd_row,
                    tagdir_bus.rd_parity_err,
                    tag_model[s]
                    ));
      end
    end
    tag_idle();
  endtask

  // Random reads and writes, never one sub-bank twice in a cycle
  task automatic tag_random_traffic(input int cycles);
    bit pending = 0;
    int pending_set;
    for (int n = 0; n < cycles; n++) begin
      int rd_set = $urandom % SETS;
      int wr_set = $urandom % SETS;
      bit do_read = ($urandom % 10) < 6;
      bit do_write = ($urandom % 10) < 5;
      tag_row_t row = random_row();
      tag_row_t expected;
      if (do_read && do_write && (rd_set % SB_COUNT) == (wr_set % SB_COUNT)) do_write = 0;
      tagdir_bus.rd_valid = do_read;
      tagdir_bus.rd_set = set_t'(rd_set);
      tagdir_bus.wr_valid = do_write;
      tagdir_bus.wr_set = set_t'(wr_set);
      tagdir_bus.wr_row = row;
      expected = tag_model[rd_set];
      if (do_write) tag_model[wr_set] = row;
      step();
      if (do_read) begin
        expect_true(tagdir_bus.rd_row == expected && tagdir_bus.rd_parity_err == '0, $sformatf(
                    "set %0d read %h perr %b, model %h",
                    rd_set,
                    tagdir_bus.rd_row,
                    tagdir_bus.rd_parity_err,
                    expected
                    ));
      end
    end
    tag_idle();
    step();
  endtask

  task automatic test_tagdir_init();
    start_test();
    tag_idle();
    tag_reset_and_init();
    tag_read_all();
    end_test("tagdir_init_all_invalid");
  endtask

  task automatic test_tagdir_traffic();
    start_test();
    tag_random_traffic(4000);
    tag_read_all();
    end_test("tagdir_random_read_write");
  endtask

  // Reset in the middle of traffic: every row is invalid again afterwards
  task automatic test_tagdir_reset_under_traffic();
    start_test();
    tag_random_traffic(500);
    tagdir_bus.wr_valid = 1'b1;
    tagdir_bus.wr_set   = '0;
    tagdir_bus.wr_row   = random_row();
    tag_reset_and_init();
    tag_idle();
    tag_read_all();
    end_test("tagdir_reset_under_traffic");
  endtask

  // Parity: flip one stored bit of one way, expect exactly that way flagged
  logic tag_flip;
  int   tag_flip_sb;
  int   tag_flip_row;
  int   tag_flip_bit;

`ifndef PYL2_ASAP7_MACROS
  for (genvar s = 0; s < SB_COUNT; s++) begin : g_tag_inject
    always @(posedge clk) begin
      if (tag_flip && tag_flip_sb == s) begin
        u_tagdir.g_sb[s].u_ram.g_behavioral.mem[tag_flip_row][tag_flip_bit] <=
            !u_tagdir.g_sb[s].u_ram.g_behavioral.mem[tag_flip_row][tag_flip_bit];
      end
    end
  end
`endif

  task automatic tag_flip_stored_bit(input int set, input int position);
    tag_flip = 1'b1;
    tag_flip_sb = set % SB_COUNT;
    tag_flip_row = set / SB_COUNT;
    tag_flip_bit = position;
    step();
    tag_flip = 1'b0;
  endtask

  task automatic test_tagdir_parity();
    start_test();
    for (int n = 0; n < 200; n++) begin
      int set = $urandom % SETS;
      int way = $urandom % WAYS;
      // an entry bit of the way, or the way's own parity bit (stored above the row)
      bit hit_parity = ($urandom % 4) == 0;
      int position = hit_parity ? ROW_BITS + way : PLRU_W + way * ENTRY_BITS + ($urandom % ENTRY_BITS);
      tag_flip_stored_bit(set, position);
      tagdir_bus.rd_valid = 1'b1;
      tagdir_bus.rd_set   = set_t'(set);
      step();
      tagdir_bus.rd_valid = 1'b0;
      expect_true(
          tagdir_bus.rd_parity_err == (way_mask_t'(1) << way), $sformatf(
          "set %0d way %0d bit %0d: parity_err %b", set, way, position, tagdir_bus.rd_parity_err));
      // rewriting the row clears the error
      tagdir_bus.wr_valid = 1'b1;
      tagdir_bus.wr_set = set_t'(set);
      tagdir_bus.wr_row = random_row();
      tag_model[set] = tagdir_bus.wr_row;
      step();
      tagdir_bus.wr_valid = 1'b0;
      tagdir_bus.rd_valid = 1'b1;
      step();
      tagdir_bus.rd_valid = 1'b0;
      expect_true(tagdir_bus.rd_parity_err == '0 && tagdir_bus.rd_row == tag_model[set], $sformatf(
                  "set %0d after rewrite: parity_err %b", set, tagdir_bus.rd_parity_err));
    end
    end_test("tagdir_parity_error_per_way");
  endtask

  // A parity flag belongs to the read of the cycle before: none without a read, also
  // in reset while the macro output still holds a row with a bad way
  task automatic test_tagdir_no_flag_without_read();
    start_test();
    for (int n = 0; n < 8; n++) begin
      int set = ($urandom % ROWS) * SB_COUNT;  // sub-bank 0: reset points the output mux there
      int way = $urandom % WAYS;
      int position = PLRU_W + way * ENTRY_BITS + ($urandom % ENTRY_BITS);
      int waited = 0;
      tag_flip_stored_bit(set, position);
      tagdir_bus.rd_valid = 1'b1;
      tagdir_bus.rd_set   = set_t'(set);
      step();
      tagdir_bus.rd_valid = 1'b0;
      expect_true(tagdir_bus.rd_parity_err == (way_mask_t'(1) << way), $sformatf(
                  "set %0d way %0d: parity_err %b on the read", set, way, tagdir_bus.rd_parity_err
                  ));
      step();
      expect_true(tagdir_bus.rd_parity_err == '0, $sformatf(
                  "parity_err %b in the cycle after the read", tagdir_bus.rd_parity_err));
      rst_n = 1'b0;
      repeat (3) begin
        step();
        expect_true(tagdir_bus.rd_parity_err == '0, $sformatf(
                    "parity_err %b in reset", tagdir_bus.rd_parity_err));
      end
      rst_n = 1'b1;
      while (!tagdir_bus.init_done && waited < 4 * ROWS + 10) begin
        expect_true(tagdir_bus.rd_parity_err == '0, $sformatf(
                    "parity_err %b during init", tagdir_bus.rd_parity_err));
        step();
        waited++;
      end
      expect_true(tagdir_bus.init_done, "no init_done after reset");
      for (int s = 0; s < SETS; s++) tag_model[s] = '0;
    end
    tag_read_all();
    end_test("tagdir_no_parity_flag_without_read");
  endtask

  // ERR_INJECT with TAG: the first row write after arming stores WAY's parity bit
  // inverted (nothing for a way >= WAYS) and reports it in its cycle, so ARM clears; the
  // next write, and reads, are untouched; rewriting the row clears the error
  task automatic test_tagdir_inject();
    start_test();
    for (int n = 0; n < 120; n++) begin
      int set = $urandom % SETS;
      int next_set = (set + 1 + ($urandom % (SETS - 1))) % SETS;
      int way = (n % 4 == 3) ? WAYS + ($urandom % (17 - WAYS)) : $urandom % WAYS;
      int idle = $urandom % 4;
      way_mask_t expected;
      if (way > 15) way = 15;
      expected = (way < WAYS) ? (way_mask_t'(1) << way) : '0;
      tag_inject_arm = 1'b1;
      tag_inject_way = 4'(way);
      // armed with reads only: nothing is reported or flipped
      repeat (idle) begin
        tagdir_bus.rd_valid = 1'b1;
        tagdir_bus.rd_set   = set_t'(next_set);
        step();
        expect_true(!tag_injected && tag_inject_arm, "injection reported without a row write");
      end
      tagdir_bus.rd_valid = 1'b0;
      tagdir_bus.wr_valid = 1'b1;
      tagdir_bus.wr_set   = set_t'(set);
      tagdir_bus.wr_row   = random_row();
      tag_model[set] = tagdir_bus.wr_row;
      #1;
      expect_true(tag_injected, $sformatf("no report in the armed write (way %0d)", way));
      step();
      expect_true(!tag_inject_arm, "ARM still set after the armed write");
      // the next write, in the cycle right after, takes nothing
      tagdir_bus.wr_set = set_t'(next_set);
      tagdir_bus.wr_row = random_row();
      tag_model[next_set] = tagdir_bus.wr_row;
      #1;
      expect_true(!tag_injected, "report on the write after the armed one");
      step();
      tagdir_bus.wr_valid = 1'b0;
      tagdir_bus.rd_valid = 1'b1;
      tagdir_bus.rd_set   = set_t'(set);
      step();
      expect_true(tagdir_bus.rd_row == tag_model[set] && tagdir_bus.rd_parity_err == expected,
                  $sformatf("set %0d way %0d: read %h parity_err %b, expected %b", set, way,
                            tagdir_bus.rd_row, tagdir_bus.rd_parity_err, expected));
      tagdir_bus.rd_set = set_t'(next_set);
      step();
      expect_true(tagdir_bus.rd_row == tag_model[next_set] && tagdir_bus.rd_parity_err == '0,
                  $sformatf("next set %0d: parity_err %b", next_set, tagdir_bus.rd_parity_err));
      // rewrite clears it
      tagdir_bus.rd_valid = 1'b0;
      tagdir_bus.wr_valid = 1'b1;
      tagdir_bus.wr_set   = set_t'(set);
      tagdir_bus.wr_row   = random_row();
      tag_model[set] = tagdir_bus.wr_row;
      step();
      tagdir_bus.wr_valid = 1'b0;
      tagdir_bus.rd_valid = 1'b1;
      step();
      expect_true(tagdir_bus.rd_parity_err == '0, $sformatf("set %0d after rewrite: parity_err %b",
                                                             set, tagdir_bus.rd_parity_err));
      tag_idle();
    end
    tag_inject_arm = 1'b0;
    tag_read_all();
    end_test("tagdir_inject_parity");
  endtask

  // ===========================================================================
  // Data arrays
  // ===========================================================================
  pyl2_data_if data_bus ();
  logic inject_arm;
  logic inject_double;
  logic inject_tag;
  logic injected;

  pyl2_data u_data (
      .clk_i(clk),
      .rst_ni(rst_n),
      .data(data_bus),
      .inject_arm_i(inject_arm),
      .inject_double_i(inject_double),
      .inject_tag_i(inject_tag),
      .injected_o(injected)
  );

  // ERR_INJECT as the register block keeps it: ARM clears on the reported write
  always @(posedge clk) if (injected) inject_arm <= 1'b0;

  // Macro writes, counted at the RAM wrappers' ports
  int unsigned macro_writes = 0;
  for (genvar s = 0; s < SB_COUNT; s++) begin : g_write_count
    always @(posedge clk) begin
      if (u_data.g_sb[s].u_ram.req_i && u_data.g_sb[s].u_ram.write_i) macro_writes++;
    end
  end

  typedef enum int {
    OP_READ,
    OP_WRITE,
    OP_RMW,
    OP_AMO,
    OP_SCRUB
  } tb_op_e;

  typedef struct {
    beat_data_t data;
    word_mask_t poison;  // uncorrectable: data of the word is not compared
    word_mask_t single;  // one flipped stored bit, corrected on read
  } word_state_t;

  typedef struct {
    int unsigned due;
    int key;
    beat_data_t data;
    word_mask_t ue;
    word_mask_t ce;
  } expected_read_t;

  // A scrub waits for its write slot; a WRITE, RMW or AMO of its word in the three
  // requests after it cancels the rewrite
  typedef struct {
    int unsigned write_cycle;
    int unsigned issue_cycle;
    int key;
    bit cancelled;
    bit correctable;  // the word read had a single-bit error only
  } pending_scrub_t;

  word_state_t data_model[int];
  expected_read_t expected_reads[$];
  pending_scrub_t pending_scrubs[$];
  int unsigned inject_due[$];  // cycles in which injected_o must pulse
  int unsigned inject_random_pct = 0;  // chance per cycle to arm while disarmed

  // Macro writes the model expects: a WRITE one cycle after its request, an RMW or
  // AMO RMW_LAT + 1 after (scrub rewrites are added when they resolve)
  typedef struct {
    int unsigned write_cycle;
    int key;
    bit rmw_stage;
  } macro_write_t;
  macro_write_t scheduled_writes[$];
  int unsigned scrub_rewrites = 0;
  int unsigned scrub_cancels = 0;
  bit macro_busy[longint];  // {macro cycle, sub-bank}
  int unsigned rmw_cycle[int];  // word key -> cycle of its last RMW request

  function automatic int word_key(input int set, input int way, input int beat);
    return (set * WAYS + way) * BEATS + beat;
  endfunction

  function automatic beat_data_t random_beat();
    beat_data_t beat;
    for (int i = 0; i < DATA_BITS; i += 32) beat[i+:32] = $urandom;
    return beat;
  endfunction

  function automatic longint busy_key(input int unsigned macro_cycle, input int set);
    return longint'(macro_cycle) * SB_COUNT + (set % SB_COUNT);
  endfunction

  // The pipe's rules: one macro access per sub-bank and cycle (an RMW also
  // writes at t + RMW_LAT + 1), and no access to a word inside its RMW window
  function automatic bit can_issue(input tb_op_e op, input int set, input int key);
    if (macro_busy.exists(busy_key(cycle + 1, set))) return 0;
    if ((op == OP_RMW || op == OP_AMO || op == OP_SCRUB) && macro_busy.exists(
            busy_key(cycle + RMW_LAT + 1, set)
        ))
      return 0;
    if (rmw_cycle.exists(key) && cycle - rmw_cycle[key] <= RMW_LAT) return 0;
    return 1;
  endfunction

  task automatic data_idle();
    data_bus.req_valid = 1'b0;
    data_bus.req_op = DATA_READ;
    data_bus.req_set = '0;
    data_bus.req_way = '0;
    data_bus.req_beat = '0;
    data_bus.req_wdata = '0;
    data_bus.req_wstrb = '0;
    data_bus.req_wpoison = '0;
    data_bus.req_amo = 1'b0;
    data_bus.req_amo_op = AMO_SWAP;
    data_bus.req_amo_double = 1'b0;
    data_bus.req_amo_offset = '0;
    data_bus.req_amo_operand = '0;
  endtask

  // Reference AMO on one field, written per size with native types
  function automatic beat_data_t ref_amo(input beat_data_t old, input amo_op_e op,
                                         input bit is_double, input int lane,
                                         input logic [63:0] operand);
    beat_data_t result = old;
    if (is_double) begin
      longint unsigned a = old[lane*32+:64];
      longint unsigned b = operand;
      longint signed_a = a;
      longint signed_b = b;
      longint unsigned r;
      case (op)
        AMO_SWAP: r = b;
        AMO_ADD:  r = a + b;
        AMO_AND:  r = a & b;
        AMO_OR:   r = a | b;
        AMO_XOR:  r = a ^ b;
        AMO_MIN:  r = (signed_a < signed_b) ? a : b;
        AMO_MAX:  r = (signed_a > signed_b) ? a : b;
        AMO_MINU: r = (a < b) ? a : b;
        default:  r = (a > b) ? a : b;
      endcase
      result[lane*32+:64] = r;
    end else begin
      int unsigned a = old[lane*32+:32];
      int unsigned b = operand[31:0];
      int signed_a = a;
      int signed_b = b;
      int unsigned r;
      case (op)
        AMO_SWAP: r = b;
        AMO_ADD:  r = a + b;
        AMO_AND:  r = a & b;
        AMO_OR:   r = a | b;
        AMO_XOR:  r = a ^ b;
        AMO_MIN:  r = (signed_a < signed_b) ? a : b;
        AMO_MAX:  r = (signed_a > signed_b) ? a : b;
        AMO_MINU: r = (a < b) ? a : b;
        default:  r = (a > b) ? a : b;
      endcase
      result[lane*32+:32] = r;
    end
    return result;
  endfunction

  // Drives one request in the current cycle and applies it to the model
  task automatic data_issue(input tb_op_e op, input int set, input int way, input int beat,
                            input beat_data_t wdata, input beat_strb_t wstrb,
                            input word_mask_t wpoison, input amo_op_e amo_op, input bit amo_double,
                            input int amo_lane, input logic [63:0] operand);
    int key = word_key(set, way, beat);
    word_state_t state;
    data_bus.req_valid = 1'b1;
    data_bus.req_set = set_t'(set);
    data_bus.req_way = way_t'(way);
    data_bus.req_beat = beat_t'(beat);
    data_bus.req_wdata = wdata;
    data_bus.req_wstrb = wstrb;
    data_bus.req_wpoison = wpoison;
    data_bus.req_amo = (op == OP_AMO);
    data_bus.req_amo_op = amo_op;
    data_bus.req_amo_double = amo_double;
    data_bus.req_amo_offset = OFFSET_BITS'(beat * STRB_BITS + amo_lane * 4);
    data_bus.req_amo_operand = operand;
    case (op)
      OP_READ:  data_bus.req_op = DATA_READ;
      OP_WRITE: data_bus.req_op = DATA_WRITE;
      OP_SCRUB: data_bus.req_op = DATA_SCRUB;
      default:  data_bus.req_op = DATA_RMW;
    endcase
    macro_busy[busy_key(cycle+1, set)] = 1;
    if (op != OP_READ && op != OP_SCRUB) begin
      foreach (pending_scrubs[i]) begin
        if (pending_scrubs[i].key == key && cycle - pending_scrubs[i].issue_cycle < RMW_LAT) begin
          pending_scrubs[i].cancelled = 1'b1;
        end
      end
    end
    if (op == OP_WRITE) begin
      data_model[key] = '{data: wdata, poison: wpoison, single: '0};
      scheduled_writes.push_back('{write_cycle: cycle + 1, key: key, rmw_stage: 1'b0});
      return;
    end
    state = data_model[key];
    expected_reads.push_back('{due: cycle + DATA_RD_LAT, key: key, data: state.data,
                             ue: state.poison, ce: state.single});
    if (op == OP_READ) return;
    // Scrub, RMW and AMO: the write lands later; corrected words are rewritten clean
    macro_busy[busy_key(cycle+RMW_LAT+1, set)] = 1;
    if (op == OP_SCRUB) begin
      pending_scrubs.push_back('{write_cycle: cycle + RMW_LAT + 1, issue_cycle: cycle, key: key,
                               cancelled: 1'b0,
                               correctable: state.single != '0 && state.poison == '0});
      return;
    end
    rmw_cycle[key] = cycle;
    if (op == OP_RMW) begin
      for (int i = 0; i < STRB_BITS; i++) begin
        if (wstrb[i]) state.data[i*8+:8] = wdata[i*8+:8];
      end
      for (int w = 0; w < WORDS; w++) begin
        if (&wstrb[w*8+:8]) state.poison[w] = 1'b0;
      end
    end else begin
      state.data = ref_amo(state.data, amo_op, amo_double, amo_lane, operand);
    end
    state.single = '0;
    data_model[key] = state;
    scheduled_writes.push_back('{write_cycle: cycle + RMW_LAT + 1, key: key, rmw_stage: 1'b1});
  endtask

  // The armed flip lands on the first macro write; of two in one cycle the RMW-stage one.
  // Word 0 stored poisoned keeps its pattern.
  task automatic model_injection(input macro_write_t writes[$]);
    int pick = 0;
    int key;
    if (!inject_arm || inject_tag || writes.size() == 0) return;
    foreach (writes[i]) if (writes[i].rmw_stage) pick = i;
    key = writes[pick].key;
    if (!data_model[key].poison[0]) begin
      if (inject_double) data_model[key].poison[0] = 1'b1;
      else data_model[key].single[0] = 1'b1;
    end
    inject_due.push_back(cycle);
  endtask

  // Advances a cycle and checks the read data due in it
  task automatic data_step();
    macro_write_t writes_now[$];
    step();
    data_idle();
    if (!inject_arm && inject_random_pct > 0 && ($urandom % 100) < inject_random_pct) begin
      inject_arm = 1'b1;
      inject_double = ($urandom % 3) == 0;
      #1;  // let the armed write path settle before it is checked
    end
    for (int i = scheduled_writes.size() - 1; i >= 0; i--) begin  // WRITE and RMW delays differ
      if (scheduled_writes[i].write_cycle == cycle) begin
        writes_now.push_back(scheduled_writes[i]);
        scheduled_writes.delete(i);
      end
    end
    // A scrub due now rewrites its word if it is still correctable and nothing cancelled it
    while (pending_scrubs.size() > 0 && pending_scrubs[0].write_cycle == cycle) begin
      pending_scrub_t scrub = pending_scrubs.pop_front();
      if (scrub.cancelled) begin
        if (scrub.correctable) scrub_cancels++;
      end else if (data_model[scrub.key].single != '0 && data_model[scrub.key].poison == '0) begin
        data_model[scrub.key].single = '0;
        scrub_rewrites++;
        writes_now.push_back('{write_cycle: cycle, key: scrub.key, rmw_stage: 1'b1});
      end
    end
    model_injection(writes_now);
    if (inject_due.size() > 0 && inject_due[0] == cycle) begin
      void'(inject_due.pop_front());
      expect_true(injected, "no injection pulse in the armed write's cycle");
    end else begin
      expect_true(!injected, "injection pulse without an armed write");
    end
    if (expected_reads.size() > 0 && expected_reads[0].due == cycle) begin
      expected_read_t exp_read = expected_reads.pop_front();
      bit data_ok = 1;
      for (int w = 0; w < WORDS; w++) begin
        if (!exp_read.ue[w] && data_bus.rd_data[w*64+:64] != exp_read.data[w*64+:64]) data_ok = 0;
      end
      expect_true(data_bus.rd_valid, $sformatf("no read data for word %0d", exp_read.key));
      expect_true(data_ok, $sformatf(
                  "word %0d read %h, model %h (ue %b)",
                  exp_read.key,
                  data_bus.rd_data,
                  exp_read.data,
                  exp_read.ue
                  ));
      expect_true(data_bus.rd_ue == exp_read.ue && data_bus.rd_ce == exp_read.ce, $sformatf(
                  "word %0d ce %b ue %b, model ce %b ue %b",
                  exp_read.key,
                  data_bus.rd_ce,
                  data_bus.rd_ue,
                  exp_read.ce,
                  exp_read.ue
                  ));
    end else begin
      expect_true(!data_bus.rd_valid, "read data without a request");
    end
  endtask

  task automatic data_drain();
    repeat (RMW_LAT + 4) data_step();
  endtask

  task automatic data_write(input int set, input int way, input int beat, input beat_data_t wdata,
                            input word_mask_t wpoison);
    while (!can_issue(OP_WRITE, set, word_key(set, way, beat))) data_step();
    data_issue(OP_WRITE, set, way, beat, wdata, '0, wpoison, AMO_SWAP, 0, 0, '0);
    data_step();
  endtask

  task automatic data_read(input int set, input int way, input int beat);
    while (!can_issue(OP_READ, set, word_key(set, way, beat))) data_step();
    data_issue(OP_READ, set, way, beat, '0, '0, '0, AMO_SWAP, 0, 0, '0);
    data_step();
  endtask

  task automatic data_rmw(input int set, input int way, input int beat, input beat_data_t wdata,
                          input beat_strb_t wstrb);
    while (!can_issue(OP_RMW, set, word_key(set, way, beat))) data_step();
    data_issue(OP_RMW, set, way, beat, wdata, wstrb, '0, AMO_SWAP, 0, 0, '0);
    data_step();
  endtask

  task automatic data_scrub(input int set, input int way, input int beat);
    while (!can_issue(OP_SCRUB, set, word_key(set, way, beat))) data_step();
    data_issue(OP_SCRUB, set, way, beat, '0, '0, '0, AMO_SWAP, 0, 0, '0);
    data_step();
  endtask

  task automatic data_amo(input int set, input int way, input int beat, input amo_op_e op,
                          input bit is_double, input int lane, input logic [63:0] operand);
    while (!can_issue(OP_AMO, set, word_key(set, way, beat))) data_step();
    data_issue(OP_AMO, set, way, beat, '0, '0, '0, op, is_double, lane, operand);
    data_step();
  endtask

  function automatic beat_strb_t random_strobes();
    beat_strb_t strobes;
    case ($urandom % 5)
      0: strobes = '0;
      1: strobes = '1;
      2: begin  // whole 64-bit words
        strobes = '0;
        for (int w = 0; w < WORDS; w++) if ($urandom % 2) strobes[w*8+:8] = '1;
      end
      default: for (int i = 0; i < STRB_BITS; i++) strobes[i] = ($urandom % 2) == 1;
    endcase
    return strobes;
  endfunction

  function automatic logic [63:0] random_operand();
    case ($urandom % 4)
      0: return 64'(int'($urandom % 16) - 8);  // small, both signs
      1: return {$urandom % 2 == 1, 63'($urandom)};
      default: return random64();
    endcase
  endfunction

  // Random mix over a small pool of lines, so words are reused and sub-banks collide
  task automatic test_data_random();
    int pool_set[16];
    int pool_way[16];
    int unsigned rewrites_before = scrub_rewrites;
    int unsigned cancels_before = scrub_cancels;
    int scrub_line = 0;
    int scrub_beat = 0;
    int unsigned scrub_cycle = 0;
    start_test();
    data_idle();
    inject_random_pct = 4;  // single and double flips for the scrubs to find
    for (int i = 0; i < 16; i++) begin
      pool_set[i] = (i < 4) ? i : $urandom % SETS;  // the first four cover every sub-bank
      pool_way[i] = $urandom % WAYS;
    end
    for (int n = 0; n < 8000; n++) begin
      int line = $urandom % 16;
      int set = pool_set[line];
      int way = pool_way[line];
      int beat = $urandom % BEATS;
      int key = word_key(set, way, beat);
      int pick = $urandom % 100;
      tb_op_e op;
      if (!data_model.exists(key)) op = OP_WRITE;
      else if (pick < 30) op = OP_READ;
      else if (pick < 55) op = OP_WRITE;
      else if (pick < 75) op = OP_RMW;
      else if (pick < 87) op = OP_AMO;
      else op = OP_SCRUB;
      // often a write of the beat a scrub just read, inside its window
      if (cycle - scrub_cycle < RMW_LAT && ($urandom % 100) < 40) begin
        line = scrub_line;
        beat = scrub_beat;
        set  = pool_set[line];
        way  = pool_way[line];
        key  = word_key(set, way, beat);
        op   = ($urandom % 2) ? OP_WRITE : OP_RMW;
      end
      if (($urandom % 10) < 8 && can_issue(op, set, key)) begin
        word_mask_t poison = '0;
        bit is_double = ($urandom % 2) == 1;
        int lane = $urandom % (DATA_BITS / 32);
        if (is_double) lane = lane & ~1;
        for (int w = 0; w < WORDS; w++) poison[w] = ($urandom % 8) == 0;
        data_issue(op, set, way, beat, random_beat(), random_strobes(), poison,
                   amo_op_e'($urandom % 9), is_double, lane, random_operand());
        if (op == OP_SCRUB) begin
          scrub_line  = line;
          scrub_beat  = beat;
          scrub_cycle = cycle;
        end
      end
      data_step();
    end
    inject_random_pct = 0;
    data_drain();
    inject_arm = 1'b0;
    expect_true(expected_reads.size() == 0, "reads left without data");
    expect_true(scrub_rewrites > rewrites_before && scrub_cancels > cancels_before, $sformatf(
                "scrub rewrites %0d, cancels %0d: both cases must occur",
                scrub_rewrites - rewrites_before,
                scrub_cancels - cancels_before
                ));
    $display("  scrub rewrites %0d, cancelled rewrites %0d", scrub_rewrites - rewrites_before,
             scrub_cancels - cancels_before);
    end_test("data_random_read_write_rmw_amo_scrub_inject");
  endtask

  // Full line write then read-back of every beat of every sub-bank
  task automatic test_data_lines();
    start_test();
    for (int s = 0; s < 2 * SB_COUNT; s++) begin
      int set = (s < SB_COUNT) ? s : $urandom % SETS;
      int way = (s == 0) ? WAYS - 1 : $urandom % WAYS;
      for (int b = 0; b < BEATS; b++) data_write(set, way, b, random_beat(), '0);
      for (int b = 0; b < BEATS; b++) data_read(set, way, b);
    end
    data_drain();
    end_test("data_line_write_read");
  endtask

  // Stored-bit flips through the behavioral array (word address {set>>2, way, beat})
  logic data_flip;
  int data_flip_sb;
  int data_flip_addr;
  logic [CODE_BITS-1:0] data_flip_mask;

`ifndef PYL2_ASAP7_MACROS
  for (genvar s = 0; s < SB_COUNT; s++) begin : g_data_inject
    always @(posedge clk) begin
      if (data_flip && data_flip_sb == s) begin
        u_data.g_sb[s].u_ram.g_behavioral.mem[data_flip_addr] <=
            u_data.g_sb[s].u_ram.g_behavioral.mem[data_flip_addr] ^ data_flip_mask;
      end
    end
  end
`endif

  // Flips stored bits of one word: data bit positions, or check bit j at DATA_BITS + 8 w + j
  task automatic data_flip_bits(input int set, input int way, input int beat,
                                input logic [CODE_BITS-1:0] mask);
    data_drain();
    data_flip = 1'b1;
    data_flip_sb = set % SB_COUNT;
    data_flip_addr = ((set / SB_COUNT) * WAYS + way) * BEATS + beat;
    data_flip_mask = mask;
    data_step();
    data_flip = 1'b0;
  endtask

  function automatic int word_bit(input int word, input int position);  // position 0..71
    return (position < 64) ? word * 64 + position : DATA_BITS + word * 8 + position - 64;
  endfunction

  task automatic test_data_errors();
    start_test();
    for (int n = 0; n < 60; n++) begin
      int set = $urandom % SETS;
      int way = $urandom % WAYS;
      int beat = $urandom % BEATS;
      int key = word_key(set, way, beat);
      int word = $urandom % WORDS;
      int first = $urandom % 72;
      int second = (first + 1 + ($urandom % 71)) % 72;
      logic [CODE_BITS-1:0] mask = '0;
      beat_strb_t strobes = '0;
      beat_data_t wdata = random_beat();
      data_write(set, way, beat, random_beat(), '0);
      // one flipped bit: corrected and flagged until an RMW (scrub) rewrites it
      mask[word_bit(word, first)] = 1'b1;
      data_flip_bits(set, way, beat, mask);
      data_model[key].single[word] = 1'b1;
      data_read(set, way, beat);
      if (n % 2 == 0) data_rmw(set, way, beat, '0, '0);
      else data_amo(set, way, beat, AMO_ADD, 1'b1, word * 2, random_operand());
      data_read(set, way, beat);
      // two flipped bits: uncorrectable; a partial write keeps it so
      mask[word_bit(word, second)] = 1'b1;
      data_flip_bits(set, way, beat, mask);
      data_model[key].poison[word] = 1'b1;
      data_read(set, way, beat);
      strobes[word*8+($urandom%8)] = 1'b1;
      data_rmw(set, way, beat, wdata, strobes);
      data_amo(set, way, beat, AMO_SWAP, 1'b1, word * 2, random_operand());
      data_read(set, way, beat);
      // all eight bytes written: clean again
      strobes[word*8+:8] = '1;
      data_rmw(set, way, beat, wdata, strobes);
      data_read(set, way, beat);
      expect_true(!data_model[key].poison[word], "model kept poison after a full-word write");
    end
    data_drain();
    end_test("data_ecc_errors_and_poison_rules");
  endtask

  // Poison written with the data: reads as uncorrectable, partial RMW keeps it, full clears it
  task automatic test_data_poison_write();
    start_test();
    for (int n = 0; n < 100; n++) begin
      int set = $urandom % SETS;
      int way = $urandom % WAYS;
      int beat = $urandom % BEATS;
      word_mask_t poison = word_mask_t'($urandom) | word_mask_t'(1);
      beat_strb_t strobes = random_strobes();
      data_write(set, way, beat, random_beat(), poison);
      data_read(set, way, beat);
      data_rmw(set, way, beat, random_beat(), strobes);
      data_read(set, way, beat);
      data_amo(set, way, beat, amo_op_e'($urandom % 9), 1'b0, $urandom % (DATA_BITS / 32),
               random_operand());
      data_read(set, way, beat);
    end
    data_drain();
    end_test("data_poison_write_rmw_amo");
  endtask

  // Arms ERR_INJECT for the next macro write (the model places the flip)
  task automatic arm_injection(input bit is_double);
    data_drain();
    inject_arm = 1'b1;
    inject_double = is_double;
  endtask

  // A random word of the array
  typedef struct {
    int set;
    int way;
    int beat;
    int key;
  } word_pick_t;

  function automatic word_pick_t random_word();
    word_pick_t pick;
    pick.set  = $urandom % SETS;
    pick.way  = $urandom % WAYS;
    pick.beat = $urandom % BEATS;
    pick.key  = word_key(pick.set, pick.way, pick.beat);
    return pick;
  endfunction

  // Every kind of write takes an armed flip: WRITE, RMW, AMO, scrub rewrite; and of a
  // WRITE and an RMW write in one cycle only the RMW write
  task automatic test_inject_write_kinds();
    start_test();
    for (int n = 0; n < 80; n++) begin
      word_pick_t pick = random_word();
      int set = pick.set;
      int way = pick.way;
      int beat = pick.beat;
      int key = pick.key;
      bit is_double = (n / 5) % 2 == 1;
      int pulses_before = inject_due.size();
      data_write(set, way, beat, random_beat(), '0);
      case (n % 5)
        0: begin
          arm_injection(is_double);
          data_write(set, way, beat, random_beat(), '0);
        end
        1: begin
          arm_injection(is_double);
          data_rmw(set, way, beat, random_beat(), random_strobes());
        end
        2: begin
          arm_injection(is_double);
          data_amo(set, way, beat, amo_op_e'($urandom % 9), 1'b0, $urandom % (DATA_BITS / 32),
                   random_operand());
        end
        3: begin  // a correctable word; its scrub rewrite takes the next flip
          arm_injection(1'b0);
          data_write(set, way, beat, random_beat(), '0);
          data_read(set, way, beat);
          arm_injection(is_double);
          data_scrub(set, way, beat);
        end
        default: begin  // RMW at t and WRITE of another sub-bank at t + RMW_LAT write together
          int other_set = (set / SB_COUNT) * SB_COUNT + (set + 1) % SB_COUNT;
          arm_injection(is_double);
          data_issue(OP_RMW, set, way, beat, random_beat(), random_strobes(), '0, AMO_SWAP, 0, 0,
                     '0);
          repeat (RMW_LAT) data_step();
          if (SB_COUNT > 1) begin
            data_issue(OP_WRITE, other_set, way, beat, random_beat(), '0, '0, AMO_SWAP, 0, 0, '0);
          end
          data_step();
          if (SB_COUNT > 1) data_read(other_set, way, beat);
        end
      endcase
      data_drain();
      expect_true(!inject_arm, "ARM still set after an armed write");
      data_read(set, way, beat);
      expect_true(is_double ? data_model[key].poison[0] : data_model[key].single[0], $sformatf(
                  "case %0d: model did not place the flip on word %0d", n % 5, key));
    end
    data_drain();
    end_test("data_inject_every_write_kind");
  endtask

  // ARM with TAG: the tag array takes the flip, so no data write does, and ARM stays
  task automatic test_inject_tag_skips_data();
    start_test();
    for (int n = 0; n < 20; n++) begin
      word_pick_t pick = random_word();
      arm_injection(n % 2 == 1);
      inject_tag = 1'b1;
      case (n % 3)
        0: data_write(pick.set, pick.way, pick.beat, random_beat(), '0);
        1: data_rmw(pick.set, pick.way, pick.beat, random_beat(), random_strobes());
        default:
        data_amo(pick.set, pick.way, pick.beat, amo_op_e'($urandom % 9), 1'b0,
                 $urandom % (DATA_BITS / 32), random_operand());
      endcase
      data_drain();
      expect_true(inject_arm, "ARM cleared by a data write while TAG is set");
      data_read(pick.set, pick.way, pick.beat);  // checked against the model: no flip
      data_drain();
      expect_true(!data_model[pick.key].single[0] && !data_model[pick.key].poison[0],
                  "model placed a flip");
      inject_tag = 1'b0;
      inject_arm = 1'b0;
    end
    end_test("data_inject_tag_leaves_data");
  endtask

  // Scrub after an injected single-bit error: the read returns the corrected beat with
  // its flag, the word is rewritten once, and a reread is clean
  task automatic test_scrub_rewrite();
    start_test();
    for (int n = 0; n < 60; n++) begin
      word_pick_t pick = random_word();
      int set = pick.set;
      int way = pick.way;
      int beat = pick.beat;
      int key = pick.key;
      int unsigned writes_before;
      data_write(set, way, beat, random_beat(), '0);
      arm_injection(1'b0);
      data_write(set, way, beat, random_beat(), '0);
      data_read(set, way, beat);
      data_drain();
      writes_before = macro_writes;
      data_scrub(set, way, beat);
      data_drain();
      expect_true(macro_writes == writes_before + 1, $sformatf(
                  "scrub of a correctable word made %0d writes", macro_writes - writes_before));
      expect_true(data_model[key].single == '0, "model still has the error after the rewrite");
      data_read(set, way, beat);
    end
    data_drain();
    end_test("data_scrub_rewrites_single_bit_error");
  endtask

  // A WRITE or RMW of the same beat one to three requests after the scrub cancels its
  // rewrite (the newer data survives); a write of another beat in the sub-bank does not
  task automatic test_scrub_cancel();
    start_test();
    for (int n = 0; n < 120; n++) begin
      word_pick_t pick = random_word();
      int set = pick.set;
      int way = pick.way;
      int beat = pick.beat;
      int key = pick.key;
      int distance = 1 + n % (RMW_LAT - 1);
      int kind = (n / (RMW_LAT - 1)) % 3;  // 0 WRITE same beat, 1 RMW same beat, 2 other beat
      int other_way = (way + 1) % WAYS;
      beat_data_t newer = random_beat();
      int unsigned writes_before;
      data_write(set, way, beat, random_beat(), '0);
      data_write(set, other_way, beat, random_beat(), '0);
      arm_injection(1'b0);
      data_write(set, way, beat, random_beat(), '0);
      data_drain();
      writes_before = macro_writes;
      data_issue(OP_SCRUB, set, way, beat, '0, '0, '0, AMO_SWAP, 0, 0, '0);
      repeat (distance) data_step();
      case (kind)
        0: data_issue(OP_WRITE, set, way, beat, newer, '0, '0, AMO_SWAP, 0, 0, '0);
        1: data_issue(OP_RMW, set, way, beat, newer, random_strobes(), '0, AMO_SWAP, 0, 0, '0);
        default: data_issue(OP_WRITE, set, other_way, beat, newer, '0, '0, AMO_SWAP, 0, 0, '0);
      endcase
      data_step();
      data_drain();
      expect_true(
          macro_writes == writes_before + ((kind == 2) ? 2 : 1), $sformatf(
          "kind %0d at distance %0d: %0d writes", kind, distance, macro_writes - writes_before));
      if (kind == 0) expect_true(data_model[key].data == newer, "model lost the newer data");
      data_read(set, way, beat);
      data_read(set, other_way, beat);
    end
    data_drain();
    end_test("data_scrub_cancelled_by_newer_write");
  endtask

  // Scrub of a beat with an uncorrectable word changes nothing, also when another
  // word of it is correctable
  task automatic test_scrub_uncorrectable();
    start_test();
    for (int n = 0; n < 60; n++) begin
      word_pick_t pick = random_word();
      int set = pick.set;
      int way = pick.way;
      int beat = pick.beat;
      int key = pick.key;
      int unsigned writes_before;
      beat_data_t stored;
      data_write(set, way, beat, random_beat(), '0);
      if (INJECT && WORDS > 1 && n % 2 == 1) begin
        // word 0 correctable by injection, word 1 double-bit by stored flips
        logic [CODE_BITS-1:0] mask = '0;
        arm_injection(1'b0);
        data_write(set, way, beat, random_beat(), '0);
        data_drain();
        mask[word_bit(1, 3)]  = 1'b1;
        mask[word_bit(1, 70)] = 1'b1;
        data_flip_bits(set, way, beat, mask);
        data_model[key].poison[1] = 1'b1;
      end else begin
        arm_injection(1'b1);
        data_write(set, way, beat, random_beat(), '0);
      end
      data_drain();
      stored = data_model[key].data;
      writes_before = macro_writes;
      data_scrub(set, way, beat);
      data_drain();
      expect_true(macro_writes == writes_before, $sformatf(
                  "scrub of an uncorrectable beat made %0d writes", macro_writes - writes_before));
      data_read(set, way, beat);
      // the raw double-bit word reads back as stored, bits 0 and 1 flipped
      if (data_model[key].poison[0]) begin
        data_drain();
        data_issue(OP_READ, set, way, beat, '0, '0, '0, AMO_SWAP, 0, 0, '0);
        repeat (DATA_RD_LAT) begin
          data_step();
        end
        expect_true(data_bus.rd_data[63:0] == (stored[63:0] ^ 64'h3), $sformatf(
                    "raw word 0 %h, stored %h", data_bus.rd_data[63:0], stored[63:0]));
      end
    end
    data_drain();
    end_test("data_scrub_leaves_uncorrectable_beat");
  endtask

  // ===========================================================================
  // Register-file wrapper (the macro build tiles it two wide and two deep)
  // ===========================================================================
  localparam int unsigned RF_WIDTH = 100;
  localparam int unsigned RF_DEPTH = 256;

  logic rf_read;
  logic rf_write;
  logic [$clog2(RF_DEPTH)-1:0] rf_read_addr;
  logic [$clog2(RF_DEPTH)-1:0] rf_write_addr;
  logic [RF_WIDTH-1:0] rf_wdata;
  logic [RF_WIDTH-1:0] rf_rdata;
  logic [RF_WIDTH-1:0] rf_model[RF_DEPTH];

  pyl2_sram_1r1w #(
      .WIDTH(RF_WIDTH),
      .DEPTH(RF_DEPTH)
  ) u_regfile (
      .clk_i       (clk),
      .read_i      (rf_read),
      .read_addr_i (rf_read_addr),
      .rdata_o     (rf_rdata),
      .write_i     (rf_write),
      .write_addr_i(rf_write_addr),
      .wdata_i     (rf_wdata)
  );

  function automatic logic [RF_WIDTH-1:0] random_rf_word();
    logic [RF_WIDTH+31:0] bits;
    for (int i = 0; i < RF_WIDTH; i += 32) bits[i+:32] = $urandom;
    return bits[RF_WIDTH-1:0];
  endfunction

  // Random reads and writes; a read of the word written in the same cycle sees the old word
  task automatic test_regfile();
    start_test();
    for (int a = 0; a < RF_DEPTH; a++) begin
      rf_write = 1'b1;
      rf_write_addr = a[$clog2(RF_DEPTH)-1:0];
      rf_wdata = random_rf_word();
      rf_model[a] = rf_wdata;
      step();
    end
    for (int n = 0; n < 4000; n++) begin
      logic [RF_WIDTH-1:0] expected;
      bit do_read = ($urandom % 10) < 7;
      rf_read = do_read;
      rf_read_addr = $clog2(RF_DEPTH)'($urandom);
      rf_write = ($urandom % 2) == 1;
      rf_write_addr = (n % 8 == 0) ? rf_read_addr : $clog2(RF_DEPTH)'($urandom);
      rf_wdata = random_rf_word();
      expected = rf_model[rf_read_addr];
      if (rf_write) rf_model[rf_write_addr] = rf_wdata;
      step();
      if (do_read) begin
        expect_true(rf_rdata == expected, $sformatf("regfile read %h, model %h", rf_rdata, expected
                    ));
      end
    end
    rf_read  = 1'b0;
    rf_write = 1'b0;
    end_test("regfile_1r1w_read_write");
  endtask

  // Read data holds until the next read, whatever the read address and writes do meanwhile
  task automatic test_regfile_hold();
    start_test();
    for (int n = 0; n < 300; n++) begin
      logic [RF_WIDTH-1:0] expected;
      rf_read = 1'b1;
      rf_read_addr = $clog2(RF_DEPTH)'($urandom);
      rf_write = 1'b0;
      expected = rf_model[rf_read_addr];
      step();
      rf_read = 1'b0;
      repeat (1 + $urandom % 4) begin
        // idle read port: new addresses, often the word just read; writes anywhere
        if ($urandom % 2) rf_read_addr = $clog2(RF_DEPTH)'($urandom);
        rf_write = ($urandom % 2) == 1;
        rf_write_addr = ($urandom % 3 == 0) ? rf_read_addr : $clog2(RF_DEPTH)'($urandom);
        rf_wdata = random_rf_word();
        if (rf_write) rf_model[rf_write_addr] = rf_wdata;
        expect_true(rf_rdata == expected, $sformatf(
                    "regfile idle port %h, last read %h", rf_rdata, expected));
        step();
      end
      expect_true(rf_rdata == expected, $sformatf(
                  "regfile idle port %h, last read %h", rf_rdata, expected));
    end
    rf_write = 1'b0;
    end_test("regfile_1r1w_read_data_holds");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    build_code();
    tag_flip = 1'b0;
    data_flip = 1'b0;
    rf_read = 1'b0;
    rf_write = 1'b0;
    enc_data = '0;
    enc_poison = 1'b0;
    dec_data_in = '0;
    dec_check_in = '0;
    tag_idle();
    data_idle();
    inject_arm = 1'b0;
    inject_double = 1'b0;
    inject_tag = 1'b0;
    tag_inject_arm = 1'b0;
    tag_inject_way = '0;
    $display("arrays unit test: SETS=%0d WAYS=%0d DATA_BITS=%0d sub-banks=%0d, %s", SETS, WAYS,
             DATA_BITS, SB_COUNT, INJECT ? "behavioral RAMs" : "macro tiles, no bit-flip tests");

    test_secded_clean();
    test_secded_single();
    test_secded_double();
    test_secded_poison();
    test_plru();

    test_tagdir_init();
    test_tagdir_traffic();
    test_tagdir_reset_under_traffic();
    if (INJECT) test_tagdir_parity();
    if (INJECT) test_tagdir_no_flag_without_read();
    test_tagdir_inject();

    test_data_lines();
    test_data_random();
    test_data_poison_write();
    if (INJECT) test_data_errors();
    test_inject_write_kinds();
    test_inject_tag_skips_data();
    test_scrub_rewrite();
    test_scrub_cancel();
    test_scrub_uncorrectable();
    test_regfile();
    test_regfile_hold();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL watchdog: simulation did not finish");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
