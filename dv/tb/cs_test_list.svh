// Tests by name
function automatic cs_test cs_test_create(string name);
  cs_test_smoke_send smoke_send;
  cs_test_smoke_fb smoke_fb;
  cs_test_smoke_rx smoke_rx;
  cs_test_smoke_egress smoke_egress;
  cs_test_smoke_cmd smoke_cmd;
  cs_test_same_cycle_fb_send same_cycle_fb_send;
  cs_test_mark_lag mark_lag;
  cs_test_cmd_order cmd_order;
  cs_test_errors_basic errors_basic;
  cs_test_random_mix random_mix;
  cs_test_reset_traffic reset_traffic;
  cs_test_idle_credit idle_credit;
  cs_test_latency latency;
  cs_test_param_load_traffic param_load_traffic;
  cs_test_error_flood error_flood;
  cs_test_throughput throughput;
  cs_test_answer_bound answer_bound;
  case (name)
    "smoke_send": begin
      smoke_send = new;
      return smoke_send;
    end
    "smoke_fb": begin
      smoke_fb = new;
      return smoke_fb;
    end
    "smoke_rx": begin
      smoke_rx = new;
      return smoke_rx;
    end
    "smoke_egress": begin
      smoke_egress = new;
      return smoke_egress;
    end
    "smoke_cmd": begin
      smoke_cmd = new;
      return smoke_cmd;
    end
    "same_cycle_fb_send": begin
      same_cycle_fb_send = new;
      return same_cycle_fb_send;
    end
    "mark_lag": begin
      mark_lag = new;
      return mark_lag;
    end
    "cmd_order": begin
      cmd_order = new;
      return cmd_order;
    end
    "errors_basic": begin
      errors_basic = new;
      return errors_basic;
    end
    "random_mix": begin
      random_mix = new;
      return random_mix;
    end
    "reset_traffic": begin
      reset_traffic = new;
      return reset_traffic;
    end
    "idle_credit": begin
      idle_credit = new;
      return idle_credit;
    end
    "latency": begin
      latency = new;
      return latency;
    end
    "param_load_traffic": begin
      param_load_traffic = new;
      return param_load_traffic;
    end
    "error_flood": begin
      error_flood = new;
      return error_flood;
    end
    "throughput": begin
      throughput = new;
      return throughput;
    end
    "answer_bound": begin
      answer_bound = new;
      return answer_bound;
    end
    default: return null;
  endcase
endfunction
