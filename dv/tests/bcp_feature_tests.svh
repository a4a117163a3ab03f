// Couples of singles 100 LSB apart, one couple every 640 LSB, all within D of
// the first, so no delayed window can be decided before the burst has passed.
// Then one single in the first opener's delayed window, held at the stream
// bound while every admitted opener is still waiting.
class bcp_test_delay_buffer_full extends bcp_scored_test;
  localparam int COUPLES = 134;
  localparam int SPACING = 640;
  localparam int PARTNER = 100;
  localparam int LATE_SINGLE = 50;

  function new(bcp_env env);
    super.new(env, "delay_buffer_full");
    cycle_budget = 60_000;
  endfunction

  function void configure();
    sb.model.model_delay_buffer = 1;
  endfunction

  function bcp_case couples(int unsigned policy);
    bcp_case burst;
    longint unsigned start;
    longint unsigned late;
    burst = new($sformatf("policy %0d", policy));
    burst.settings["POLICY"] = $sformatf("%0d", policy);
    burst.settings["DELAY_OFS"] = "128";
    burst.settings["COINC_WIN"] = "262";
    burst.settings["MIN_MOD_SEP"] = "6";
    start = 64'd5000 << 10;

    for (int k = 0; k < COUPLES; k++) begin
      longint unsigned stamp;
      stamp = start + longint'(k) * SPACING;
      burst.add_single(2 + 2 * k, k % 12, 50'(stamp), (7 * k) % 256, 500 + k);
      burst.add_single(3 + 2 * k, k % 12 + 12, 50'(stamp + PARTNER), (11 * k) % 256, 900 + k);
    end

    // every lane holds the stream bound at the late single
    late = start + 128 * 1024 + LATE_SINGLE;
    for (int lane = 0; lane < BCP_LANES; lane++) burst.add_heartbeat(300, lane, 50'(late));
    burst.add_single(400, 12, 50'(late), 200, 1500);

    // release
    for (int beat = 0; beat < 4; beat++)
      for (int lane = 0; lane < BCP_LANES; lane++)
        burst.add_heartbeat(700 + 16 * beat, lane, 50'(start + ((600 + 16 * beat) << 10)));
    burst.stop_offset = 800;
    return burst;
  endfunction

  task body();
    int unsigned expected[3];
    expected = '{141, 13, 13};
    for (int policy = 0; policy < 3; policy++) begin
      bcp_case burst;
      burst = couples(policy);
      play_case(burst, 0);
      if (sb.model.counter[BCP_CNT_DELAY_OVERFLOWS] != expected[policy])
        bcp_error(name, $sformatf("policy %0d: model has %0d delay overflows, the burst makes %0d",
                                  policy, sb.model.counter[BCP_CNT_DELAY_OVERFLOWS],
                                  expected[policy]));
      if (sb.model.counter[BCP_CNT_DELAYS] != 1 || sb.model.counter[BCP_CNT_PROMPTS] != COUPLES)
        bcp_error(name, $sformatf("policy %0d: model has %0d delays and %0d prompts", policy,
                                  sb.model.counter[BCP_CNT_DELAYS],
                                  sb.model.counter[BCP_CNT_PROMPTS]));
    end
  endtask
endclass

function automatic bcp_base_test bcp_create_feature_test(string name, bcp_env env);
  case (name)
    "delay_buffer_full": begin
      bcp_test_delay_buffer_full test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
