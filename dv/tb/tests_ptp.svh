// Otley-DC PTP time domain tests

// PTP_EN of the block under test. The testbench instantiates the top level
// without the parameter until it carries one, so the top level's default of
// one holds.
function automatic bit ptp_build();
  return 1'b1;
endfunction

task automatic run_ptp_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
