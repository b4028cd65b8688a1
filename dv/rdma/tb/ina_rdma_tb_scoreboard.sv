// Latency samples, target results and counter comparison of the transport tests

class ina_rdma_latency;
  string name;
  int unsigned limit;
  int unsigned samples[$];
  int unsigned misses;
  string worst;
  int unsigned peak;

  function new(string name, int unsigned limit);
    this.name  = name;
    this.limit = limit;
  endfunction

  function void add(int unsigned cycles, string what);
    if (samples.size() == 0 || cycles > peak) begin
      peak  = cycles;
      worst = what;
    end
    samples.push_back(cycles);
    if (cycles > limit) misses++;
  endfunction

  function int unsigned maximum();
    return peak;
  endfunction

  function void report();
    longint unsigned total = 0;
    if (samples.size() == 0) begin
      $display("latency %s: no samples", name);
      return;
    end
    foreach (samples[i]) total += samples[i];
    $display("latency %s: %0d samples, mean %0.1f, max %0d cycles (limit %0d), %0d over", name,
             samples.size(), real'(total) / samples.size(), maximum(), limit, misses);
    if (misses != 0) $display("  worst: %s", worst);
  endfunction
endclass

// One PASS or FAIL line per target, which the test summary also counts
class ina_rdma_targets;
  static string lines[$];

  static function void measure(string target, bit met, string figure);
    string line = $sformatf("target %s: %s (%s)", target, met ? "PASS" : "FAIL", figure);
    lines.push_back(line);
    $display("%s", line);
    if (met) ina_rdma_report::pass();
    else ina_rdma_report::fail($sformatf("target %s missed: %s", target, figure));
  endfunction

  static function void summary();
    foreach (lines[i]) $display("%s", lines[i]);
  endfunction
endclass

// Counter bounds that the model can give for one end
class ina_rdma_counter_bounds;
  longint unsigned minimum[NUM_COUNTERS];
  longint unsigned maximum[NUM_COUNTERS];
  bit known[NUM_COUNTERS];

  function void exact(int n, longint unsigned value);
    minimum[n] = value;
    maximum[n] = value;
    known[n]   = 1'b1;
  endfunction

  function void range(int n, longint unsigned low, longint unsigned high);
    minimum[n] = low;
    maximum[n] = high;
    known[n]   = 1'b1;
  endfunction

  // Empty when the counter lies inside its bounds
  function string mismatch(string end_name, int n, longint unsigned seen);
    ina_rdma_counter_e name = ina_rdma_counter_e'(n);
    if (!known[n] || (seen >= minimum[n] && seen <= maximum[n])) return "";
    if (minimum[n] == maximum[n])
      return $sformatf("%s %s is %0d, model counts %0d", end_name, name.name(), seen, minimum[n]);
    return $sformatf(
        "%s %s is %0d, model allows %0d to %0d", end_name, name.name(), seen, minimum[n], maximum[n]
    );
  endfunction
endclass
