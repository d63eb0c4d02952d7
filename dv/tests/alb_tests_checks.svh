// Checks added on the target load

// The target load with equal 100-byte orders behind a first order of 100 to 400 bytes in every
// session, so that the sessions' message ends are spread over the round from the start
class alb_test_target_start extends alb_test_throughput;
  function new(alb_env env);
    super.new(env);
  endfunction

  // The first order keeps the random length that the load drew for its session
  virtual function int next_length(int n, int previous);
    return n == 0 ? previous : 100;
  endfunction

  // Header and fields leave a 100-byte order a few bytes longer. Its report takes the same
  // length, so that exchange in does not run ahead and cancel orders not yet placed.
  virtual function int report_length(int target, int order_bytes);
    return order_bytes;
  endfunction
endclass
