// Checks added on the target load

// The target load with equal 100-byte orders, behind a first order of random length in every
// session, so that the sessions' message ends are spread over the round from the start
class alb_test_target_start extends alb_test_throughput_same;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual function int order_length(int session, int n);
    return n == 0 ? $urandom_range(400, 100) : 100;
  endfunction
endclass
