module msw_tb_path
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter int PES = 64,
    localparam int PE_W = $clog2(PES),
    localparam int LOOKUPS = 6,
    localparam int WANTS = 5
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             clear,
    input  logic                                             single_core,
    input  logic signed [       STEP_W:0]                    jump,
    input  step_t                                            first_step,
    input  logic        [BLOCK_INDEX_W:0]                    blocks,
    input  logic                                             start,
    input  row_t                                             start_row,
    input  col_t                                             start_col,
    input  step_t                                            start_step,
    input  logic        [       PE_W-1:0]                    start_pe,
    input  walk_state_e                                      start_state,
    output logic        [      WANTS-1:0]                    want_valid,
    output logic        [      WANTS-1:0][BLOCK_INDEX_W-1:0] want_block,
    output logic        [    LOOKUPS-1:0]                    keep_valid,
    output logic        [    LOOKUPS-1:0]                    keep_required,
    output logic        [    LOOKUPS-1:0][BLOCK_INDEX_W-1:0] look_block,
    output logic        [    LOOKUPS-1:0][ BLOCK_STEP_W-1:0] look_row,
    output logic        [    LOOKUPS-1:0][         PE_W-1:0] look_pe,
    input  logic        [    LOOKUPS-1:0]                    look_hit,
    input  logic        [    LOOKUPS-1:0][        PTR_W-1:0] look_ptr,
    input  logic                                             ahead_ready,
    output logic                                             op_valid,
    output run_op_e                                          op,
    input  logic                                             op_ready,
    output logic                                             finish,
    output logic                                             finish_leave,
    output row_t                                             finish_row,
    output col_t                                             finish_col,
    output walk_state_e                                      finish_state
);

  localparam int REL_W = STEP_W + 2;

  typedef enum logic [1:0] {
    PATH_IDLE,
    PATH_PRIME,
    PATH_RUN
  } path_phase_e;

  typedef enum logic [1:0] {
    MOVE_LEFT,
    MOVE_UP,
    MOVE_DIAG,
    MOVE_STOP
  } move_e;

  path_phase_e                        phase;
  row_t                               row;
  col_t                               col;
  logic signed [ STEP_W:0]            step;
  logic        [ PE_W-1:0]            pe;
  walk_state_e                        state;
  logic        [PTR_W-1:0]            cur_ptr;
  logic        [      2:0][PTR_W-1:0] next_ptr;

  // lookup cells as rows up and columns left of the base cell
  localparam logic [LOOKUPS-1:0][1:0] UP_OF = {2'd2, 2'd2, 2'd2, 2'd1, 2'd1, 2'd0};
  localparam logic [LOOKUPS-1:0][1:0] LEFT_OF = {2'd2, 2'd1, 2'd0, 2'd2, 2'd1, 2'd2};

  row_t                      base_row;
  col_t                      base_col;
  logic signed [   STEP_W:0] base_step;
  logic signed [     PE_W:0] base_pe;
  logic        [LOOKUPS-1:0] needed;
  logic        [  REL_W-1:0] stored;

  assign stored = REL_W'(blocks) << BLOCK_STEP_W;

  always_comb begin
    if (phase == PATH_PRIME) begin
      base_row  = row + 1'b1;
      base_col  = col + 1'b1;
      base_step = step + 2;
      base_pe   = {1'b0, pe} + 1'b1;
    end else begin
      base_row  = row;
      base_col  = col;
      base_step = step;
      base_pe   = {1'b0, pe};
    end
  end

  for (genvar q = 0; q < LOOKUPS; q++) begin : gen_cell
    logic signed [STEP_W:0] cell_step;
    logic signed [PE_W:0] cell_pe;
    logic signed [REL_W-1:0] rel;
    logic in_core;

    always_comb begin
      cell_step = base_step - (STEP_W + 1)'(UP_OF[q]) - (STEP_W + 1)'(LEFT_OF[q]);
      cell_pe   = base_pe - (PE_W + 1)'(UP_OF[q]);
      in_core   = 1'b1;
      if (cell_pe < 0) begin
        in_core   = single_core;
        cell_pe   = cell_pe + (PE_W + 1)'(PES);
        cell_step = cell_step + jump;
      end
      rel = REL_W'(cell_step);
      needed[q] = in_core && (base_row - row_t'(UP_OF[q]) >= 0) && (base_col - col_t'(LEFT_OF[q]) >= 0) &&
          (rel >= 0) && (rel < $signed(stored));
      if (phase == PATH_PRIME && (q == 0 || q == 3)) needed[q] = 1'b0;
      look_block[q] = BLOCK_INDEX_W'(rel >>> BLOCK_STEP_W);
      look_row[q] = rel[BLOCK_STEP_W-1:0];
      look_pe[q] = cell_pe[PE_W-1:0];
    end
  end

  // next move
  move_e       move;
  walk_state_e move_state;
  logic        zero_stop;

  always_comb begin
    move = MOVE_STOP;
    move_state = WALK_H;
    op = RUN_NONE;
    zero_stop = 1'b0;
    case (state)
      WALK_E: begin
        move = MOVE_LEFT;
        move_state = cur_ptr[2] ? WALK_E : WALK_H;
      end
      WALK_F: begin
        move = MOVE_UP;
        move_state = cur_ptr[3] ? WALK_F : WALK_H;
      end
      default: begin
        case (hsrc_e'(cur_ptr[1:0]))
          SRC_DIAG: move = MOVE_DIAG;
          SRC_E: begin
            move = MOVE_LEFT;
            move_state = cur_ptr[2] ? WALK_E : WALK_H;
          end
          SRC_F: begin
            move = MOVE_UP;
            move_state = cur_ptr[3] ? WALK_F : WALK_H;
          end
          default:  zero_stop = 1'b1;
        endcase
      end
    endcase
    case (move)
      MOVE_LEFT: op = RUN_D;
      MOVE_UP:   op = RUN_I;
      MOVE_DIAG: op = RUN_M;
      default:   op = RUN_NONE;
    endcase
  end

  // position after the move
  row_t                      new_row;
  col_t                      new_col;
  logic signed [   STEP_W:0] new_step;
  logic        [   PE_W-1:0] new_pe;
  logic                      leaves_core;
  logic                      boundary;
  logic        [LOOKUPS-1:0] required;

  always_comb begin
    new_row = row;
    new_col = col;
    new_step = step - 1;
    new_pe = pe;
    leaves_core = 1'b0;
    required = '0;
    case (move)
      MOVE_LEFT: begin
        new_col  = col - 1'b1;
        required = 6'b000111;
      end
      MOVE_UP: begin
        new_row  = row - 1'b1;
        new_pe   = pe - 1'b1;
        required = 6'b011010;
      end
      MOVE_DIAG: begin
        new_row  = row - 1'b1;
        new_col  = col - 1'b1;
        new_step = step - 2;
        new_pe   = pe - 1'b1;
        required = 6'b110100;
      end
      default: ;
    endcase
    if ((move == MOVE_UP || move == MOVE_DIAG) && pe == '0) begin
      if (single_core) new_step = new_step + jump;
      else leaves_core = 1'b1;
    end
    boundary = (new_row < 0) || (new_col < 0);
  end

  // stall on a successor that is not decoded yet
  logic lookup_stall;
  logic prime_ready;
  logic advance;
  logic ending;

  always_comb begin
    lookup_stall = 1'b0;
    for (int q = 0; q < LOOKUPS; q++) begin
      if (required[q] && needed[q] && !look_hit[q]) lookup_stall = 1'b1;
    end
    // a walk starts with the next block decoded too, so the first block change does not stall
    prime_ready = !want_valid[2] || ahead_ready;
    for (int q = 0; q < LOOKUPS; q++) begin
      if (needed[q] && !look_hit[q]) prime_ready = 1'b0;
    end
  end

  assign ending   = zero_stop || boundary || leaves_core;
  assign advance  = (phase == PATH_RUN) && !zero_stop && op_ready && (ending || !lookup_stall);
  assign op_valid = advance;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase <= PATH_IDLE;
    end else begin
      case (phase)
        PATH_IDLE: if (start) phase <= PATH_PRIME;
        PATH_PRIME: if (prime_ready) phase <= PATH_RUN;
        PATH_RUN: if (zero_stop || (advance && ending)) phase <= PATH_IDLE;
        default: phase <= PATH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (phase == PATH_IDLE && start) begin
      row <= start_row;
      col <= start_col;
      step <= $signed({1'b0, start_step}) - $signed({1'b0, first_step});
      pe <= start_pe;
      state <= start_state;
    end
    if (phase == PATH_PRIME && prime_ready) begin
      cur_ptr  <= look_ptr[1];
      next_ptr <= {look_ptr[5], look_ptr[4], look_ptr[2]};
    end
    if (advance && !ending) begin
      row <= new_row;
      col <= new_col;
      step <= new_step;
      pe <= new_pe;
      state <= move_state;
      case (move)
        MOVE_LEFT: begin
          cur_ptr  <= next_ptr[0];
          next_ptr <= {look_ptr[2], look_ptr[1], look_ptr[0]};
        end
        MOVE_UP: begin
          cur_ptr  <= next_ptr[1];
          next_ptr <= {look_ptr[4], look_ptr[3], look_ptr[1]};
        end
        default: begin
          cur_ptr  <= next_ptr[2];
          next_ptr <= {look_ptr[5], look_ptr[4], look_ptr[2]};
        end
      endcase
    end
  end

  // end of the path or of this core's rows
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      finish <= 1'b0;
    end else begin
      finish <= (phase == PATH_RUN) && (zero_stop || (advance && ending));
    end
    finish_leave <= leaves_core && !zero_stop && !boundary;
    finish_row   <= zero_stop ? row : new_row;
    finish_col   <= zero_stop ? col : new_col;
    finish_state <= zero_stop ? state : move_state;
  end

  // fetch requests
  always_comb begin
    logic signed [REL_W-1:0] here;
    logic signed [REL_W-1:0] pass_start[3];
    logic signed [REL_W-1:0] pass_last[3];
    logic signed [REL_W-1:0] previous;
    int region;
    logic signed [REL_W-1:0] low;
    logic signed [REL_W-1:0] current;
    logic signed [REL_W-1:0] segment_end;
    logic signed [REL_W-1:0] jump_block;
    logic signed [REL_W-1:0] ahead[WANTS-2];
    logic found;
    want_valid = '0;
    want_block = '0;
    found = 1'b0;
    for (int q = 0; q < LOOKUPS; q++) begin
      keep_valid[q] = needed[q];
      keep_required[q] = needed[q] && (phase == PATH_PRIME || required[q]);
      if (!found && keep_required[q] && !look_hit[q]) begin
        found = 1'b1;
        want_valid[0] = phase != PATH_IDLE;
        want_block[0] = look_block[q];
      end
    end
    // blocks in the order a diagonal run needs them, through the jumps to earlier passes
    here = $signed(REL_W'(step));
    low = here - 4;
    current = low >>> BLOCK_STEP_W;
    segment_end = here - $signed(REL_W'({pe, 1'b0}));
    pass_start[0] = segment_end - 2 + $signed(REL_W'(jump));
    pass_start[1] = pass_start[0] - REL_W'(2 * PES) + $signed(REL_W'(jump));
    pass_start[2] = pass_start[1] - REL_W'(2 * PES) + $signed(REL_W'(jump));
    pass_last[0] = (segment_end - 1) >>> BLOCK_STEP_W;
    pass_last[1] = (pass_start[0] - REL_W'(2 * PES - 1)) >>> BLOCK_STEP_W;
    pass_last[2] = (pass_start[1] - REL_W'(2 * PES - 1)) >>> BLOCK_STEP_W;
    previous = current;
    region = 0;
    jump_block = '0;
    for (int n = 0; n < WANTS - 2; n++) begin
      if (!single_core || previous - 1 >= pass_last[region]) begin
        ahead[n] = previous - 1;
      end else begin
        jump_block = pass_start[region] >>> BLOCK_STEP_W;
        ahead[n]   = (jump_block < previous) ? jump_block : previous - 1;
        if (region < 2) region = region + 1;
      end
      previous = ahead[n];
    end
    if (phase != PATH_IDLE && current >= 0) begin
      want_valid[1] = 1'b1;
      want_block[1] = BLOCK_INDEX_W'(current);
    end
    for (int n = 0; n < WANTS - 2; n++) begin
      if (phase != PATH_IDLE && ahead[n] >= 0) begin
        want_valid[n+2] = 1'b1;
        want_block[n+2] = BLOCK_INDEX_W'(ahead[n]);
      end
    end
  end

endmodule
