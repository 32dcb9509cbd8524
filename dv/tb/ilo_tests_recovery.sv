// Top-level tests: alert recovery, write-parity resends and the fatal state

task automatic run_recovery_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
