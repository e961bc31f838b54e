// active set of a core step, by the rule of the specification's active cells
typedef struct {
  logic [PES-1:0] mask;
  int count;
  int first_pe;
  int first_row;
} active_set_t;

function automatic active_set_t active_of(input job_ctx_t job, input longint step);
  active_set_t set;
  longint lowest;
  int group_rows;
  set.mask = '0;
  set.count = 0;
  set.first_pe = 0;
  set.first_row = 0;
  lowest = -1;
  group_rows = PES << job.group_log2;
  for (int pe = 0; pe < PES; pe++) begin
    longint x, pass, band_step, row, column;
    x = step - 2 * pe;
    if (x < 0) continue;
    pass = x / job.period;
    band_step = x - pass * job.period;
    row = pass * group_rows + job.group_pos * PES + pe;
    column = row + job.band_lo + band_step;
    if (band_step < job.band_width && pass < job.passes && row < job.query_len && column >= 0 &&
        column < job.target_len) begin
      longint core_row;
      set.mask[pe] = 1'b1;
      set.count++;
      core_row = pass * PES + pe;
      if (lowest < 0 || core_row < lowest) begin
        lowest = core_row;
        set.first_pe = pe;
      end
    end
  end
  set.first_row = int'(lowest);
  return set;
endfunction
