  // UPSETS IN THE ERROR MANAGER AND SEQUENCER REGISTERS
  task automatic run_em_exposure_test(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
