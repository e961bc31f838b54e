`ifndef MSW_TB_SBUF_MACRO
`define MSW_TB_SBUF_MACRO(bank, lane) u_top.u_sbuf.gen_bank[bank].u_bank.u_ram.gen_macros.gen_row[0].gen_col[lane].u_macro
`endif
`include "msw_sbuf_flip.svh"

logic write_at[SBUF_BANKS][SBUF_LANES];
logic sbuf_write_seen;

int store_core;
int store_column;
int store_row;
int store_index;
event store_flip_request;
logic store_write_at[NUM_CORES][TB_STORE_KIB / 8];
logic store_write_seen;

// a netlist has no macro hierarchy to reach, so the flip tests run on the RTL only
`ifdef MSW_GATE_LEVEL
assign sbuf_write_seen  = 1'b0;
assign store_write_seen = 1'b0;
`else
assign sbuf_write_seen  = write_at[flip_bank][flip_lane];
assign store_write_seen = store_write_at[store_core][store_column];

for (genvar bank = 0; bank < SBUF_BANKS; bank++) begin : gen_write_bank
  for (genvar lane = 0; lane < SBUF_LANES; lane++) begin : gen_write_lane
    assign write_at[bank][lane] = `MSW_TB_SBUF_MACRO(bank, lane).ce_in &&
        `MSW_TB_SBUF_MACRO(bank, lane).we_in && `MSW_TB_SBUF_MACRO(bank, lane).addr_in == flip_row;
  end
end

`ifndef MSW_TB_STORE_MACRO
`define MSW_TB_STORE_MACRO(core, column) u_top.gen_core[core].u_core.u_tb_store.u_store.gen_macros.gen_row[0].gen_col[column].u_macro
`endif

for (genvar core = 0; core < NUM_CORES; core++) begin : gen_flip_core
  for (genvar column = 0; column < TB_STORE_KIB / 8; column++) begin : gen_flip_column
    always @(store_flip_request) begin
      if (store_core == core && store_column == column)
        `MSW_TB_STORE_MACRO(core, column).flip_bit(store_row, store_index);
    end

    assign store_write_at[core][column] = `MSW_TB_STORE_MACRO(core, column).ce_in &&
        `MSW_TB_STORE_MACRO(core, column).we_in &&
        `MSW_TB_STORE_MACRO(core, column).addr_in == store_row;
  end
end
`endif

task automatic refuse_on_netlist();
`ifdef MSW_GATE_LEVEL
  fail("bit flips need the RTL's macro hierarchy");
`endif
endtask

task automatic flip_store(input int core, input int column, input int row, input int bit_index);
  refuse_on_netlist();
  store_core = core;
  store_column = column;
  store_row = row;
  store_index = bit_index;
  ->store_flip_request;
  #0;
endtask

// the bank write of one lane of a word, seen at its macro
task automatic wait_sbuf_write(input int word, input int lane, input longint timeout,
                               output bit seen);
  longint start;
  refuse_on_netlist();
  start = cycle;
  seen = 0;
  flip_bank = word % SBUF_BANKS;
  flip_row = word / SBUF_BANKS;
  flip_lane = lane;
  while (!seen && cycle - start < timeout) begin
    @(posedge clk);
    seen = sbuf_write_seen;
  end
  @(negedge clk);
endtask

// the write of one traceback store word, seen at the macro of one of its lanes
task automatic wait_store_write(input int core, input int column, input int row,
                                input longint timeout, output bit seen);
  longint start;
  refuse_on_netlist();
  start = cycle;
  seen = 0;
  store_core = core;
  store_column = column;
  store_row = row;
  while (!seen && cycle - start < timeout) begin
    @(posedge clk);
    seen = store_write_seen;
  end
  @(negedge clk);
endtask
