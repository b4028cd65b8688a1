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

  // A wait that times out stops the later ones from waiting for the same packets
  task wait_expected(string what, int unsigned limit);
    longint unsigned start;
    wait_lanes_bounded(what);
    start = tb_cycle;
    while (env.scoreboard.outstanding > given_up) begin
      if (tb_cycle - start > limit) begin
        ina_report::fail($sformatf(
                         "%s: %0d expected packets still missing %0d cycles after the last frame",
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
endclass
