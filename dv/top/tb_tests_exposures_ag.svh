  // UPSETS IN THE AFTERGLOW REGISTERS
  task automatic run_ag_exposure_test(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
