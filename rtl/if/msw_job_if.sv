interface msw_job_if;
  import msw_pkg::*;

  logic      start;
  logic      abort;
  job_ctx_t  ctx;
  logic      isolated;
  logic      band_valid;
  band_off_t band_lo;
  zdrop_sum_t band_sum;

  logic      evt_valid;
  core_evt_t evt;
  logic      busy;

  modport sched(
      output start,
      output abort,
      output ctx,
      output isolated,
      output band_valid,
      output band_lo,
      output band_sum,
      input evt_valid,
      input evt,
      input busy
  );

  modport core(
      input start,
      input abort,
      input ctx,
      input isolated,
      input band_valid,
      input band_lo,
      input band_sum,
      output evt_valid,
      output evt,
      output busy
  );
endinterface
