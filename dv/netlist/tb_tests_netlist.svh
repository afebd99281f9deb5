  // NETLIST TESTS
  // Records checked at the ports only, with no fault hooks and no monitor inside the block.

  task automatic run_test(string name);
    env_ready = 1;
    if (name != "netlist_records") begin
      test_errors++;
      $error("unknown netlist test %s", name);
      return;
    end
    if (!cfg.randomize() with {
      orbit_len == 80;
      nibble_size == 8;
      afterglow_k <= 16;
      stray_strikes == 0;
    }) begin
      test_errors++;
      $error("test settings could not be randomized");
    end
    $display("%s", cfg.describe());
    hardware_reset();
    run_records(2);
  endtask
