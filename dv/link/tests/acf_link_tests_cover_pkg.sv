// Link tests for cover points that the other tests leave unreached

package acf_link_tests_cover_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_link_model_pkg::*;
  import acf_link_tb_pkg::*;
  import acf_link_tests_pkg::*;
  import acf_link_tests_errors_pkg::*;

  //--------------------------------------------------------------------
  // Link start on traffic. Every INIT from A with the seen bit set is
  // lost, so B can only come up on A's first NOP or payload flit.
  //--------------------------------------------------------------------
  class test_up_on_traffic extends acf_link_directed;
    function new(acf_link_env env);
      super.new(env, "up_on_traffic");
    endfunction

    virtual task run();
      acf_link_rule rule;
      longint prior[2];
      env.set_round_trip(400);
      bring_up();
      traffic_both(TRAFFIC_SATURATED);
      env.wait_cycles(2000);
      env.traffic[END_A].stop();
      env.traffic[END_B].stop();

      rule = hook[END_A].add(make_rule(FAULT_POISON, TYPE_INIT));
      rule.seen = 1;
      env.reset_ends(1, 1, 5);
      env.wait_cycles(PROCESS_LAG + 2);
      prior[END_A] = env.stream[END_A].delivered;
      prior[END_B] = env.stream[END_B].delivered;
      bring_up();
      traffic_both(TRAFFIC_SATURATED, 300);
      finish();

      expect_true(env.channel[END_A].fault_kinds[FAULT_POISON] > 0,
                  "no INIT with the seen bit was sent from A after the reset");
      expect_true(
          env.stream[END_A].delivered - prior[END_A] == 300 &&
                  env.stream[END_B].delivered - prior[END_B] == 300,
          "not every flit after the reset delivered");
    endtask
  endclass

  function automatic acf_link_test create_cover_test(string name, acf_link_env env);
    test_up_on_traffic up_on_traffic;
    case (name)
      "up_on_traffic": begin
        up_on_traffic = new(env);
        return up_on_traffic;
      end
      default: return null;
    endcase
  endfunction

endpackage
