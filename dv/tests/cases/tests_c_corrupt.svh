// C data beats marked corrupt by an L1 (interface specification, client rules C7, and errors:
// poison in): ProbeAckData and ReleaseData with one corrupt beat, their UE logs, and the line
// read back poisoned in that beat only.

static logic [7:0] c_corrupt_next[NCL];  // beats the client's next C data message marks corrupt

// A DATA_UE that may be logged: a line operation that reads a poisoned beat it does not
// return (a DMA write's merge, a narrow DMA read), which the specification leaves open
function void cc_maybe_data_ue(input u64 line);
  elog_add_maybe_more(ERRK_DATA_UE);
  elog_cands[ELOG_UE].push_back(err_rec(ERRK_DATA_UE, -1, bank_of(line), set_of(line), 1'b1, line));
endfunction

// Logs and IRQ_STATUS against the model, irq_o as IRQ_STATUS and IRQ_ENABLE (UE, PROTOCOL)
// give it; then everything cleared and irq_o low
task cc_check_and_clear(input string what);
  logic [31:0] status;
  elog_wait();
  elog_check(what);
  apb_read_ok(OFF_IRQ_STATUS, status, "IRQ_STATUS");
  tick(2);
  if (irq_level != (|(status[4:0] & 5'b00110)))
    tb_error($sformatf("%s: irq_o %0d with IRQ_STATUS %h", what, irq_level, status));
  elog_clear_all();
  tick(2);
  if (irq_level) tb_error($sformatf("%s: irq_o high after IRQ_STATUS was cleared", what));
endtask

// UE log after a ProbeAckData that answers another client's AcquireS: POISON_IN must be logged
// (COUNT 1 is POISON_IN alone); the grant that follows may add DATA_UE by reading the poisoned
// beat from the array, which the ports do not fix. CLIENT of POISON_IN: sender or requester.
task cc_expect_probe_read_logs(input u64 line, input int sender, input int reader, input string what);
  logic [31:0] info, set_v, lo, hi, count;
  int kind, client;
  elog_wait();
  apb_read_ok(elog_base(ELOG_UE) + 12'h00, info, "ERR_UE_INFO");
  apb_read_ok(elog_base(ELOG_UE) + 12'h04, set_v, "ERR_UE_SET");
  apb_read_ok(elog_base(ELOG_UE) + 12'h08, lo, "ERR_UE_ADDR_LO");
  apb_read_ok(elog_base(ELOG_UE) + 12'h0C, hi, "ERR_UE_ADDR_HI");
  apb_read_ok(elog_base(ELOG_UE) + 12'h10, count, "ERR_UE_COUNT");
  kind = int'(info[3:0]);
  client = int'(info[7:4]);
  if (!info[31] || count < 1 || count > 2)
    tb_error($sformatf("%s: UE INFO %h COUNT %0d, expected VALID and POISON_IN, with at most one DATA_UE", what,
                       info, count));
  else if (count == 1 && kind != ERRK_POISON_IN)
    tb_error($sformatf("%s: UE COUNT 1 with INFO %h, expected POISON_IN", what, info));
  else if (kind != ERRK_POISON_IN && kind != ERRK_DATA_UE)
    tb_error($sformatf("%s: UE INFO %h, expected POISON_IN or DATA_UE", what, info));
  else if ((kind == ERRK_POISON_IN && client != sender && client != reader) || (kind == ERRK_DATA_UE && client != reader))
    tb_error($sformatf("%s: UE INFO %h CLIENT %0d (sender %0d, reader %0d)", what, info, client, sender, reader));
  else if (int'(info[10:8]) != bank_of(line) || int'(set_v) != set_of(line) || {u64'(hi), lo} != (line << 6))
    tb_error($sformatf("%s: UE INFO %h SET %h ADDR %h_%h, expected bank %0d set %h line %h", what, info, set_v, hi,
                       lo, bank_of(line), set_of(line), line << 6));
  if (count == 2 && !info[30]) tb_error($sformatf("%s: UE COUNT 2 without MORE (INFO %h)", what, info));
  if (count == 1 && info[30]) tb_error($sformatf("%s: UE COUNT 1 with MORE (INFO %h)", what, info));
  apb_read_ok(OFF_IRQ_STATUS, info, "IRQ_STATUS");
  if (info[4:0] != 5'b00010) tb_error($sformatf("%s: IRQ_STATUS %h, expected UE only", what, info));
  details = {details, $sformatf("probe_read_ue_count=%0d first_kind=%0d first_client=%0d ", count, kind, client)};
  elog_clear_all();
endtask

// ---------------------------------------------------------------------------------------
// c_corrupt_beat_logs: (1) ProbeAckData for a DMA write: client 0 holds the line M, a DMA write
// of its first 16 bytes makes ProbeI, the answer marks the last beat corrupt: POISON_IN first,
// with the line (CLIENT 0: the sender, and 0 as no client request applies), then at most a
// DATA_UE of the merge; B OKAY; a client 1 load gets the DMA bytes and the last beat corrupt,
// one DATA_UE. (2) ReleaseData: client 1 releases a Modified line with beat 0 corrupt: one
// POISON_IN of client 1; a client 0 load gets beat 0 corrupt (one DATA_UE); DMA reads: beat
// 0's bytes SLVERR (one DATA_UE), the last 16 bytes OKAY (at most one DATA_UE). (3) ProbeAckData
// for an AcquireS, as in fill_rresp_error, with beat 0 corrupt.
// ---------------------------------------------------------------------------------------
task t_c_corrupt_beat_logs();
  logic ok;
  logic [63:0] v;
  op_result_t r;
  u64 la = any_line(2101), lb = any_line(2103), lc = any_line(2105);
  int last = NBEATS - 1;
  int id, id2;
  int second = 1;  // client 1, as a variable: one-client builds compile this test too
  need_clients(2, ok);
  if (!ok) return;
  elog_clear_all();
  apb_write_ok(OFF_IRQ_ENABLE, 32'h06, "IRQ_ENABLE UE and PROTOCOL");

  // (1) ProbeAckData answering the probe of a DMA write
  store(0, la, 8 * (last * WORDS_PER_BEAT), 64'hC0C0_0000_0000_0001);
  wait_all_idle();
  mf_check_and_clear("store miss of line 1, no error yet");
  c_corrupt_next[0] = 8'(1 << last);
  id = dma_push(1'b1, 1, la << 6, 1, 4, DMA_INCR, 32'h2101);
  dma_wait(id, "DMA write over client 0's Modified line");
  dma_expect_resp(id, RESP_OKAY, "DMA write over client 0's Modified line");
  if (c_corrupt_next[0] != 0) tb_error("case not formed: client 0 sent no C data for the DMA write's probe");
  expect_state(la, 0, ST_I, "after the DMA write");
  elog_add(err_at_line(ERRK_POISON_IN, 0, la));
  cc_maybe_data_ue(la);  // the merge may read the poisoned beat
  cc_check_and_clear("ProbeAckData with the last beat corrupt (DMA write's probe)");
  load(1, la, 0, v, r);
  if (!r.corrupt) tb_error("line 1 read back after the ProbeAckData: GrantData has no corrupt beat");
  elog_add(err_at_line(ERRK_DATA_UE, 1, la));
  mf_check_and_clear("line 1 read back by client 1");

  // (2) ReleaseData
  store(1, lb, 8 * (last * WORDS_PER_BEAT), 64'hC0C0_0000_0000_0002);
  wait_all_idle();
  mf_check_and_clear("store miss of line 2, no error yet");
  c_corrupt_next[second] = 8'h01;
  do_op(1, OP_RELEASE, lb, r);
  if (c_corrupt_next[second] != 0) tb_error("case not formed: client 1 sent no ReleaseData");
  elog_add(err_at_line(ERRK_POISON_IN, 1, lb));
  mf_check_and_clear("ReleaseData with beat 0 corrupt");
  load(0, lb, 8 * (last * WORDS_PER_BEAT), v, r);
  if (!r.corrupt) tb_error("line 2 read back after the ReleaseData: GrantData has no corrupt beat");
  if (v != 64'hC0C0_0000_0000_0002) tb_error($sformatf("line 2 good word read back as %h", v));
  elog_add(err_at_line(ERRK_DATA_UE, 0, lb));
  mf_check_and_clear("line 2 read back by client 0");
  do_op(0, OP_DROP, lb, r);  // clean E copy: the DMA reads below are served from L2
  wait_all_idle();
  id = dma_read_cmd(2, lb << 6, 1, 4, DMA_INCR);
  dma_wait(id, "DMA read of line 2's first 16 bytes");
  dma_expect_rresps(id, lb, words_of_mem_beats(8'h01), "DMA read of line 2's first 16 bytes");
  elog_add(dma_err_rec(ERRK_DATA_UE, lb));
  mf_check_and_clear("DMA read of line 2's poisoned beat");
  id2 = dma_read_cmd(3, (lb << 6) + 48, 1, 4, DMA_INCR);
  dma_wait(id2, "DMA read of line 2's last 16 bytes");
  dma_expect_rresps(id2, lb, words_of_mem_beats(8'h01), "DMA read of line 2's last 16 bytes");
  cc_maybe_data_ue(lb);  // the line operation may read the poisoned beat
  cc_check_and_clear("DMA read of line 2's good beat");

  // (3) ProbeAckData answering the ProbeS of another client's AcquireS
  store(0, lc, 8 * (last * WORDS_PER_BEAT), 64'hC0C0_0000_0000_0003);
  wait_all_idle();
  mf_check_and_clear("store miss of line 3, no error yet");
  c_corrupt_next[0] = 8'h01;
  load(1, lc, 8 * (last * WORDS_PER_BEAT), v, r);
  if (c_corrupt_next[0] != 0) tb_error("case not formed: client 0 sent no ProbeAckData for client 1's AcquireS");
  if (!r.corrupt) tb_error("line 3: GrantData after the ProbeAckData has no corrupt beat");
  if (v != 64'hC0C0_0000_0000_0003) tb_error($sformatf("line 3 good word read as %h", v));
  cc_expect_probe_read_logs(lc, 0, 1, "ProbeAckData with beat 0 corrupt (ProbeS of an AcquireS)");
  end_check();
endtask

task run_c_corrupt_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "c_corrupt_beat_logs": t_c_corrupt_beat_logs();
    default: found = 1'b0;
  endcase
endtask
