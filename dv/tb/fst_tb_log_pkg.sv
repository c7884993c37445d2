// Testbench error count and messages
package fst_tb_log_pkg;
  int unsigned error_count = 0;
  int unsigned error_limit = 50;
  bit verbose = 0;

  function automatic void tb_error(string msg);
    error_count++;
    if (error_count <= error_limit) $display("%t ERROR %s", $realtime, msg);
    if (error_count == error_limit)
      $display("%t ERROR limit reached, later errors are counted only", $realtime);
  endfunction

  function automatic void tb_info(string msg);
    $display("%t INFO  %s", $realtime, msg);
  endfunction

  function automatic void tb_debug(string msg);
    if (verbose) $display("%t DEBUG %s", $realtime, msg);
  endfunction
endpackage
