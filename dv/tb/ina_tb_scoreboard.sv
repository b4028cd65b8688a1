// Latency statistics and the result scoreboard

class ina_latency_stats;
  string name;
  int unsigned limit;
  bit enforce;
  int unsigned samples[$];
  longint unsigned reference_cycles[$];
  int unsigned misses;
  int unsigned bucket_width = 8;

  function new(string name, int unsigned limit, bit enforce);
    this.name = name;
    this.limit = limit;
    this.enforce = enforce;
  endfunction

  function int unsigned maximum();
    int unsigned value = 0;
    foreach (samples[i]) if (samples[i] > value) value = samples[i];
    return value;
  endfunction

  function void report();
    int unsigned histogram[int unsigned];
    int unsigned minimum = '1;
    longint unsigned total = 0;
    string line;
    string mode;
    if (samples.size() == 0) begin
      $display("latency %s: no results measured", name);
      return;
    end
    foreach (samples[i]) begin
      total += samples[i];
      if (samples[i] < minimum) minimum = samples[i];
      histogram[samples[i]/bucket_width]++;
    end
    mode = "";
    if (!enforce) mode = ", reported only";
    $display("latency %s: %0d results, min %0d, mean %0.1f, max %0d cycles (limit %0d%s), %0d over",
             name, samples.size(), minimum, real'(total) / samples.size(), maximum(), limit, mode,
             misses);
    line = "  distribution:";
    foreach (histogram[bucket])
    line = {
      line,
      $sformatf(
          " %0d-%0d:%0d",
          bucket * bucket_width,
          bucket * bucket_width + bucket_width - 1,
          histogram[bucket]
      )
    };
    $display("%s", line);
  endfunction
endclass

class ina_scoreboard;
  ina_packet expected[string][$];
  int unsigned outstanding;
  int unsigned optional_outstanding;
  longint unsigned matched[3];
  longint unsigned mismatches;
  ina_packet_listener listeners[$];
  ina_latency_stats latency;
  int unsigned detail_limit = 4;
  int unsigned details;
  int dump_file;

  virtual function void expect_packet(ina_packet packet);
    string key = packet.key();
    expected[key].push_back(packet);
    if (packet.optional) optional_outstanding++;
    else outstanding++;
  endfunction

  function bit idle();
    return outstanding == 0;
  endfunction

  function void observe(ina_packet seen);
    string key = seen.key();
    ina_packet want;
    int unsigned wrong_elements = 0;
    bit same;

    if (!expected.exists(key) || expected[key].size() == 0) begin
      ina_report::fail($sformatf("unexpected packet %s", seen.describe()));
      if (details < detail_limit) begin
        details++;
        print_data("seen", seen, null);
      end
      return;
    end
    want = expected[key].pop_front();
    if (expected[key].size() == 0) expected.delete(key);
    if (want.optional) optional_outstanding--;
    else outstanding--;

    foreach (want.data[i]) if (want.data[i] != seen.data[i]) wrong_elements++;
    same = wrong_elements == 0 && want.bitmap == seen.bitmap && want.invalid == seen.invalid;
    if (same) begin
      ina_report::pass();
      matched[int'(seen.kind)]++;
    end else begin
      mismatches++;
      ina_report::fail($sformatf(
                       "%s differs in %0d elements, bitmap %016h, invalid %0d (expected %s)",
                       seen.describe(),
                       wrong_elements,
                       seen.bitmap,
                       seen.invalid,
                       want.describe()
                       ));
      if (details < detail_limit) begin
        details++;
        print_mismatch(want, seen);
      end
    end

    if (seen.kind == KIND_RESULT && latency != null) measure(want, seen);
    if (seen.kind == KIND_RESULT && dump_file != 0) dump_result(seen);
    foreach (listeners[i]) listeners[i].packet_seen(seen);
  endfunction

  function void measure(ina_packet want, ina_packet seen);
    int unsigned cycles = int'(seen.first_cycle - want.reference_cycle);
    latency.samples.push_back(cycles);
    latency.reference_cycles.push_back(want.reference_cycle);
    if (cycles <= latency.limit) begin
      if (latency.enforce) ina_report::pass();
      return;
    end
    latency.misses++;
    if (latency.enforce)
      ina_report::fail($sformatf(
                       "latency %0d cycles over %0d for %s after %s",
                       cycles,
                       latency.limit,
                       seen.describe(),
                       want.cause
                       ));
  endfunction

  // Everything still expected at the end of a test
  function void final_check();
    int unsigned missing_optional = 0;
    foreach (expected[key]) begin
      ina_packet waiting[$] = expected[key];
      foreach (waiting[i]) begin
        ina_packet want = waiting[i];
        if (want.optional) begin
          missing_optional++;
          continue;
        end
        ina_report::fail($sformatf("never seen: %s after %s", want.describe(), want.cause));
      end
    end
    if (missing_optional != 0)
      $display(
          "%0d re-sends never seen, allowed while the re-send queue can fill", missing_optional
      );
    $display("scoreboard: %0d results, %0d re-sends, %0d aborted results matched, %0d mismatches",
             matched[0], matched[1], matched[2], mismatches);
  endfunction

  function void clear();
    expected.delete();
    outstanding = 0;
    optional_outstanding = 0;
  endfunction

  function void print_mismatch(ina_packet want, ina_packet seen);
    $display("  stimulus: %s", want.cause);
    foreach (want.contributions[c])
    $display("    commit %0d: %s", c, want.contributions[c].describe());
    $display("  expected: %s", want.describe());
    $display("  seen:     %s", seen.describe());
    print_data("element", want, seen);
  endfunction

  function void print_data(string label, ina_packet want, ina_packet seen);
    int unsigned shown = 0;
    foreach (want.data[i]) begin
      string line;
      if (seen != null && want.data[i] == seen.data[i]) continue;
      if (shown == 8) begin
        $display("    ...");
        break;
      end
      shown++;
      if (seen == null) line = $sformatf("    %s %0d: %08h", label, i, want.data[i]);
      else
        line = $sformatf(
            "    %s %0d: expected %08h seen %08h from", label, i, want.data[i], seen.data[i]
        );
      foreach (want.contributions[c])
      line = {line, $sformatf(" %08h", want.contributions[c].values[i])};
      $display("%s", line);
    end
  endfunction

  function void dump_result(ina_packet seen);
    string line = $sformatf("R %0d %0d", seen.flow, seen.seq);
    foreach (seen.data[i]) line = {line, $sformatf(" %08h", seen.data[i])};
    $fdisplay(dump_file, "%s", line);
  endfunction
endclass
