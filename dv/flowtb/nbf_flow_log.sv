// Error count and messages shared by every component
class nbf_flow_log;
  static string test = "";
  static int seed;
  static int errors;
  static int limit = 30;

  static function void error(string msg);
    errors++;
    if (errors <= limit) $display("ERROR test=%s seed=%0d: [%0t] %s", test, seed, $time, msg);
    if (errors == limit + 1)
      $display("ERROR test=%s seed=%0d: further errors not printed", test, seed);
  endfunction

  static function void info(string msg);
    $display("[%0t] %s", $time, msg);
  endfunction
endclass
