interface msw_dma_job_if;
  import msw_pkg::*;

  // fetch of a dispatched job's sequences into its region
  logic              fetch_valid;
  logic              fetch_ready;
  slot_t             fetch_slot;
  epoch_t            fetch_epoch;
  logic       [ 2:0] fetch_group_log2;
  logic       [63:0] fetch_query_addr;
  qlen_t             fetch_query_len;
  logic       [63:0] fetch_target_addr;
  tlen_t             fetch_target_len;
  logic       [63:0] fetch_cigar_addr;
  logic       [15:0] fetch_cigar_cap;
  logic              fetch_score_only;
  logic              fetch_zdrop;  // Z above 0: passes from 2 on run only once known

  // passes of a job with Z above 0 known to run, every pass up to run_pass, and with run_last
  // the job's last pass
  logic              run_valid;
  slot_t             run_slot;
  epoch_t            run_epoch;
  pass_t             run_pass;
  logic              run_last;

  // fetch error of a running job
  logic              fail_valid;
  slot_t             fail_slot;
  epoch_t            fail_epoch;
  logic       [ 1:0] fail_resp;

  // CIGAR flush at the end of the walk
  logic              flush_valid;
  logic              flush_ready;
  slot_t             flush_slot;
  epoch_t            flush_epoch;
  logic       [15:0] flush_words;

  logic              flushed_valid;
  slot_t             flushed_slot;
  epoch_t            flushed_epoch;
  logic       [ 1:0] flushed_resp;
  logic       [63:0] flushed_first;

  // slots whose job has its result and waits to commit: the DMA requests none of their
  // sequence bursts and drops their late beats, and open_slots shows when their reads are in
  core_mask_t        settle_slots;

  // job stop after an abort: the DMA drops the slot's work and answers when its transfers are
  // in, or when they have been waited for long enough
  logic              stop_valid;
  slot_t             stop_slot;
  logic              stop_done;
  logic              stop_open;  // with stop_done: transfers of the slot are still open
  core_mask_t        open_slots;  // slots with transfers open
  logic              buffer_up;  // the shared buffer has finished its initialization after reset

  // completion entry, queued at commit
  logic              cpl_valid;
  logic              cpl_ready;
  cpl_t              cpl;

  modport sched(
      output fetch_valid,
      output fetch_slot,
      output fetch_epoch,
      output fetch_group_log2,
      output fetch_query_addr,
      output fetch_query_len,
      output fetch_target_addr,
      output fetch_target_len,
      output fetch_cigar_addr,
      output fetch_cigar_cap,
      output fetch_score_only,
      output fetch_zdrop,
      input fetch_ready,
      output run_valid,
      output run_slot,
      output run_epoch,
      output run_pass,
      output run_last,
      input fail_valid,
      input fail_slot,
      input fail_epoch,
      input fail_resp,
      output flush_valid,
      output flush_slot,
      output flush_epoch,
      output flush_words,
      input flush_ready,
      input flushed_valid,
      input flushed_slot,
      input flushed_epoch,
      input flushed_resp,
      input flushed_first,
      output stop_valid,
      output stop_slot,
      input stop_done,
      input stop_open,
      input open_slots,
      input buffer_up,
      output settle_slots,
      output cpl_valid,
      output cpl,
      input cpl_ready
  );

  modport dma(
      input fetch_valid,
      input fetch_slot,
      input fetch_epoch,
      input fetch_group_log2,
      input fetch_query_addr,
      input fetch_query_len,
      input fetch_target_addr,
      input fetch_target_len,
      input fetch_cigar_addr,
      input fetch_cigar_cap,
      input fetch_score_only,
      input fetch_zdrop,
      output fetch_ready,
      input run_valid,
      input run_slot,
      input run_epoch,
      input run_pass,
      input run_last,
      output fail_valid,
      output fail_slot,
      output fail_epoch,
      output fail_resp,
      input flush_valid,
      input flush_slot,
      input flush_epoch,
      input flush_words,
      output flush_ready,
      output flushed_valid,
      output flushed_slot,
      output flushed_epoch,
      output flushed_resp,
      output flushed_first,
      input stop_valid,
      input stop_slot,
      output stop_done,
      output stop_open,
      output open_slots,
      output buffer_up,
      input settle_slots,
      input cpl_valid,
      input cpl,
      output cpl_ready
  );
endinterface
