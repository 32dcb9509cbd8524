// Top-level tests: link, stuck-pin and cell errors, dead pins and random error runs

task automatic run_data_err_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
