interface msw_job_if;
  import msw_pkg::*;

  logic      start;
  logic      abort;
  job_ctx_t  ctx;
  logic      isolated;

  logic      evt_valid;
  core_evt_t evt;
  logic      busy;

  modport sched(
      output start,
      output abort,
      output ctx,
      output isolated,
      input evt_valid,
      input evt,
      input busy
  );

  modport core(
      input start,
      input abort,
      input ctx,
      input isolated,
      output evt_valid,
      output evt,
      output busy
  );
endinterface
