// Two events of one aggregate or receiver context at every issue distance the lanes forward over
class cs_test_review_distance extends cs_test;

  localparam int unsigned CTX_A = 1;
  localparam int unsigned CTX_B = 2;
  localparam int unsigned FLOW_A = 9;
  localparam int unsigned FLOW_B = 10;
  localparam int unsigned MAX_DISTANCE = 26;
  localparam int unsigned NUM_PATTERNS = 16;

  typedef enum int unsigned {
    EV_SEND,
    EV_FB,
    EV_SEND_OTHER,
    EV_RX
  } event_e;

  typedef struct {
    event_e first;
    event_e second;
    longint unsigned lead_ns;
    longint apart_ns;
  } pattern_t;

  pattern_t patterns[NUM_PATTERNS];
  logic [T_W-1:0] t_send;
  logic [T_W-1:0] t_rx;

  virtual function bit small_cfg();
    return 1;
  endfunction

  virtual function string name();
    return "review_distance";
  endfunction

  virtual function longint unsigned budget();
    return 400_000;
  endfunction

  function void present(event_e kind, logic [T_W-1:0] t, longint unsigned at);
    case (kind)
      EV_SEND: env.send(CTX_A, FLOW_A, $urandom_range(1500, 64), t, at);
      EV_FB: env.fb(CTX_A, $urandom_range(400), $urandom_range(160, 120), t, at);
      EV_SEND_OTHER: env.send(CTX_B, FLOW_A, $urandom_range(1500, 64), t, at);
      default: env.rx(CTX_A, $urandom_range(60), $urandom_range(160, 120), $urandom_range(1500, 64), t, at);
    endcase
  endfunction

  virtual task body();
    longint unsigned at;

    // Control steps in both, feedback around a send, idle credit in both, no second step,
    // the flow's row from another aggregate, and receive windows that count, resize and close
    patterns[0] = '{EV_SEND, EV_SEND, 3_000_000, 1_500_000};
    patterns[1] = '{EV_FB, EV_SEND, 3_000_000, 1_200_000};
    patterns[2] = '{EV_SEND, EV_FB, 3_000_000, 1_200_000};
    patterns[3] = '{EV_SEND, EV_SEND, 60_000_000, 60_000_000};
    patterns[4] = '{EV_SEND, EV_SEND, 3_000_000, 1_000};
    patterns[5] = '{EV_FB, EV_FB, 3_000_000, 1_500_000};
    patterns[6] = '{EV_SEND, EV_SEND_OTHER, 3_000_000, 100};
    patterns[7] = '{EV_RX, EV_RX, 3_000_000, 1_000};
    patterns[8] = '{EV_RX, EV_RX, 3_000_000, 2_097_152};
    patterns[9] = '{EV_RX, EV_RX, 600_000_000, 80_000_000};

    // Feedback and sends whose times interleave, and pairs exactly at the control interval
    // and the idle cap and one ns either side
    patterns[10] = '{EV_SEND, EV_FB, 3_000_000, -100};
    patterns[11] = '{EV_FB, EV_SEND, 3_000_000, -100};
    patterns[12] = '{EV_SEND, EV_SEND, 3_000_000, 999_999};
    patterns[13] = '{EV_FB, EV_SEND, 3_000_000, 1_000_000};
    patterns[14] = '{EV_SEND, EV_SEND, 3_000_000, 50_000_000};
    patterns[15] = '{EV_SEND, EV_SEND, 3_000_000, 50_000_001};

    open_ok(CTX_A, MODE_MBECN, 1);
    open_ok(CTX_B, MODE_MBECN, 2);
    join_ok(CTX_A, FLOW_A);
    join_ok(CTX_B, FLOW_B);
    t_send = T0;
    t_rx = T0;

    for (int p = 0; p < NUM_PATTERNS; p++) begin
      for (int distance = 1; distance <= MAX_DISTANCE; distance++) begin
        logic [T_W-1:0] t;
        bit receive = patterns[p].first == EV_RX;
        t = (receive ? t_rx : t_send) + 64'(patterns[p].lead_ns);
        at = soon(6);
        present(patterns[p].first, t, at);
        t += 64'(patterns[p].apart_ns);
        present(patterns[p].second, t, at + 64'(distance));
        if (receive) t_rx = t;
        else t_send = t;
        settle();
      end
      read_ctx(CTX_A);
    end
  endtask

endclass
