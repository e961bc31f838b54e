package msw_sched_pkg;
  import msw_pkg::*;

  // job fields beside the context
  typedef struct packed {
    logic [31:0] tag;
    logic [15:0] desc_index;
    logic [63:0] query_addr;
    logic [63:0] target_addr;
    logic [63:0] cigar_addr;
    logic [63:0] cigar_end;
    logic [15:0] cigar_cap;
    logic [31:0] limit;
  } job_info_t;

  // what a slot keeps in registers for its completion and for abort by tag
  typedef struct packed {
    logic [31:0] tag;
    logic [15:0] desc_index;
    logic [63:0] cigar_addr;
    logic [63:0] cigar_end;
    logic [15:0] cigar_cap;
  } slot_info_t;

  // the rest of a job, read back only when the job is retried
  typedef struct packed {
    logic [63:0] query_addr;
    logic [63:0] target_addr;
    logic [31:0] limit;
    job_ctx_t    ctx;
  } retry_rec_t;

  // a checked descriptor waiting at the head of dispatch
  typedef struct packed {
    logic      invalid;
    job_info_t info;
    job_ctx_t  ctx;
  } job_rec_t;

  // a dispatch as the slots, the sequence fetch and the spill counts take it
  typedef struct packed {
    logic       retry;
    core_id_t   first_core;
    epoch_t     epoch;
    job_info_t  info;
    mode_e      mode;
    logic       score_only;
    logic [2:0] group_log2;
    qlen_t      query_len;
    tlen_t      target_len;
    pass_t      passes;
    logic       zdrop;
  } dispatch_t;

  typedef enum logic [3:0] {
    SLOT_FREE     = 4'd0,
    SLOT_RUN      = 4'd1,
    SLOT_WALK     = 4'd2,
    SLOT_FLUSH    = 4'd3,
    SLOT_FLUSHED  = 4'd4,
    SLOT_COMPLETE = 4'd5,
    SLOT_STOP     = 4'd6,
    SLOT_STOPPING = 4'd7,
    SLOT_QUIESCE  = 4'd8,
    SLOT_RETRY    = 4'd9,
    SLOT_SETTLE   = 4'd10
  } slot_state_e;

endpackage
