// Pointer matrices of simulated pairs for the measurement of candidate codes, one text row a
// query row, '.' for a cell outside the window. Each pair starts with a line of its geometry
// and end cell.
module tb_ptr_dump;
  import msw_ref_pkg::*;

  int query_len = 500;
  int flank = 100;
  int width = 1024;
  int pairs = 2;
  int mode = 2;
  string file = "pointers.txt";

  initial begin
    int fd;
    void'($value$plusargs("query=%d", query_len));
    void'($value$plusargs("flank=%d", flank));
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("pairs=%d", pairs));
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("file=%s", file));
    fd = $fopen(file, "w");
    if (fd == 0) $fatal(1, "cannot write %s", file);
    for (int pair = 0; pair < pairs; pair++) begin
      ref_job_t job;
      ref_dp_t dp;
      ref_result_t result;
      ref_simulated_job(mode, query_len, flank, width, job);
      ref_fill(job, dp);
      ref_best(job, dp, result);
      $fwrite(fd, "pair %0d %0d %0d %0d %0d %0d\n", dp.rows, width, job.band_lo, job.target.size(),
              result.end_row, result.end_col);
      for (int i = 0; i < dp.rows; i++) begin
        string line;
        line = "";
        for (int m = 0; m < width; m++)
        line = {line, dp.computed[i*width+m] ? $sformatf("%h", dp.ptr[i*width+m][3:0]) : "."};
        $fwrite(fd, "%s\n", line);
      end
    end
    $fclose(fd);
    $display("TEST ptr_dump PASS (%0d pairs into %s)", pairs, file);
    $finish;
  end

endmodule
