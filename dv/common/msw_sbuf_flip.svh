// shared-buffer bit flips through the macro models
// the bench defines MSW_TB_SBUF_MACRO(bank, lane) as the path of one macro model

int flip_bank;
int flip_lane;
int flip_row;
int flip_index;
event flip_request;

`ifndef MSW_GATE_LEVEL
for (genvar bank = 0; bank < SBUF_BANKS; bank++) begin : gen_flip_bank
  for (genvar lane = 0; lane < SBUF_LANES; lane++) begin : gen_flip_lane
    always @(flip_request) begin
      if (flip_bank == bank && flip_lane == lane)
        `MSW_TB_SBUF_MACRO(bank, lane).flip_bit(flip_row, flip_index);
    end
  end
end
`endif

// word w sits in bank w[2:0] at row w[13:3], lane l in macro l
task automatic flip_sbuf(input int word, input int lane, input int bit_index);
`ifdef MSW_GATE_LEVEL
  refuse_on_netlist();
`endif
  flip_bank = word % SBUF_BANKS;
  flip_row = word / SBUF_BANKS;
  flip_lane = lane;
  flip_index = bit_index;
  ->flip_request;
  #0;
endtask
