// Last class of the test chain, the one the testbench top creates
class nbf_flow_tests_last extends nbf_flow_tests_campaign;
  function new(nbf_flow_env env);
    super.new(env);
  endfunction
endclass
