// Short prefixes over loaded VRFs

task automatic run_cover_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
