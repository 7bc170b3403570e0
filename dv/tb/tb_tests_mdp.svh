  function automatic bit mdp_test_owns(string name);
    case (name)
      default: return 0;
    endcase
  endfunction

  function automatic bit mdp_test_speculative(string name);
    return 1;
  endfunction

  task automatic run_mdp_test(string name);
    case (name)
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
