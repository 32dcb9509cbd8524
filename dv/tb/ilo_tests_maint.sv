// Top-level tests: scrubber, error log, interrupts, registers and PHY training

task automatic run_maint_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
