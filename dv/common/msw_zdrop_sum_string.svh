  function automatic string summary_string(input zdrop_sum_t sum);
    return $sformatf(
        "pass %0d B %0s%0d (%0d,%0d) %s%0d end %0s%0d col %0d",
        sum.pass,
        sum.best_found ? "" : "none ",
        $signed(
            sum.best_h
        ),
        sum.best_row,
        sum.best_col,
        sum.dropped ? "drop " : "no drop ",
        sum.drop_row,
        sum.end_found ? "" : "none ",
        $signed(
            sum.end_h
        ),
        sum.end_col
    );
  endfunction
