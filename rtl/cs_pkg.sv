// Shared types, sizes, row layouts and codes of the congestion-control engine
package cs_pkg;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned num_ctx;
    int unsigned num_flow;
    int unsigned num_port;
    int unsigned queue_depth;
    int unsigned scrub_guard;
    int unsigned log_depth;
    int unsigned stamp_w;
  } cs_cfg_t;

  localparam cs_cfg_t CS_CFG_DEFAULT = '{
      num_ctx: 4096,
      num_flow: 16384,
      num_port: 8,
      queue_depth: 4,
      scrub_guard: 65536,
      log_depth: 32,
      stamp_w: 24
  };

  localparam cs_cfg_t CS_CFG_FORMAL = '{
      num_ctx: 8,
      num_flow: 16,
      num_port: 8,
      queue_depth: 4,
      scrub_guard: 64,
      log_depth: 4,
      stamp_w: 7
  };

  localparam cs_cfg_t CS_CFG_LAYOUT = '{
      num_ctx: 512,
      num_flow: 2048,
      num_port: 8,
      queue_depth: 4,
      scrub_guard: 65536,
      log_depth: 32,
      stamp_w: 24
  };

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------

  localparam int unsigned CTX_W = 12;
  localparam int unsigned FLOW_W = 14;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned NUM_PORT_MAX = 8;
  localparam int unsigned T_W = 64;
  localparam int unsigned BYTES_W = 16;
  localparam int unsigned ECN_W = 8;
  localparam int unsigned CAP_W = 8;
  localparam int unsigned ECE_W = 13;
  localparam int unsigned ECE_IN_W = 16;
  localparam int unsigned ECE_MAX = 8160;
  localparam int unsigned QUEUED_W = 16;
  localparam int unsigned DRAIN_W = 48;
  localparam int unsigned STAMP_W = 24;  // widest open stamp, cs_cfg_t.stamp_w
  localparam int unsigned POISON_W = 8;
  localparam int unsigned EPOCH_W = STAMP_W + POISON_W;

  // Rate: unsigned 38.16 fixed point in bytes per second
  localparam int unsigned RATE_INT_W = 38;
  localparam int unsigned RATE_FRAC_W = 16;
  localparam int unsigned RATE_W = RATE_INT_W + RATE_FRAC_W;

  // Virtual time and finish tags: unsigned 56.8 fixed point in bytes, modulo 2^64
  localparam int unsigned VT_FRAC_W = 8;
  localparam int unsigned VT_W = 64;
  // Bits of V and F above VT_W, kept apart in the rows. With them the two never
  // wrap within the 2^64 ns time range.
  localparam int unsigned VT_HIGH_W = 18;
  localparam int unsigned VT_EXT_W = VT_W + VT_HIGH_W;

  // Receiver window and integral
  localparam int unsigned WIN_W = 33;
  localparam int unsigned RX_BYTES_W = 24;
  localparam int unsigned INTEG_W = 64;

  // ECC words
  localparam int unsigned WORD_W = 64;
  localparam int unsigned CODE_W = 72;

  // ---------------------------------------------------------------------------
  // Modes, lane operations, status and error codes
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    MODE_NOP   = 2'd0,
    MODE_MBECN = 2'd1,
    MODE_FIXED = 2'd2
  } cs_mode_e;

  typedef enum logic [3:0] {
    SOP_NONE  = 4'd0,
    SOP_SEND  = 4'd1,
    SOP_SKIP  = 4'd2,
    SOP_FB    = 4'd3,
    SOP_OPEN  = 4'd4,
    SOP_CLOSE = 4'd5,
    SOP_JOIN  = 4'd6,
    SOP_READ  = 4'd7,
    SOP_SCRUB = 4'd8
  } cs_sop_e;

  typedef enum logic [2:0] {
    ROP_NONE  = 3'd0,
    ROP_PKT   = 3'd1,
    ROP_OPEN  = 3'd2,
    ROP_CLOSE = 3'd3,
    ROP_READ  = 3'd4,
    ROP_SCRUB = 3'd5
  } cs_rop_e;

  // send_rsp status
  typedef enum logic [2:0] {
    ST_OK      = 3'd0,
    ST_CLOSED  = 3'd1,
    ST_UNBOUND = 3'd2,
    ST_REGRESS = 3'd3,
    ST_RANGE   = 3'd4
  } cs_status_e;

  // Error causes of the log and the counters
  typedef enum logic [3:0] {
    ERR_NONE      = 4'd0,
    ERR_REGRESS   = 4'd1,
    ERR_CLOSED    = 4'd2,
    ERR_UNBOUND   = 4'd3,
    ERR_ECE_RANGE = 4'd4,
    ERR_RANGE     = 4'd5,
    ERR_SBE       = 4'd6,
    ERR_DBE       = 4'd7,
    ERR_OVERFLOW  = 4'd8
  } cs_cause_e;

  localparam int unsigned NUM_CAUSE = 9;

  // Error sources
  typedef enum logic [2:0] {
    SRC_SEND   = 3'd0,
    SRC_FB     = 3'd1,
    SRC_RX     = 3'd2,
    SRC_EGRESS = 3'd3,
    SRC_SLANE  = 3'd4,
    SRC_RLANE  = 3'd5
  } cs_source_e;

  localparam int unsigned NUM_SOURCE = 6;

  // Which RAM an ECC event belongs to
  typedef enum logic [1:0] {
    RAM_SEND = 2'd0,
    RAM_FLOW = 2'd1,
    RAM_RECV = 2'd2
  } cs_ram_e;

  // Commands and their status
  typedef enum logic [3:0] {
    CMD_NONE       = 4'd0,
    CMD_CTX_OPEN   = 4'd1,
    CMD_CTX_CLOSE  = 4'd2,
    CMD_FLOW_JOIN  = 4'd3,
    CMD_PARAM_LOAD = 4'd4,
    CMD_CTX_READ   = 4'd5,
    CMD_ERR_POP    = 4'd6
  } cs_cmd_e;

  typedef enum logic [3:0] {
    CST_OK        = 4'd0,
    CST_BAD_CMD   = 4'd1,
    CST_BAD_INDEX = 4'd2,
    CST_BAD_MODE  = 4'd3,
    CST_PARAM     = 4'd4,
    CST_EMPTY     = 4'd5,
    CST_NOT_OPEN  = 4'd6
  } cs_cmd_status_e;

  // Regime reported by CTX_READ
  typedef enum logic [1:0] {
    REGIME_CLOSED     = 2'd0,
    REGIME_SLOW_START = 2'd1,
    REGIME_AVOIDANCE  = 2'd2,
    REGIME_UNPACED    = 2'd3
  } cs_regime_e;

  // ---------------------------------------------------------------------------
  // Port structs (request and response types of the top)
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [FLOW_W-1:0]  flow;
    logic [BYTES_W-1:0] bytes;
    logic [T_W-1:0]     t_ns;
  } cs_send_req_t;

  typedef struct packed {
    cs_status_e        status;
    logic [CTX_W-1:0]  ctx;
    logic [FLOW_W-1:0] flow;
    logic [T_W-1:0]    deadline_ns;
    logic [ECN_W-1:0]  first_hop_mark;
  } cs_send_rsp_t;

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [ECN_W-1:0]   ecn;
    logic [CAP_W-1:0]   cap8;
    logic [BYTES_W-1:0] bytes;
    logic [T_W-1:0]     t_ns;
  } cs_rx_pkt_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [ECE_W-1:0] ece;
    logic [CAP_W-1:0] cap8;
  } cs_fb_out_t;

  typedef struct packed {
    logic [CTX_W-1:0]    ctx;
    logic [ECE_IN_W-1:0] ece;
    logic [CAP_W-1:0]    cap8;
    logic [T_W-1:0]      t_ns;
  } cs_fb_in_t;

  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [QUEUED_W-1:0] queued;
    logic [DRAIN_W-1:0]  drained_bytes;
    logic [ECN_W-1:0]    pkt_ecn;
    logic [CAP_W-1:0]    pkt_cap8;
    logic [T_W-1:0]      t_ns;
  } cs_egress_obs_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [ECN_W-1:0]  mark;
    logic [CAP_W-1:0]  cap8;
    logic [ECN_W-1:0]  ecn_out;
    logic [CAP_W-1:0]  cap8_out;
  } cs_egress_rsp_t;

  // ---------------------------------------------------------------------------
  // Parameter set
  // ---------------------------------------------------------------------------

  // Values as software loads them. Times in ns, rates in B/s, slopes in B/s^2.
  typedef struct packed {
    logic [3:0]  q_shift;           // marking quantum Q = 2^q_shift packets
    logic [3:0]  m_shift;           // full-congestion reference M = 2^m_shift
    logic [19:0] b_target;          // receiver window target, bytes
    logic [WIN_W-1:0] w_init;       // initial receiver window
    logic [WIN_W-1:0] w_min;        // window floor
    logic [WIN_W-1:0] w_max;        // window ceiling
    logic [2:0]  gap_shift;         // gap restart after 2^gap_shift windows
    logic [RATE_INT_W-1:0] a_def;   // default additive slope
    logic [RATE_INT_W-1:0] r_min_def;
    logic [RATE_INT_W-1:0] r_seed;
    logic [RATE_INT_W-1:0] r_max;
    logic [RATE_INT_W-1:0] r_min_ceil;  // derived floor ceiling
    logic [35:0] t_ss;              // slow-start time constant
    logic [35:0] t_probe;           // probe time constant
    logic [31:0] ctrl_interval;
    logic [31:0] idle_cap;
    logic [35:0] fb_floor;          // feedback staleness floor
    logic [31:0] bucket;            // damping bucket
    logic [31:0] fold_spacing;      // egress estimator fold spacing
    logic [7:0]  est_pkts;          // packets drained to close an estimator window
    logic [35:0] est_stale;         // estimator window staleness
    logic [15:0] mtu;               // largest packet, for the coupling check
  } cs_param_t;

  localparam cs_param_t CS_PARAM_DEFAULT = '{
      q_shift: 4'd2,
      m_shift: 4'd9,
      b_target: 20'd16000,
      w_init: 33'd67108864,
      w_min: 33'd1048576,
      w_max: 33'd4294967296,
      gap_shift: 3'd2,
      a_def: 38'd65536,
      r_min_def: 38'd8192,
      r_seed: 38'd65536,
      r_max: 38'd137438953472,
      r_min_ceil: 38'd4294967296,
      t_ss: 36'd20000000,
      t_probe: 36'd8000000000,
      ctrl_interval: 32'd1000000,
      idle_cap: 32'd50000000,
      fb_floor: 36'd268435456,
      bucket: 32'd31250000,
      fold_spacing: 32'd1000000,
      est_pkts: 8'd16,
      est_stale: 36'd134217728,
      mtu: 16'd1500
  };

  // Constants derived at PARAM_LOAD, so the lanes never divide
  typedef struct packed {
    logic [31:0] inv_ss;     // floor(2^50 / t_ss)
    logic [31:0] inv_probe;  // floor(2^50 / t_probe)
    logic [55:0] k_stale;    // 4 * b_target * 10^9
  } cs_derived_t;

  localparam longint unsigned INV_NS = 64'd1152921504;  // floor(2^60 / 10^9)
  localparam int unsigned NS_SCALE_W = 31;  // bits of INV_NS

  // Rate in bytes per ns, floor(r * INV_NS / 2^24), LSB 2^-52 B/ns
  localparam int unsigned RATE_NS_SHIFT = 24;
  localparam int unsigned RATE_NS_W = RATE_W + NS_SCALE_W - RATE_NS_SHIFT;

  // dt of the V increment, clipped to 2^40 - 1 ns
  localparam int unsigned SEND_DT_W = 40;
  localparam int unsigned RATE_NS_COPIES = 3;

  function automatic logic [RATE_NS_W-1:0] cs_rate_ns(input logic [RATE_W-1:0] rate);
    // The low bits fall below the LSB.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RATE_W+NS_SCALE_W-1:0] scaled;
    /* verilator lint_on UNUSEDSIGNAL */
    scaled = (RATE_W + NS_SCALE_W)'(rate) * (RATE_W + NS_SCALE_W)'(INV_NS);
    return scaled[RATE_NS_SHIFT+:RATE_NS_W];
  endfunction

  // ---------------------------------------------------------------------------
  // Row layouts. Every row is a whole number of 64-bit words, each with its
  // own (72,64) SECDED code. Word 0 sits in the low bits of the packed row.
  // ---------------------------------------------------------------------------

  // Epoch of an aggregate: the stamp of its last open or renewal and the
  // poisons since then
  typedef struct packed {
    logic [STAMP_W-1:0]  stamp;
    logic [POISON_W-1:0] poisons;
  } cs_epoch_t;

  // Sender configuration word, stored twice
  typedef struct packed {
    logic [48-EPOCH_W+8:0] spare;
    logic               seeded;  // timestamps hold real times
    cs_epoch_t          epoch;
    logic [PORT_W-1:0]  port;
    cs_mode_e           mode;
    logic               open;
  } cs_scfg_t;

  // Sender signal word
  typedef struct packed {
    logic [20-VT_HIGH_W:0] spare;
    logic [VT_HIGH_W-1:0] vt_high;  // V above bit 63
    logic              ss_done;
    logic [ECE_W-1:0]  tx_ece;
    logic [ECE_W-1:0]  m_prev;
    logic [ECN_W-1:0]  tx_loc;
    logic [CAP_W-1:0]  tx_cap;
  } cs_ssig_t;

  typedef struct packed {
    logic [T_W-1:0]  t_bkt;   // start of the damping bucket
    logic [T_W-1:0]  t_cap;   // last capacity code
    logic [T_W-1:0]  t_loc;   // last nonzero local mark
    logic [T_W-1:0]  t_fb;    // last feedback
    logic [T_W-1:0]  t_ctrl;  // last control step
    logic [T_W-1:0]  t_send;  // last virtual-clock advance
    logic [VT_W-1:0] vt;      // virtual time V
    logic [WORD_W-RATE_W-1:0] pad_bkt;
    logic [RATE_W-1:0] r_bkt;
    logic [WORD_W-RATE_W-1:0] pad_min;
    logic [RATE_W-1:0] r_min;
    logic [WORD_W-RATE_W-1:0] pad_r;
    logic [RATE_W-1:0] r;
    cs_ssig_t          sig;
    cs_scfg_t          cfg_copy;
    cs_scfg_t          cfg;
  } cs_srow_t;

  localparam int unsigned SROW_WORDS = 13;
  localparam int unsigned SROW_W = SROW_WORDS * WORD_W;

  typedef struct packed {
    logic [VT_HIGH_W-1:0] finish_high;  // F above bit 63
    logic               lost;   // F reads as V at the next send; with bound = 0 the send also takes the binding
    logic               bound;
    cs_epoch_t          epoch;
    logic [CTX_W-1:0]   ctx;
  } cs_fbind_t;

  typedef struct packed {
    logic [T_W-1:0]  last_deadline;
    logic [VT_W-1:0] finish;  // finish tag F
    cs_fbind_t       binding;
  } cs_frow_t;

  localparam int unsigned FROW_WORDS = 3;
  localparam int unsigned FROW_W = FROW_WORDS * WORD_W;

  typedef struct packed {
    logic [40:0]      spare;
    logic             seeded;
    logic [ECE_W-1:0] rx_ece;
    logic [CAP_W-1:0] wmin;    // window MIN of nonzero cap8
    logic             open;
  } cs_rstate_t;

  typedef struct packed {
    logic [T_W-1:0] t_last;   // last arrival
    logic [T_W-1:0] t_start;  // window start
    logic open_copy;          // second copy of state.open
    logic [WORD_W-WIN_W-RX_BYTES_W-2:0] pad;
    logic [RX_BYTES_W-1:0] bytes;  // B
    logic [WIN_W-1:0] win;         // W
    logic [INTEG_W-1:0] integ;     // A
    cs_rstate_t state;
  } cs_rrow_t;

  localparam int unsigned RROW_WORDS = 5;
  localparam int unsigned RROW_W = RROW_WORDS * WORD_W;

  // ---------------------------------------------------------------------------
  // Lane issue records (cs_evq to the lanes)
  // ---------------------------------------------------------------------------

  typedef logic [NUM_PORT_MAX-1:0][ECN_W-1:0] cs_mark_vec_t;

  typedef struct packed {
    cs_sop_e             op;
    cs_status_e          skip_status;  // SOP_SKIP: status returned in send_rsp
    logic [CTX_W-1:0]    ctx;
    logic [FLOW_W-1:0]   flow;
    logic [BYTES_W-1:0]  bytes;
    logic [T_W-1:0]      t_ns;
    logic [ECE_IN_W-1:0] ece;
    logic [CAP_W-1:0]    cap8;
    cs_mark_vec_t        marks;     // first-hop marks sampled at acceptance
    cs_mode_e            mode;      // CTX_OPEN
    logic [PORT_W-1:0]   port;      // CTX_OPEN
    logic [RATE_INT_W-1:0] rate;    // CTX_OPEN, B/s
  } cs_s_issue_t;

  typedef struct packed {
    cs_rop_e            op;
    logic [CTX_W-1:0]   ctx;
    logic [ECN_W-1:0]   ecn;
    logic [CAP_W-1:0]   cap8;
    logic [BYTES_W-1:0] bytes;
    logic [T_W-1:0]     t_ns;
  } cs_r_issue_t;

  // ---------------------------------------------------------------------------
  // Lane stage numbers. Stage 0 is the issue cycle; the RAM read address is
  // presented there and the corrected, bypassed row leaves cs_ctxmem at the end
  // of the merge stage.
  // ---------------------------------------------------------------------------

  localparam int unsigned S_MERGE = 3;
  localparam int unsigned S_COEF = 4;       // first cs_rate stage
  localparam int unsigned S_LOOP = 6;       // rate loop entry
  localparam int unsigned S_LOOP_LAST = 9;  // r' leaves this stage
  localparam int unsigned S_VINC = 10;      // first cs_pacer stage
  localparam int unsigned S_VHOME = 12;
  localparam int unsigned S_FHOME = 13;
  localparam int unsigned S_DHOME = 17;     // deadline clamp
  localparam int unsigned S_RSP = 18;       // send_rsp register
  localparam int unsigned S_WB_SEND = 13;   // sender row written in this stage
  localparam int unsigned S_WB_FLOW = 18;   // flow row written in this stage
  localparam int unsigned S_FWD_SEND = S_WB_SEND - S_MERGE;
  localparam int unsigned S_FWD_FLOW = S_WB_FLOW - S_MERGE;
  localparam int unsigned I_S = 3;

  localparam int unsigned R_MERGE = 3;
  localparam int unsigned R_EST = 4;        // first cs_rxest stage
  localparam int unsigned R_WB = 14;
  localparam int unsigned R_FWD = R_WB - R_MERGE;
  localparam int unsigned I_R = 6;

  localparam int unsigned E_LATENCY = 10;   // egress_obs accepted to egress_rsp
  localparam int unsigned MARK_LAG = 2;

  // ---------------------------------------------------------------------------
  // Forwarding views. Position p holds the row of the operation that is p
  // stages past issue, as it stands after every home stage below p. Positions
  // past the write-back stage come from the retired-row history of cs_ctxmem.
  // ---------------------------------------------------------------------------

  localparam int unsigned S_VIEW_LO = S_COEF + 1;                 // 5
  localparam int unsigned S_VIEW_HI = S_WB_SEND + S_FWD_SEND;     // 23
  localparam int unsigned F_VIEW_LO = S_FHOME + 1;                // 14
  localparam int unsigned F_VIEW_HI = S_WB_FLOW + S_FWD_FLOW;     // 33
  localparam int unsigned R_VIEW_LO = R_EST + 1;
  localparam int unsigned R_VIEW_HI = R_WB + R_FWD;

  // What cs_ctxmem found while reading the rows of one operation
  typedef struct packed {
    logic send_sbe;     // corrected single-bit error in the sender row
    logic send_dbe;     // double-bit error in the sender row
    logic send_poison;  // sender row replaced by the poisoned row
    logic cfg_lost;     // both configuration copies uncorrectable: row closed
    logic flow_sbe;
    logic flow_dbe;
    logic flow_lost;    // flow row repaired after an uncorrectable word
  } cs_s_mem_t;

  typedef struct packed {
    logic recv_sbe;
    logic recv_dbe;
    logic recv_reset;   // receiver row replaced by a fresh estimator
  } cs_r_mem_t;

  // S-lane operation as cs_rate hands it to cs_pacer (stage 10)
  typedef struct packed {
    cs_s_issue_t           issue;
    cs_srow_t              srow;
    cs_frow_t              frow;
    cs_s_mem_t             mem;
    logic [S_FWD_SEND:1]   match_send;
    logic [S_FWD_FLOW:1]   match_flow;
    logic [RATE_W-1:0]     r_in;        // rate before this operation's step
    logic [RATE_NS_W-1:0]  rate_ns;     // r_in in bytes per ns
    logic [SEND_DT_W-1:0]  dt_clipped;  // min(dt_send, 2^40 - 1)
    // Copies for the products of cs_pacer, so that each register bit drives
    // a few dozen partial products at most
    logic [RATE_NS_COPIES-1:0][RATE_NS_W-1:0] rate_ns_copy;
    logic [SEND_DT_W-1:0]  dt_clipped_copy;
    logic [T_W-1:0]        dt_send;     // elapsed(t, t_send) with t_send at stage 4
    logic                  advance;     // V advances (open, seeded, pacing send)
    logic                  stepped;     // a control step ran
    logic                  seeded_now;  // this operation seeded the row
    logic [ECN_W-1:0]      first_hop_mark;
    cs_status_e            status;      // status so far (closed, range)
    cs_cause_e             cause;       // error to report, ERR_NONE if none
  } cs_s_op_t;

  // ---------------------------------------------------------------------------
  // Lane-to-control records
  // ---------------------------------------------------------------------------

  typedef struct packed {
    cs_cause_e         cause;
    cs_source_e        source;
    logic [FLOW_W-1:0] index;
    logic [T_W-1:0]    t_ns;
  } cs_err_t;

  typedef struct packed {
    cs_cmd_status_e    status;
    logic [RATE_W-1:0] r;
    logic [ECE_W-1:0]  tx_ece;
    cs_regime_e        regime;
    logic [T_W-1:0]    age_fb;
    logic [T_W-1:0]    age_loc;
    logic [T_W-1:0]    age_cap;
    logic [T_W-1:0]    age_ctrl;
  } cs_s_done_t;

  typedef struct packed {
    cs_cmd_status_e   status;
    logic [ECE_W-1:0] rx_ece;
  } cs_r_done_t;

  // ---------------------------------------------------------------------------
  // Shared arithmetic
  // ---------------------------------------------------------------------------

  // Saturating elapsed time, never wraps when two streams interleave
  function automatic logic [T_W-1:0] cs_elapsed(input logic [T_W-1:0] t_now,
                                                input logic [T_W-1:0] t_then);
    return (t_now >= t_then) ? t_now - t_then : '0;
  endfunction

  // A stamp reads as old once the counter is half its range past it
  function automatic logic cs_stamp_old(input logic [STAMP_W-1:0] stamp_now,
                                        input logic [STAMP_W-1:0] stamp,
                                        input int unsigned width);
    logic [STAMP_W-1:0] age;
    age = stamp_now - stamp;
    return age[width-1];
  endfunction

  function automatic logic [STAMP_W-1:0] cs_stamp_next(input logic [STAMP_W-1:0] stamp,
                                                       input int unsigned width);
    logic [STAMP_W-1:0] mask;
    mask = STAMP_W'((64'd1 << width) - 1);
    return (stamp + 1'b1) & mask;
  endfunction

  // digit * value as a sum word and a carry word. The eight rows are reduced
  // by three-input adders in four levels, with no carry chain. The two words
  // add up to the product exactly, so neither reaches past the product's
  // width, and a narrower value can take the low bits of both.
  localparam int unsigned CSA_DIGIT_W = 8;
  localparam int unsigned CSA_VALUE_W = WIN_W;
  localparam int unsigned CSA_W = CSA_DIGIT_W + CSA_VALUE_W;

  typedef logic [1:0][CSA_W-1:0] cs_csa_t;

  function automatic cs_csa_t cs_add3(input logic [CSA_W-1:0] x, input logic [CSA_W-1:0] y,
                                      input logic [CSA_W-1:0] z);
    return {((x & y) | (x & z) | (y & z)) << 1, x ^ y ^ z};
  endfunction

  function automatic cs_csa_t cs_carry_save(input logic [CSA_DIGIT_W-1:0] digit,
                                            input logic [CSA_VALUE_W-1:0] value);
    logic [CSA_W-1:0] row[CSA_DIGIT_W];
    cs_csa_t a;
    cs_csa_t b;
    cs_csa_t c;
    cs_csa_t d;
    for (int i = 0; i < CSA_DIGIT_W; i++) begin
      row[i] = digit[i] ? CSA_W'(value) << i : '0;
    end
    a = cs_add3(row[0], row[1], row[2]);
    b = cs_add3(row[3], row[4], row[5]);
    c = cs_add3(a[0], a[1], b[0]);
    d = cs_add3(b[1], row[6], row[7]);
    a = cs_add3(c[0], c[1], d[0]);
    return cs_add3(a[0], a[1], d[1]);
  endfunction

  // Quarter-log2 mantissas, round(2^14 * 2^(k/4))
  localparam logic [14:0] CAP_MANT[4] = '{15'd16384, 15'd19484, 15'd23170, 15'd27554};

  // Static checks of the row layouts
  localparam bit ROWS_OK = ($bits(cs_scfg_t) == WORD_W) && ($bits(cs_ssig_t) == WORD_W)
      && ($bits(cs_srow_t) == SROW_W) && ($bits(cs_fbind_t) == WORD_W)
      && ($bits(cs_frow_t) == FROW_W) && ($bits(cs_rstate_t) == WORD_W)
      && ($bits(cs_rrow_t) == RROW_W);

  // ---------------------------------------------------------------------------
  // Time compares and sums for the event queues
  // ---------------------------------------------------------------------------

  // Synthesis maps a 64-bit compare or sum written with an operator to a
  // chain of full adders, about 1.7 ns at the slow corner. These two are
  // written as bitwise logic with a prefix tree, six levels deep, so that
  // they stay short after mapping.

  // a < b on 64-bit times
  function automatic logic cs_t_less(input logic [T_W-1:0] a, input logic [T_W-1:0] b);
    logic [T_W-1:0] less;
    logic [T_W-1:0] equal;
    less  = ~a & b;
    equal = ~(a ^ b);
    for (int span = 1; span < T_W; span = 2 * span) begin
      for (int i = 0; i + span < T_W; i += 2 * span) begin
        less[i]  = less[i+span] | (equal[i+span] & less[i]);
        equal[i] = equal[i+span] & equal[i];
      end
    end
    return less[0];
  endfunction

  // t + spacing with its carry out, from a Sklansky prefix tree. As a hold
  // threshold it stands for min(t + spacing, 2^64 - 1), and the carry is kept
  // instead of a saturating select, because the carry comes last.
  function automatic logic [T_W:0] cs_t_add(input logic [T_W-1:0] t,
                                            input logic [T_W-1:0] spacing);
    logic [T_W-1:0] generate_bits;
    logic [T_W-1:0] propagate_bits;
    logic [T_W-1:0] group_generate;
    logic [T_W-1:0] group_propagate;
    generate_bits   = t & spacing;
    propagate_bits  = t ^ spacing;
    group_generate  = generate_bits;
    group_propagate = propagate_bits;
    for (int span = 1; span < T_W; span = 2 * span) begin
      for (int i = 0; i < T_W; i++) begin
        if ((i / span) % 2 == 1) begin
          group_generate[i] = group_generate[i]
              | (group_propagate[i] & group_generate[(i/span)*span-1]);
          group_propagate[i] = group_propagate[i] & group_propagate[(i/span)*span-1];
        end
      end
    end
    return {group_generate[T_W-1], propagate_bits ^ {group_generate[T_W-2:0], 1'b0}};
  endfunction

  // t at or above the threshold min(sum, 2^64 - 1) of a cs_t_add result
  function automatic logic cs_t_reached(input logic [T_W-1:0] t, input logic [T_W:0] threshold);
    return threshold[T_W] ? (&t) : !cs_t_less(t, threshold[T_W-1:0]);
  endfunction

endpackage
