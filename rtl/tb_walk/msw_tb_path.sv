module msw_tb_path
  import msw_pkg::*;
  import msw_trace_pkg::*;
#(
    parameter  int PES   = 64,
    localparam int PE_W  = $clog2(PES),
    localparam int ROW_W = PES * PTR_W,
    localparam int CELLS = 4
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          clear,
    input  logic                                          single_core,
    input  rel_step_t                                     jump,
    input  step_t                                         first_step,
    input  logic        [BLOCK_INDEX_W:0]                 blocks,
    input  logic                                          start,
    input  row_t                                          start_row,
    input  col_t                                          start_col,
    input  step_t                                         start_step,
    input  logic        [       PE_W-1:0]                 start_pe,
    input  walk_state_e                                   start_state,
    input  logic                                          start_diag,
    output logic                                          walking,
    output rel_step_t                                     here_step,
    output logic        [       PE_W-1:0]                 here_pe,
    output walk_state_e                                   here_state,
    output logic        [      CELLS-1:0]                 cell_valid,
    output seg_id_t     [      CELLS-1:0]                 cell_id,
    output logic        [      CELLS-1:0][ SEG_ROW_W-1:0] cell_row,
    input  logic        [      CELLS-1:0]                 cell_ready,
    input  logic        [      CELLS-1:0]                 cell_poisoned,
    input  logic        [      CELLS-1:0][ROW_SLOT_W-1:0] cell_slot,
    output logic                                          demand_valid,
    output seg_id_t                                       demand_id,
    output logic        [   DECODERS-1:0]                 read_enable,
    output logic        [ ROW_ADDR_W-1:0]                 read_addr,
    output logic        [ ROW_SLOT_W-1:0]                 read_slot,
    input  logic        [   DECODERS-1:0][     ROW_W-1:0] read_data,
    input  logic                                          primed,
    input  logic                                          used_busy,
    input  logic                                          used_poisoned,
    output logic                                          wrapped,
    output logic                                          op_valid,
    output run_op_e                                       op,
    input  logic                                          op_ready,
    input  logic                                          proceed,
    output logic                                          finish,
    output logic                                          finish_leave,
    output row_t                                          finish_row,
    output col_t                                          finish_col,
    output walk_state_e                                   finish_state,
    output logic                                          finish_poisoned
);

  // cells: the current one and the three a move can reach
  localparam int HERE = 0;
  localparam int LEFT = 1;
  localparam int UP = 2;
  localparam int DIAG = 3;

  typedef enum logic [2:0] {
    PATH_IDLE,
    PATH_LOAD,
    PATH_RUN,
    PATH_SETTLE
  } path_phase_e;

  typedef struct packed {
    logic                 valid;
    rel_step_t            step;
    logic [PE_W-1:0]      pe;
    seg_id_t              id;
    logic [SEG_ROW_W-1:0] row;
  } cell_t;

  path_phase_e             phase;
  row_t                    row;
  col_t                    col;
  row_t                    row_less;
  col_t                    col_less;
  walk_state_e             state;
  logic        [DEC_W-1:0] here_ram;
  cell_t       [CELLS-1:0] place;
  logic                    poisoned;

  function automatic void make_cell(input rel_step_t step, input logic [PE_W-1:0] pe,
                                    input logic [BLOCK_INDEX_W:0] stored, output cell_t made);
    made.step = step;
    made.pe   = pe;
    seg_of(step, made.id, made.row);
    made.valid = !step[REL_STEP_W-1] && (BLOCK_INDEX_W + 1)'(step >>> BLOCK_STEP_W) < stored;
  endfunction

  // a move's cell, with the jump to the previous pass from PE 0 of a one-core group
  function automatic void move_cell(input rel_step_t from_step, input logic [PE_W-1:0] from_pe,
                                    input int move, input rel_step_t pass_jump,
                                    input logic one_core, input logic [BLOCK_INDEX_W:0] stored,
                                    output cell_t made);
    rel_step_t step;
    logic [PE_W-1:0] pe;
    logic wraps;
    wraps = (move != LEFT) && (from_pe == '0);
    step  = from_step - rel_step_t'((move == DIAG) ? 2 : 1);
    if (wraps) step = step + pass_jump;
    pe = (move == LEFT) ? from_pe : from_pe - 1'b1;
    make_cell(step, pe, stored, made);
    if (wraps && !one_core) made.valid = 1'b0;
  endfunction

  cell_t start_cell;

  always_comb make_cell(rel_step_t'(start_step - first_step), start_pe, blocks, start_cell);

  // cells two moves ahead are formed before the move is known
  cell_t [CELLS-1:0][CELLS-1:0] ahead;

  always_comb begin
    for (int from = 0; from < CELLS; from ++) begin
      ahead[from][HERE] = place[from];
      for (int move = LEFT; move <= DIAG; move++) begin
        move_cell(place[from].step, place[from].pe, move, jump, single_core, blocks,
                  ahead[from][move]);
      end
    end
  end

  // pointer of the current cell
  logic [PTR_W-1:0] ptr;

  always_comb begin
    logic [ROW_W-1:0] data;
    data = read_data[0];
    for (int ram = 1; ram < DECODERS; ram++) begin
      if (here_ram == DEC_W'(ram)) data = read_data[ram];
    end
    ptr = data[place[HERE].pe*PTR_W+:PTR_W];
  end

  // A dropped walk's first cell is the running best B, whose source is diagonal away from row 0
  // and column 0 whatever the store holds for it.
  logic              first_diag;

  // next move
  logic        [1:0] move;
  walk_state_e       move_state;
  logic              zero_stop;
  hsrc_e             source;

  always_comb begin
    move = 2'(LEFT);
    move_state = WALK_H;
    zero_stop = 1'b0;
    source = SRC_ZERO;
    case (state)
      WALK_E: begin
        move = 2'(LEFT);
        move_state = ptr[2] ? WALK_E : WALK_H;
      end
      WALK_F: begin
        move = 2'(UP);
        move_state = ptr[3] ? WALK_F : WALK_H;
      end
      default: begin
        source = first_diag ? SRC_DIAG : hsrc_e'(ptr[1:0]);
        case (source)
          SRC_DIAG: move = 2'(DIAG);
          SRC_E: begin
            move = 2'(LEFT);
            move_state = ptr[2] ? WALK_E : WALK_H;
          end
          SRC_F: begin
            move = 2'(UP);
            move_state = ptr[3] ? WALK_F : WALK_H;
          end
          default:  zero_stop = 1'b1;
        endcase
      end
    endcase
    case (move)
      2'(LEFT): op = RUN_D;
      2'(UP):   op = RUN_I;
      default:  op = RUN_M;
    endcase
  end

  // ends of the walk in this core
  logic [CELLS-1:0] boundary;
  logic [CELLS-1:0] leaves;
  logic             ending;
  logic             blocked;
  logic             stop_poisoned;
  logic             advance;
  logic             load_read;

  assign row_less = row - 1'b1;
  assign col_less = col - 1'b1;

  always_comb begin
    boundary = '0;
    leaves = '0;
    boundary[LEFT] = col_less < 0;
    boundary[UP] = row_less < 0;
    boundary[DIAG] = row_less < 0 || col_less < 0;
    leaves[UP] = place[HERE].pe == '0 && !single_core;
    leaves[DIAG] = leaves[UP];
  end

  assign ending = boundary[move] || leaves[move];
  assign blocked = !ending && !cell_ready[move];
  assign stop_poisoned = (phase == PATH_RUN) && !zero_stop && !ending &&
      (cell_poisoned[move] || !place[move].valid);
  assign advance = (phase == PATH_RUN) && !zero_stop && op_ready && !stop_poisoned && !blocked;
  assign op_valid = advance;
  assign wrapped = advance && !ending && single_core && move != 2'(LEFT) && place[HERE].pe == '0;
  assign load_read = (phase == PATH_LOAD) && place[HERE].valid && cell_ready[HERE] &&
      !cell_poisoned[HERE] && primed;

  // one row read a cycle, from the RAM that holds the next cell
  logic [ROW_SLOT_W-1:0] next_slot;

  assign next_slot = (phase == PATH_LOAD) ? cell_slot[HERE] : cell_slot[move];
  assign read_slot = next_slot;
  assign read_addr = {
    next_slot[RAM_SLOT_W-1:0], ((phase == PATH_LOAD) ? place[HERE].row : place[move].row)
  };

  always_comb begin
    read_enable = '0;
    for (int ram = 0; ram < DECODERS; ram++) begin
      if (next_slot[ROW_SLOT_W-1:RAM_SLOT_W] == (ROW_SLOT_W - RAM_SLOT_W)'(ram)) begin
        read_enable[ram] = load_read || (advance && !ending);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase  <= PATH_IDLE;
      finish <= 1'b0;
    end else begin
      finish <= 1'b0;
      case (phase)
        PATH_IDLE: if (start) phase <= PATH_LOAD;
        PATH_LOAD: begin
          if (load_read) phase <= PATH_RUN;
          else if (!place[HERE].valid || cell_poisoned[HERE]) phase <= PATH_SETTLE;
        end
        PATH_RUN: begin
          if (zero_stop || stop_poisoned || (advance && ending)) phase <= PATH_SETTLE;
        end
        PATH_SETTLE: begin
          if (!used_busy && proceed) begin
            finish <= 1'b1;
            phase  <= PATH_IDLE;
          end
        end
        default:   phase <= PATH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) first_diag <= 1'b0;
    else if (phase == PATH_IDLE && start) first_diag <= start_diag;
    else if (advance) first_diag <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (phase == PATH_IDLE && start) begin
      row <= start_row;
      col <= start_col;
      state <= start_state;
      poisoned <= 1'b0;
      place[HERE] <= start_cell;
    end
    if (phase == PATH_LOAD) begin
      for (int move_to = LEFT; move_to <= DIAG; move_to++) place[move_to] <= ahead[HERE][move_to];
      here_ram <= cell_slot[HERE][ROW_SLOT_W-1:RAM_SLOT_W];
      if (!place[HERE].valid || cell_poisoned[HERE]) poisoned <= 1'b1;
    end
    if (stop_poisoned) poisoned <= 1'b1;
    if (advance && !ending) begin
      row <= (move == 2'(LEFT)) ? row : row_less;
      col <= (move == 2'(UP)) ? col : col_less;
      state <= move_state;
      here_ram <= cell_slot[move][ROW_SLOT_W-1:RAM_SLOT_W];
      for (int move_to = 0; move_to < CELLS; move_to++) place[move_to] <= ahead[move][move_to];
    end
  end

  // end of the path or of this core's rows
  always_ff @(posedge clk) begin
    if (phase == PATH_RUN) begin
      finish_leave <= leaves[move] && !zero_stop && !boundary[move];
      finish_row   <= (zero_stop || move == 2'(LEFT)) ? row : row_less;
      finish_col   <= (zero_stop || move == 2'(UP)) ? col : col_less;
      finish_state <= zero_stop ? state : move_state;
    end
  end

  assign finish_poisoned = poisoned || used_poisoned;

  // position and wanted cells for the fetcher
  assign walking = (phase == PATH_LOAD) || (phase == PATH_RUN);
  assign here_step = place[HERE].step;
  assign here_pe = place[HERE].pe;
  assign here_state = state;

  always_comb begin
    for (int c = 0; c < CELLS; c++) begin
      cell_id[c]  = place[c].id;
      cell_row[c] = place[c].row;
    end
    cell_valid = '0;
    cell_valid[HERE] = walking && place[HERE].valid;
    for (int c = LEFT; c < CELLS; c++) cell_valid[c] = (phase == PATH_RUN) && place[c].valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      demand_valid <= 1'b0;
    end else begin
      demand_valid <= ((phase == PATH_LOAD) && place[HERE].valid && !cell_ready[HERE]) ||
          ((phase == PATH_RUN) && !zero_stop && blocked && place[move].valid);
    end
    demand_id <= (phase == PATH_LOAD) ? place[HERE].id : place[move].id;
  end

endmodule
