// Base of the directed suites: waits on the lanes and the scoreboard with a bound

class ina_directed_tests extends ina_tests;
  // Bound of the suite's waits on the lanes, in cycles
  int unsigned wait_limit;
  // Packets that a timed-out wait gave up on
  int unsigned given_up;

  function new(ina_env environment, int unsigned wait_limit);
    super.new(environment);
    this.wait_limit = wait_limit;
  endfunction

  task wait_lanes_bounded(string what);
    longint unsigned start = tb_cycle;
    while (!env.lanes_idle()) begin
      if (tb_cycle - start > wait_limit) begin
        ina_report::fail($sformatf("%s: lanes still busy after %0d cycles", what, wait_limit));
        return;
      end
      cycles(1);
    end
  endtask

  // The bound counts from the caller's start. A wait that times out stops the
  // later ones from waiting for the same packets.
  task wait_packets_bounded(string what, int unsigned limit, longint unsigned start);
    while (env.scoreboard.outstanding > given_up) begin
      if (tb_cycle - start > limit) begin
        ina_report::fail($sformatf(
                         "%s: %0d expected packets still missing after %0d cycles",
                         what,
                         env.scoreboard.outstanding - given_up,
                         limit
                         ));
        given_up = env.scoreboard.outstanding;
        return;
      end
      cycles(1);
    end
  endtask

  // The packet bound counts from the last frame
  task wait_expected(string what, int unsigned limit);
    wait_lanes_bounded(what);
    wait_packets_bounded(what, limit, tb_cycle);
  endtask
endclass
