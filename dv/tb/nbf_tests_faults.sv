// Fault campaign and field fault tests at the top level
class nbf_tests_faults extends nbf_tests_reset;

  function new(nbf_env env);
    super.new(env);
  endfunction

  virtual task run_extra(string name, output bit found);
    found = 1'b1;
    case (name)
      default: super.run_extra(name, found);
    endcase
  endtask

endclass
