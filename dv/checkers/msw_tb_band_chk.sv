module msw_tb_band_chk
  import msw_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  band_valid,
    input pass_t band_pass,
    input logic  result_read,
    input logic  walk_read
);

  // announcements count up from pass 0, and a job start may begin again at 0
  pass_t next_pass;
  logic  seen;

  always_ff @(posedge clk) begin
    if (!rst_n) seen <= 1'b0;
    else if (band_valid) begin
      seen <= 1'b1;
      next_pass <= band_pass + 1'b1;
    end
  end

  pass_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_valid |-> band_pass == '0 || (seen && band_pass == next_pass))
  else $error("%m: pass %0d announced out of order", band_pass);

  // the table has one port, and the writes, the result's read and the walk come in turn
  one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {band_valid, result_read, walk_read}
  ))
  else
    $error(
        "%m: table write %b, result read %b and walk read %b in one cycle",
        band_valid,
        result_read,
        walk_read
    );

endmodule

bind msw_band_ctrl msw_tb_band_chk u_band_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .band_valid (band.valid),
    .band_pass  (band.pass),
    .result_read(table_read),
    .walk_read  (walk_table.read)
);
