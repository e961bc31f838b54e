interface msw_ptr_if #(
    parameter int PES = 64
);
  import msw_pkg::*;

  logic                   valid;
  step_t                  step;
  logic [PES*PTR_W-1:0]   word;
  logic [PES-1:0]         mask;
  logic                   last;

  modport source(output valid, output step, output word, output mask, output last);
  modport sink(input valid, input step, input word, input mask, input last);
endinterface
