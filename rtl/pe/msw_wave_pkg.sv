package msw_wave_pkg;
  import msw_pkg::*;

  // target column as it travels down the array with its base
  typedef struct packed {
    logic  valid;
    logic  zero;
    logic  minus1;
    logic  last;
    base_t base;
  } wave_col_t;

  // per-step schedule of one PE, shifted two steps per PE
  typedef struct packed {
    logic in_band;
    logic first;
    logic last;
    logic turn;
    logic job_end;
  } token_t;

  // values of one PE for one pass, loaded ahead into the shadow
  typedef struct packed {
    profile_t  profile;
    wave_col_t edge_col;
    score_t    column_h;
    logic      row_valid;
    logic      row_last;
    logic      row_final;
    logic      row_cells;
    logic      row_end;
  } row_load_t;

  typedef struct packed {
    logic        valid;
    score_t      score;
    pass_t       pass;
    band_width_t step;
  } pe_best_t;

  // one cell of a stream element or row flit
  typedef struct packed {
    base_t  base;
    score_t f;
    score_t h;
  } wave_cell_t;

  localparam int ROW_CELL_W = $bits(wave_cell_t);

  // row flit payload: two cells, the band step of the first and the pass
  typedef struct packed {
    logic [FLIT_PAYLOAD_W-2*ROW_CELL_W-1-PASS_W-BAND_W_W-1:0] reserved;
    pass_t                                                    pass;
    band_width_t                                              step;
    logic                                                     second_valid;
    wave_cell_t                                               second;
    wave_cell_t                                               first;
  } row_flit_t;

  // reduction flit payload
  typedef struct packed {
    logic [FLIT_PAYLOAD_W-SCORE_W-2*QLEN_W-TLEN_W-3-1:0] reserved;
    qlen_t lost_row;
    logic poisoned;
    logic tb_overflow;
    logic found;
    score_t score;
    qlen_t row;
    tlen_t col;
  } reduce_flit_t;

  function automatic score_t wave_sub(input score_t a, input logic [PENALTY_W:0] p);
    logic signed [SCORE_W:0] diff;
    diff = $signed({a[SCORE_W-1], a}) - $signed({1'b0, {(SCORE_W - PENALTY_W - 1) {1'b0}}, p});
    if (a == SCORE_NEG_INF) return SCORE_NEG_INF;
    if ((diff[SCORE_W] != diff[SCORE_W-1]) || (diff[SCORE_W-1:0] == SCORE_NEG_INF))
      return SCORE_FLOOR;
    return diff[SCORE_W-1:0];
  endfunction

  function automatic score_t wave_add(input score_t a, input subst_t s);
    logic signed [SCORE_W:0] sum;
    sum = $signed({a[SCORE_W-1], a}) + $signed({{(SCORE_W - SUBST_W + 1) {s[SUBST_W-1]}}, s});
    if (a == SCORE_NEG_INF) return SCORE_NEG_INF;
    if (sum[SCORE_W] != sum[SCORE_W-1]) return sum[SCORE_W] ? SCORE_FLOOR : SCORE_CEIL;
    if (sum[SCORE_W-1:0] == SCORE_NEG_INF) return SCORE_FLOOR;
    return sum[SCORE_W-1:0];
  endfunction

  function automatic wave_col_t wave_column(input col_t j, input tlen_t target_len,
                                            input base_t base);
    wave_col_t col;
    col.valid  = (j >= 0) && (j < $signed({1'b0, target_len}));
    col.zero   = (j == 0);
    col.minus1 = (j == -1);
    col.last   = (j == $signed({1'b0, target_len}) - 1);
    col.base   = col.valid ? base : BASE_N;
    return col;
  endfunction

  function automatic base_t wave_nibble(input sbuf_data_t word, input logic [5:0] index);
    return nibble_to_base(word[index*NIBBLE_W+:NIBBLE_W]);
  endfunction

endpackage
