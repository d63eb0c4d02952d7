// Top-level testbench classes
package alb_tb_pkg;
  `include "alb_tb_defs.svh"
  `include "alb_fix.svh"
  `include "alb_parser.svh"
  `include "alb_ideal.svh"
  `include "alb_scoreboard.svh"
  `include "alb_model.svh"
  `include "alb_agents.svh"
  `include "alb_env.svh"
  `include "alb_tests.svh"
  `include "alb_tests_random.svh"
  `include "alb_tests_session.svh"
  `include "alb_tests_hold.svh"
  `include "alb_tests_pipe.svh"
  `include "alb_tests_refusal.svh"
  `include "alb_tests_rules.svh"
  `include "alb_test_list.svh"
endpackage
