  // UPSETS IN THE FORMATTER REGISTERS
  task automatic run_fmt_exposure_test(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
