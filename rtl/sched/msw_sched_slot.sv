module msw_sched_slot
  import msw_pkg::*;
  import msw_sched_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               dispatch,
    input  logic               dispatch_retry,
    // the addresses of the sequences stay with the job records for a retry
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_info_t          dispatch_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mode_e              dispatch_mode,
    input  logic               dispatch_score_only,
    input  logic               dispatch_zdrop,
    input  logic               result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  core_evt_t          result_evt,
    input  logic               walk_valid,
    input  core_evt_t          walk_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               error_valid,
    input  logic               error_poisoned,
    input  logic               fail_valid,
    input  logic        [ 1:0] fail_resp,
    input  logic               flushed_valid,
    input  logic        [ 1:0] flushed_resp,
    input  logic        [63:0] flushed_first,
    input  logic               host_abort,
    input  logic               wdog_run,
    input  logic               flush_grant,
    input  logic               stop_grant,
    input  logic               stop_done,
    input  logic               cores_idle,
    input  logic               settled,
    input  logic               retry_taken,
    input  logic               retry_refused,
    input  logic               cpl_grant,
    output slot_state_e        state,
    output epoch_t             epoch,
    output slot_info_t         info,
    output logic               flush_request,
    output logic        [15:0] flush_words,
    output logic               stop_request,
    output logic               abort_cores,
    output logic               cpl_request,
    output cpl_t               cpl,
    output logic               wdog_expired
);

  logic           retried;
  logic           score_only;
  logic           zdrop;
  mode_e          mode;
  status_e        status;
  logic           retry_allowed;
  logic    [31:0] wdog_count;
  logic           walk_seen;
  score_t         score;
  qlen_t          query_start;
  qlen_t          query_end;
  tlen_t          target_start;
  tlen_t          target_end;
  logic    [27:0] cigar_words;
  logic    [63:0] cigar_first;
  logic           dropped;
  qlen_t          drop_row;

  function automatic status_e dma_status(input logic [1:0] resp);
    case (resp)
      AXI_RESP_DECERR: return STATUS_DMA_DECERR;
      FAIL_POISONED:   return STATUS_MEM_ERROR;
      default:         return STATUS_DMA_SLVERR;
    endcase
  endfunction

  // failure of an uncommitted job
  logic    watched;
  logic    expired;
  logic    failing;
  status_e failure;
  logic    failure_retryable;

  assign watched = (state == SLOT_RUN) || (state == SLOT_WALK) || (state == SLOT_FLUSH)
      || (state == SLOT_FLUSHED) || (state == SLOT_SETTLE);
  assign expired = watched && (wdog_count <= 32'd1);

  always_comb begin
    failing = 1'b1;
    failure = STATUS_ABORTED;
    failure_retryable = 1'b0;
    if (host_abort) begin
      failure = STATUS_ABORTED;
    end else if (expired) begin
      failure = STATUS_WATCHDOG;
      failure_retryable = 1'b1;
    end else if (error_valid) begin
      failure = error_poisoned ? STATUS_MEM_ERROR : STATUS_LINK_ERROR;
      failure_retryable = 1'b1;
    end else if (fail_valid) begin
      failure = dma_status(fail_resp);
      failure_retryable = (fail_resp != AXI_RESP_DECERR);
    end else if ((state == SLOT_FLUSHED) && flushed_valid && (flushed_resp != AXI_RESP_OKAY)) begin
      failure = dma_status(flushed_resp);
      failure_retryable = (flushed_resp != AXI_RESP_DECERR);
    end else begin
      failing = 1'b0;
    end
    failing = failing && watched;
  end

  // result shape
  logic result_final;
  logic result_empty;
  logic result_unreached;
  logic cigar_overflow;
  logic traceback_lost;

  assign result_empty = (mode == MODE_LOCAL) && (result_evt.score == '0);
  assign result_unreached = (mode != MODE_LOCAL) && (result_evt.score == SCORE_NEG_INF);
  assign result_final = score_only || result_evt.tb_overflow || result_empty || result_unreached;
  assign traceback_lost = result_evt.tb_overflow && !score_only && !result_empty;
  assign cigar_overflow = cigar_words > 28'(info.cigar_cap);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SLOT_FREE;
      epoch <= '0;
      retried <= 1'b0;
      retry_allowed <= 1'b0;
      status <= STATUS_OK;
      walk_seen <= 1'b0;
      wdog_count <= '0;
    end else begin
      // the shared buffer's initialization after reset does not count against a job
      if (watched && !expired && wdog_run) wdog_count <= wdog_count - 1'b1;

      case (state)
        SLOT_RUN, SLOT_WALK, SLOT_FLUSH, SLOT_FLUSHED, SLOT_SETTLE: begin
          if (failing) begin
            status <= failure;
            retry_allowed <= failure_retryable && !retried;
            epoch <= epoch + 1'b1;
            state <= SLOT_STOP;
          end else begin
            if (walk_valid) walk_seen <= 1'b1;
            case (state)
              SLOT_RUN: begin
                if (result_valid) begin
                  if (result_final) begin
                    if (result_unreached) status <= STATUS_UNREACHED;
                    else status <= traceback_lost ? STATUS_TB_OVERFLOW : STATUS_OK;
                    state <= SLOT_SETTLE;
                  end else if (walk_seen || walk_valid) begin
                    state <= SLOT_FLUSH;
                  end else begin
                    state <= SLOT_WALK;
                  end
                end
              end
              SLOT_WALK: if (walk_valid) state <= SLOT_FLUSH;
              SLOT_FLUSH: if (flush_grant) state <= SLOT_FLUSHED;
              SLOT_FLUSHED: begin
                if (flushed_valid) begin
                  status <= cigar_overflow ? STATUS_CIGAR_OVERFLOW : STATUS_OK;
                  state  <= SLOT_SETTLE;
                end
              end
              // The next job of the slot keeps the epoch, so a beat that lands after the commit
              // would be taken as its own. The job commits only once its slot's reads and its
              // cores' writes are in.
              default: if (settled) state <= SLOT_COMPLETE;
            endcase
          end
        end

        SLOT_STOP, SLOT_STOPPING, SLOT_QUIESCE: begin
          if (host_abort) begin
            status <= STATUS_ABORTED;
            retry_allowed <= 1'b0;
          end
          case (state)
            SLOT_STOP: if (stop_grant) state <= SLOT_STOPPING;
            SLOT_STOPPING: if (stop_done) state <= SLOT_QUIESCE;
            default:
            if (cores_idle) state <= (retry_allowed && !host_abort) ? SLOT_RETRY : SLOT_COMPLETE;
          endcase
        end

        SLOT_RETRY: begin
          if (host_abort) begin
            status <= STATUS_ABORTED;
            state  <= SLOT_COMPLETE;
          end else if (retry_refused) begin
            state <= SLOT_COMPLETE;
          end else if (retry_taken) begin
            state <= SLOT_FREE;
          end
        end

        SLOT_COMPLETE: if (cpl_grant) state <= SLOT_FREE;

        default: ;
      endcase

      // a retry can land on the slot it left in the same cycle
      if (dispatch) begin
        state <= SLOT_RUN;
        status <= STATUS_OK;
        retried <= dispatch_retry;
        retry_allowed <= 1'b0;
        walk_seen <= 1'b0;
        wdog_count <= dispatch_info.limit;
        if (dispatch_retry) epoch <= epoch + 1'b1;
      end
    end
  end

  // job and result fields
  always_ff @(posedge clk) begin
    if (dispatch) begin
      info.tag <= dispatch_info.tag;
      info.desc_index <= dispatch_info.desc_index;
      info.cigar_addr <= dispatch_info.cigar_addr;
      info.cigar_end <= dispatch_info.cigar_end;
      info.cigar_cap <= dispatch_info.cigar_cap;
      mode <= dispatch_mode;
      score_only <= dispatch_score_only;
      zdrop <= dispatch_zdrop;
      score <= '0;
      query_start <= '0;
      query_end <= '0;
      target_start <= '0;
      target_end <= '0;
      cigar_words <= '0;
      cigar_first <= '0;
      dropped <= 1'b0;
      drop_row <= '0;
    end else begin
      if ((state == SLOT_RUN) && result_valid && !failing) begin
        dropped <= zdrop && result_evt.dropped;
        drop_row <= (zdrop && result_evt.dropped) ? result_evt.drop_row : '0;
        score <= result_empty ? '0 : result_evt.score;
        query_end <= result_empty ? '0 : result_evt.query_end;
        target_end <= result_empty ? '0 : result_evt.target_end;
        if (result_empty) cigar_first <= info.cigar_end;
      end
      if (((state == SLOT_RUN) || (state == SLOT_WALK)) && walk_valid && !failing) begin
        query_start  <= walk_evt.query_start;
        target_start <= walk_evt.target_start;
        cigar_words  <= walk_evt.cigar_words;
      end
      if ((state == SLOT_FLUSHED) && flushed_valid && !failing) begin
        cigar_first <= cigar_overflow ? info.cigar_addr : flushed_first;
      end
    end
  end

  // requests
  logic result_kept;

  assign flush_request = (state == SLOT_FLUSH);
  assign flush_words = (cigar_words > 28'hFFFF) ? 16'hFFFF : 16'(cigar_words);
  assign stop_request = (state == SLOT_STOP);
  assign abort_cores = watched && failing;
  assign wdog_expired = expired && !host_abort;
  assign cpl_request = (state == SLOT_COMPLETE);
  assign result_kept = (status == STATUS_OK) || (status == STATUS_TB_OVERFLOW)
      || (status == STATUS_CIGAR_OVERFLOW);

  // completion entry, phase is set by the DMA
  always_comb begin
    cpl = '0;
    cpl.tag = info.tag;
    cpl.status = status;
    cpl.score_only = score_only;
    cpl.retried = retried;
    cpl.desc_index = info.desc_index;
    if (result_kept) begin
      cpl.cigar_words = flush_words;
      cpl.score = 32'(signed'(score));
      cpl.query_start = query_start;
      cpl.query_end = query_end;
      cpl.target_start = target_start;
      cpl.target_end = target_end;
      cpl.cigar_first = cigar_first;
      cpl.dropped = dropped;
      cpl.drop_row = drop_row;
    end
    if (status == STATUS_UNREACHED) cpl.score = 32'(signed'(score));
  end

endmodule
