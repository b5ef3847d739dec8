// Tests by name

// Tests of the design review
`include "cs_test_review_e_lane.svh"
`include "cs_test_review_hold_load.svh"
`include "cs_test_review_hold_top.svh"
`include "cs_test_review_distance.svh"
`include "cs_test_review_mark_load.svh"
`include "cs_test_review_accept.svh"
`include "cs_test_review_rx_shift.svh"
`include "cs_test_review_deadline_top.svh"
`include "cs_test_review_time_top.svh"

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
  cs_test_rtt_fair rtt_fair;
  cs_test_slope slope;
  cs_test_sbe_correct sbe_correct;
  cs_test_dbe_poison dbe_poison;
  cs_test_dbe_cfg_copy dbe_cfg_copy;
  cs_test_dbe_flow_scrub dbe_flow_scrub;
  cs_test_dbe_flow_pos13 dbe_flow_pos13;
  cs_test_dbe_visit dbe_visit;
  cs_test_dbe_recv dbe_recv;
  cs_test_error_flood_full error_flood_full;
  cs_test_throughput_strict throughput_strict;
  cs_test_staleness staleness;
  cs_test_floor_idle floor_idle;
  cs_test_cap_revert cap_revert;
  cs_test_flow_move flow_move;
  cs_test_stale_tag_reopen stale_tag_reopen;
  cs_test_stale_tag_stamp stale_tag_stamp;
  cs_test_stale_tag_idle stale_tag_idle;
  cs_test_stale_tag_cfg stale_tag_cfg;
  cs_test_wait_sweep wait_sweep;
  cs_test_rx_corners rx_corners;
  cs_test_ece_sweep ece_sweep;
  cs_test_rx_reroute rx_reroute;
  cs_test_answer_bound answer_bound;
  cs_test_param_coupling param_coupling;
  cs_test_zero_slack zero_slack;
  cs_test_param_load_live param_load_live;
  cs_test_rate_max rate_max;
  cs_test_quiesce_edge quiesce_edge;
  cs_test_review_e_lane review_e_lane;
  cs_test_review_hold_load review_hold_load;
  cs_test_review_hold_top review_hold_top;
  cs_test_review_distance review_distance;
  cs_test_review_mark_load review_mark_load;
  cs_test_review_accept review_accept;
  cs_test_review_rx_shift review_rx_shift;
  cs_test_review_deadline_top review_deadline_top;
  cs_test_review_time_top review_time_top;
  cs_test_egress_same_port egress_same_port;
  cs_test_egress_alternate egress_alternate;
  cs_test_egress_fold egress_fold;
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
    "staleness": begin
      staleness = new;
      return staleness;
    end
    "floor_idle": begin
      floor_idle = new;
      return floor_idle;
    end
    "cap_revert": begin
      cap_revert = new;
      return cap_revert;
    end
    "flow_move": begin
      flow_move = new;
      return flow_move;
    end
    "wait_sweep": begin
      wait_sweep = new;
      return wait_sweep;
    end
    "rx_corners": begin
      rx_corners = new;
      return rx_corners;
    end
    "ece_sweep": begin
      ece_sweep = new;
      return ece_sweep;
    end
    "rx_reroute": begin
      rx_reroute = new;
      return rx_reroute;
    end
    "sbe_correct": begin
      sbe_correct = new;
      return sbe_correct;
    end
    "dbe_poison": begin
      dbe_poison = new;
      return dbe_poison;
    end
    "dbe_cfg_copy": begin
      dbe_cfg_copy = new;
      return dbe_cfg_copy;
    end
    "dbe_flow_scrub": begin
      dbe_flow_scrub = new;
      return dbe_flow_scrub;
    end
    "dbe_flow_pos13": begin
      dbe_flow_pos13 = new;
      return dbe_flow_pos13;
    end
    "dbe_visit": begin
      dbe_visit = new;
      return dbe_visit;
    end
    "dbe_recv": begin
      dbe_recv = new;
      return dbe_recv;
    end
    "error_flood_full": begin
      error_flood_full = new;
      return error_flood_full;
    end
    "throughput_strict": begin
      throughput_strict = new;
      return throughput_strict;
    end
    "rtt_fair": begin
      rtt_fair = new;
      return rtt_fair;
    end
    "slope": begin
      slope = new;
      return slope;
    end
    "throughput": begin
      throughput = new;
      return throughput;
    end
    "answer_bound": begin
      answer_bound = new;
      return answer_bound;
    end
    "param_coupling": begin
      param_coupling = new;
      return param_coupling;
    end
    "zero_slack": begin
      zero_slack = new;
      return zero_slack;
    end
    "param_load_live": begin
      param_load_live = new;
      return param_load_live;
    end
    "rate_max": begin
      rate_max = new;
      return rate_max;
    end
    "stale_tag_reopen": begin
      stale_tag_reopen = new;
      return stale_tag_reopen;
    end
    "stale_tag_stamp": begin
      stale_tag_stamp = new;
      return stale_tag_stamp;
    end
    "stale_tag_idle": begin
      stale_tag_idle = new;
      return stale_tag_idle;
    end
    "stale_tag_cfg": begin
      stale_tag_cfg = new;
      return stale_tag_cfg;
    end
    "quiesce_edge": begin
      quiesce_edge = new;
      return quiesce_edge;
    end
    "review_e_lane": begin
      review_e_lane = new;
      return review_e_lane;
    end
    "review_hold_load": begin
      review_hold_load = new;
      return review_hold_load;
    end
    "review_distance": begin
      review_distance = new;
      return review_distance;
    end
    "review_hold_top": begin
      review_hold_top = new;
      return review_hold_top;
    end
    "review_mark_load": begin
      review_mark_load = new;
      return review_mark_load;
    end
    "egress_same_port": begin
      egress_same_port = new;
      return egress_same_port;
    end
    "egress_alternate": begin
      egress_alternate = new;
      return egress_alternate;
    end
    "egress_fold": begin
      egress_fold = new;
      return egress_fold;
    end
    "review_accept": begin
      review_accept = new;
      return review_accept;
    end
    "review_rx_shift": begin
      review_rx_shift = new;
      return review_rx_shift;
    end
    "review_deadline_top": begin
      review_deadline_top = new;
      return review_deadline_top;
    end
    "review_time_top": begin
      review_time_top = new;
      return review_time_top;
    end
    default: return null;
  endcase
endfunction
