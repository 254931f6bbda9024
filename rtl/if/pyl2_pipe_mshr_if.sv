// One bank's pipe <-> MSHR unit (MSHRs, line lock, fill queue, grant-ack table,
// probe engine, writeback buffer). The pipe makes every directory decision at
// S2; the MSHR unit sequences what follows and re-enters the pipe through work.
//
// cycle   group       direction    meaning
// S0      alloc       pipe->mshr   S0 took an A-side request; it owns MSHR alloc_id from now
// S1      alloc req   pipe->mshr   that request, from the S1 register
// S0      work        mshr->pipe   replay / victim / fill pass; taken when work_ready
// S1      cam         pipe->mshr   line of the op in S1 (and its own MSHR if a replay)
// S2      cam result  mshr->pipe   registered answer to the S1 cam
// S2      outcome     pipe->mshr   what an A-side op or replay did (outcome_e)
// S2      gack        both         a clean hit takes a grant-ack entry
// S2      merge       mshr->pipe   the cam's lead miss can still take a join / an adopt
// S3+     ack         pipe->mshr   a C message's row and data writes are issued
// S2..    fill read   pipe->mshr   fill-queue beat for a FILL pass (combinational)
// S3+     fill merge  pipe->mshr   ReleaseData beat merged into a live fill entry
// end     work done   pipe->mshr   a VICTIM or FILL pass issued its last array write
// S5      wb write    pipe->mshr   victim beat into its writeback entry
//
// The cam reflects holders as of the end of the previous cycle; the pipe itself
// covers the ops one and two stages ahead of S2 (same line, same set).

interface pyl2_pipe_mshr_if;
  import pyl2_pkg::*;

  // S0 reservation
  logic can_alloc;  // an MSHR is free
  logic can_alloc_pf;  // free MSHRs exceed the prefetch threshold
  mshr_id_t alloc_id;  // the MSHR an allocation in this cycle takes
  logic alloc_valid;
  req_t alloc_req;  // S1: the request allocated in the previous cycle

  // S0 work from MSHRs, fill entries and the writeback buffer
  logic work_valid;
  work_t work;
  logic work_ready;

  // S1 lock cam, result in S2
  logic cam_valid;
  line_t cam_line;
  logic cam_is_replay;  // the op is a replay of cam_mshr: it does not wait on itself
  mshr_id_t cam_mshr;
  cam_result_t cam_result;
  logic merge_join_ok;  // S2: cam_result's lead is an AcquireS miss with no R beat yet
  logic merge_adopt_ok;  // S2: cam_result's lead is a prefetch miss with no R beat yet

  // S2 outcome of an A-side op or replay (one per op that holds an MSHR)
  logic out_valid;
  outcome_t outcome;

  // S2 grant-ack entry for a clean hit (the entry index is the sink)
  logic gack_avail;
  gack_id_t gack_id;
  logic gack_take;
  gack_entry_t gack_entry;

  // C message handled (row and data writes issued)
  logic ack_valid;
  ack_t ack;

  // Fill-queue access by a FILL pass, and ReleaseData merged into a live fill entry
  fill_id_t fill_rd_id;
  beat_t fill_rd_beat;
  beat_data_t fill_rd_data;
  word_mask_t fill_rd_poison;
  logic fill_wr_valid;
  fill_id_t fill_wr_id;
  beat_t fill_wr_beat;
  beat_data_t fill_wr_data;
  logic fill_wr_corrupt;

  // Completion of VICTIM and FILL passes
  logic done_valid;
  work_done_t done;

  // S5 victim beats into the writeback buffer
  logic wb_wr_valid;
  wb_id_t wb_wr_id;
  beat_t wb_wr_beat;
  beat_data_t wb_wr_data;
  word_mask_t wb_wr_poison;

  modport pipe(
      input can_alloc, input can_alloc_pf, input alloc_id, output alloc_valid, output alloc_req,
      input work_valid, input work, output work_ready,
      output cam_valid, output cam_line, output cam_is_replay, output cam_mshr, input cam_result,
      input merge_join_ok, input merge_adopt_ok,
      output out_valid, output outcome,
      input gack_avail, input gack_id, output gack_take, output gack_entry,
      output ack_valid, output ack,
      output fill_rd_id, output fill_rd_beat, input fill_rd_data, input fill_rd_poison,
      output fill_wr_valid, output fill_wr_id, output fill_wr_beat, output fill_wr_data,
      output fill_wr_corrupt,
      output done_valid, output done,
      output wb_wr_valid, output wb_wr_id, output wb_wr_beat, output wb_wr_data,
      output wb_wr_poison);
  modport mshr(
      output can_alloc, output can_alloc_pf, output alloc_id, input alloc_valid, input alloc_req,
      output work_valid, output work, input work_ready,
      input cam_valid, input cam_line, input cam_is_replay, input cam_mshr, output cam_result,
      output merge_join_ok, output merge_adopt_ok,
      input out_valid, input outcome,
      output gack_avail, output gack_id, input gack_take, input gack_entry,
      input ack_valid, input ack,
      input fill_rd_id, input fill_rd_beat, output fill_rd_data, output fill_rd_poison,
      input fill_wr_valid, input fill_wr_id, input fill_wr_beat, input fill_wr_data,
      input fill_wr_corrupt,
      input done_valid, input done,
      input wb_wr_valid, input wb_wr_id, input wb_wr_beat, input wb_wr_data,
      input wb_wr_poison);
endinterface
