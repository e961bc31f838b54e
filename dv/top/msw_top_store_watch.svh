int watch_core = -1;
int watch_last_row;
int watch_index[int];
longint watch_origin;

longint space_low_cycles[NUM_CORES] = '{default: 0};

`ifndef MSW_GATE_LEVEL
// cycles in which a store holds its lane array back
for (genvar core = 0; core < NUM_CORES; core++) begin : gen_space_core
  always @(posedge clk)
    if (rst_n && !u_top.gen_core[core].u_core.u_tb_store.ptr_space) space_low_cycles[core]++;
end

`ifndef MSW_TB_INDEX_MACRO
`define MSW_TB_INDEX_MACRO(core) u_top.gen_core[core].u_core.u_tb_store.u_index.gen_macros.gen_row[0].gen_col[0].u_macro
`endif

// the store's words and block index entries as the watched core writes them
for (genvar core = 0; core < NUM_CORES; core++) begin : gen_watch_core
  logic [ECC_DATA_W-1:0] entry;
  logic entry_corrected;
  logic entry_uncorrectable;

  msw_ecc_dec u_entry_dec (
      .code(`MSW_TB_INDEX_MACRO(core).wd_in),
      .data(entry),
      .corrected(entry_corrected),
      .uncorrectable(entry_uncorrectable)
  );

  always @(posedge clk) begin
    if (watch_core == core && `MSW_TB_STORE_MACRO(core, 0).ce_in &&
        `MSW_TB_STORE_MACRO(core, 0).we_in)
      watch_last_row <= `MSW_TB_STORE_MACRO(core, 0).addr_in;
    if (watch_core == core && `MSW_TB_INDEX_MACRO(core).ce_in &&
        `MSW_TB_INDEX_MACRO(core).we_in) begin
      watch_index[`MSW_TB_INDEX_MACRO(core).addr_in] = entry;
      if (`MSW_TB_INDEX_MACRO(core).addr_in == 0)
        watch_origin = u_top.gen_core[core].u_core.u_tb_store.info_first_step;
    end
  end
end
`endif

task automatic watch_store(input int core);
  refuse_on_netlist();
  watch_core = core;
  watch_last_row = -1;
  watch_origin = -1;
  watch_index.delete();
endtask

// segment 0 lane of one block, once its index entry is written
task automatic wait_index_entry(input int block, input longint timeout, output int lane);
  longint start;
  start = cycle;
  lane  = -1;
  while (!watch_index.exists(block) && cycle - start < timeout) @(posedge clk);
  if (watch_index.exists(block)) lane = watch_index[block][14:0];
endtask

// store words are written in row order, so a row at or below the last one written is there
task automatic wait_store_row(input int row, input longint timeout, output bit seen);
  longint start;
  start = cycle;
  while (watch_last_row < row && cycle - start < timeout) @(posedge clk);
  seen = watch_last_row >= row;
  @(negedge clk);
endtask
