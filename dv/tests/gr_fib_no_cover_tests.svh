// No short-prefix tests in this testbench variant

task automatic run_cover_test(string name, output bit found);
  found = 1'b0;
endtask
