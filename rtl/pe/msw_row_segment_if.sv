interface msw_row_segment_if;
  import msw_pkg::*;
  import msw_wave_pkg::*;

  // spill side of the row source
  logic               idle;
  logic               spilling;
  logic               request_fire;
  logic        [21:0] spill_request_high;
  logic        [21:0] spill_request_row_end;
  logic        [21:0] spill_consume;
  logic        [21:0] spill_consume_row_end;
  logic        [ 2:0] spill_lane;
  spill_cell_t        spill_cell;
  logic               spill_last_in_word;
  logic               response_valid;
  sbuf_data_t         response_data;
  logic               push_ready;

  // reads and elements of the segment plan
  logic               fetch_plan;
  logic               fetch_spill;
  logic               fetch_target;
  logic               fetch_landed;
  logic        [ 8:0] fetch_word;
  logic        [21:0] plan_length;
  logic               segment_plan;
  logic        [21:0] row_length;
  wave_cell_t         band_cell;
  logic               band_push;
  logic               band_response_pop;
  logic               cell_taken;
  logic               skip_fire;
  logic        [ 3:0] skip_take;
  logic               generating;
  logic               generate_needs_word;
  logic        [ 2:0] generate_lane;

  modport source(
      output idle,
      output spilling,
      output request_fire,
      output spill_request_high,
      output spill_request_row_end,
      output spill_consume,
      output spill_consume_row_end,
      output spill_lane,
      output spill_cell,
      output spill_last_in_word,
      output response_valid,
      output response_data,
      output push_ready,
      input fetch_plan,
      input fetch_spill,
      input fetch_target,
      input fetch_landed,
      input fetch_word,
      input plan_length,
      input segment_plan,
      input row_length,
      input band_cell,
      input band_push,
      input band_response_pop,
      input cell_taken,
      input skip_fire,
      input skip_take,
      input generating,
      input generate_needs_word,
      input generate_lane
  );

  modport planner(
      input idle,
      input spilling,
      input request_fire,
      input spill_request_high,
      input spill_request_row_end,
      input spill_consume,
      input spill_consume_row_end,
      input spill_lane,
      input spill_cell,
      input spill_last_in_word,
      input response_valid,
      input response_data,
      input push_ready,
      output fetch_plan,
      output fetch_spill,
      output fetch_target,
      output fetch_landed,
      output fetch_word,
      output plan_length,
      output segment_plan,
      output row_length,
      output band_cell,
      output band_push,
      output band_response_pop,
      output cell_taken,
      output skip_fire,
      output skip_take,
      output generating,
      output generate_needs_word,
      output generate_lane
  );
endinterface
