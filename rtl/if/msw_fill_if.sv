interface msw_fill_if;
  import msw_pkg::*;

  logic        target_ready;
  logic [ 9:0] target_words;
  logic [15:0] query_ready;
  logic [15:0] query_taken;
  logic [15:0] cigar_staged;
  logic [15:0] cigar_drained;

  modport dma(
      output target_ready,
      output target_words,
      output query_ready,
      input query_taken,
      input cigar_staged,
      output cigar_drained
  );

  modport core(
      input target_ready,
      input target_words,
      input query_ready,
      output query_taken,
      output cigar_staged,
      input cigar_drained
  );
endinterface
