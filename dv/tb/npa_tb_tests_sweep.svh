    // SWEEP, SWAP, COMMIT AND ERROR TESTS
    task run_sweep_test(string name, output bit found);
      found = 1'b1;
      case (name)
        default: found = 1'b0;
      endcase
    endtask
