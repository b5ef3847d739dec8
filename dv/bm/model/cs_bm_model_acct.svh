// Occupancy counters with admission, release and the XOFF state they drive
typedef enum {
  ADMIT_RESERVED,
  ADMIT_SHARED,
  ADMIT_HEADROOM,
  ADMIT_CREDIT,
  DROP_LOSSY,
  DROP_HEADROOM,
  DROP_CREDIT
} cs_bm_admit_e;

typedef struct {
  cs_bm_admit_e kind;
  int reserved;
  int rest;
} cs_bm_admission_t;

class cs_bm_acct;

  int occ[NUM_QUEUE_MAX];
  int shr[NUM_QUEUE_MAX];
  int hdr[NUM_QUEUE_MAX];
  int in_shared[NUM_INPUT_MAX];
  int pool;

  bit xoff[NUM_QUEUE_MAX];
  longint unsigned xoff_count[NUM_QUEUE_MAX];
  int hdr_peak[NUM_QUEUE_MAX];
  // How far XOFF_COUNT may stand from xoff_count, because a stall end's
  // release may land on either side of a sop's update
  int xoff_slack[NUM_QUEUE_MAX];

  // Per-input XOFF state changes, kept for the pfc_tx checks, and the
  // inputs whose counters moved since the last evaluation
  bit changed[NUM_INPUT_MAX];
  bit dirty[NUM_INPUT_MAX];
  bit pool_high;
  bit pool_low;

  // Everything that an admission and its evaluation change, as plain values
  typedef struct {
    int occ[NUM_QUEUE_MAX];
    int shr[NUM_QUEUE_MAX];
    int hdr[NUM_QUEUE_MAX];
    int in_shared[NUM_INPUT_MAX];
    int pool;
    bit xoff[NUM_QUEUE_MAX];
    longint unsigned xoff_count[NUM_QUEUE_MAX];
    int hdr_peak[NUM_QUEUE_MAX];
    bit changed[NUM_INPUT_MAX];
    bit dirty[NUM_INPUT_MAX];
    bit pool_high;
    bit pool_low;
  } state_t;

  function new();
    clear();
  endfunction

  function void clear();
    for (int k = 0; k < NUM_QUEUE_MAX; k++) begin
      occ[k] = 0;
      shr[k] = 0;
      hdr[k] = 0;
      xoff[k] = 0;
      xoff_count[k] = 0;
      xoff_slack[k] = 0;
      hdr_peak[k] = 0;
    end
    for (int i = 0; i < NUM_INPUT_MAX; i++) begin
      in_shared[i] = 0;
      changed[i] = 0;
      dirty[i] = 0;
    end
    pool = 0;
    pool_high = 0;
    pool_low = 1;
  endfunction

  function cs_bm_acct copy();
    cs_bm_acct other = new();
    other.occ = occ;
    other.shr = shr;
    other.hdr = hdr;
    other.in_shared = in_shared;
    other.pool = pool;
    other.xoff = xoff;
    other.xoff_count = xoff_count;
    other.xoff_slack = xoff_slack;
    other.hdr_peak = hdr_peak;
    other.changed = changed;
    other.dirty = dirty;
    other.pool_high = pool_high;
    other.pool_low = pool_low;
    return other;
  endfunction

  // A trial undone with restore makes no object, so it leaves the thread's
  // random numbers alone
  function state_t save();
    state_t state;
    state.occ = occ;
    state.shr = shr;
    state.hdr = hdr;
    state.in_shared = in_shared;
    state.pool = pool;
    state.xoff = xoff;
    state.xoff_count = xoff_count;
    state.hdr_peak = hdr_peak;
    state.changed = changed;
    state.dirty = dirty;
    state.pool_high = pool_high;
    state.pool_low = pool_low;
    return state;
  endfunction

  function void restore(state_t state);
    occ = state.occ;
    shr = state.shr;
    hdr = state.hdr;
    in_shared = state.in_shared;
    pool = state.pool;
    xoff = state.xoff;
    xoff_count = state.xoff_count;
    hdr_peak = state.hdr_peak;
    changed = state.changed;
    dirty = state.dirty;
    pool_high = state.pool_high;
    pool_low = state.pool_low;
  endfunction

  function bit same(cs_bm_acct other);
    return occ == other.occ && shr == other.shr && hdr == other.hdr && in_shared == other.in_shared
        && pool == other.pool;
  endfunction

  // Admission of n cells of (i,p), without changing anything
  function cs_bm_admission_t decide(cs_bm_set s, int i, int p, int n);
    cs_bm_admission_t d;
    int k = 8 * i + p;
    int free_reserved;
    d.reserved = 0;
    d.rest = 0;
    if (s.credit_mode[i]) begin
      d.kind = occ[k] + n <= int'(s.credits[k]) ? ADMIT_CREDIT : DROP_CREDIT;
      return d;
    end
    free_reserved = int'(s.reserved[k]) - (occ[k] - shr[k] - hdr[k]);
    if (free_reserved < 0) free_reserved = 0;
    d.reserved = n < free_reserved ? n : free_reserved;
    d.rest = n - d.reserved;
    if (d.rest == 0) d.kind = ADMIT_RESERVED;
    else if (pool + d.rest <= int'(s.t_h) && in_shared[i] + d.rest <= int'(s.t_h_n))
      d.kind = ADMIT_SHARED;
    else if (s.lossless[i][p] && hdr[k] + d.rest <= int'(s.headroom[k])) d.kind = ADMIT_HEADROOM;
    else d.kind = s.lossless[i][p] ? DROP_HEADROOM : DROP_LOSSY;
    return d;
  endfunction

  function bit admitted(cs_bm_admission_t d);
    return d.kind inside {ADMIT_RESERVED, ADMIT_SHARED, ADMIT_HEADROOM, ADMIT_CREDIT};
  endfunction

  // A packet cut at its sop is decided for all n cells but counts only its
  // stored cell, which lands in the reserved pool whenever the decision took
  // a reserved cell, and otherwise where the remainder went
  function void apply(cs_bm_set s, int i, int p, int n, cs_bm_admission_t d,
                      bit cut_at_sop = 0);
    int k = 8 * i + p;
    int cells = cut_at_sop ? 1 : n;
    int rest = cut_at_sop ? int'(d.reserved == 0) : d.rest;
    if (!admitted(d)) return;
    occ[k] += cells;
    case (d.kind)
      ADMIT_SHARED: begin
        shr[k] += rest;
        in_shared[i] += rest;
        pool += rest;
      end
      ADMIT_HEADROOM: hdr[k] += rest;
      default: ;
    endcase
    update_xoff(s, i, p);
  endfunction

  // One cell of (i,p) leaves: headroom first, then shared, then reserved
  function void release_cell(cs_bm_set s, int i, int p);
    int k = 8 * i + p;
    occ[k]--;
    if (hdr[k] > 0) hdr[k]--;
    else if (shr[k] > 0) begin
      shr[k]--;
      in_shared[i]--;
      pool--;
    end
    update_xoff(s, i, p);
  endfunction

  // The XOFF state and the headroom peaks follow the counters as they
  // stand at the end of a cycle, after every admission and release of it
  function void update_xoff(cs_bm_set s, int i, int p);
    dirty[i] = 1;
  endfunction

  // Re-evaluate the priorities a change can reach: every priority of a
  // moved input, or every input when the pool term moved
  function void eval_dirty(cs_bm_set s);
    bit high = pool >= int'(s.t_h);
    bit low = pool <= int'(s.t_h) - int'(s.hyst_pool);
    for (int i = 0; i < s.cfg.num_input; i++)
      if (dirty[i])
        for (int p = 0; p < s.cfg.num_prio; p++)
          if (hdr[8*i+p] > hdr_peak[8*i+p]) hdr_peak[8*i+p] = hdr[8*i+p];
    if (high != pool_high || low != pool_low) eval_all(s);
    else
      for (int i = 0; i < s.cfg.num_input; i++)
        if (dirty[i]) for (int q = 0; q < s.cfg.num_prio; q++) eval_xoff(s, i, q);
    for (int i = 0; i < NUM_INPUT_MAX; i++) dirty[i] = 0;
  endfunction

  function void eval_all(cs_bm_set s);
    pool_high = pool >= int'(s.t_h);
    pool_low = pool <= int'(s.t_h) - int'(s.hyst_pool);
    for (int i = 0; i < s.cfg.num_input; i++)
      for (int p = 0; p < s.cfg.num_prio; p++) eval_xoff(s, i, p);
  endfunction

  function void eval_xoff(cs_bm_set s, int i, int p);
    int k = 8 * i + p;
    bit on;
    bit off;
    if (s.credit_mode[i] || !s.lossless[i][p]) begin
      if (xoff[k]) begin
        xoff[k] = 0;
        changed[i] = 1;
      end
      return;
    end
    on = hdr[k] > 0 || shr[k] >= int'(s.xoff[k]) || in_shared[i] >= int'(s.t_h_n) || pool_high;
    off = hdr[k] == 0 && shr[k] <= int'(s.xon[k])
        && in_shared[i] <= int'(s.t_h_n) - int'(s.hyst_input) && pool_low;
    if (!xoff[k] && on) begin
      xoff[k] = 1;
      xoff_count[k]++;
      changed[i] = 1;
    end else if (xoff[k] && off && !on) begin
      xoff[k] = 0;
      changed[i] = 1;
    end
  endfunction

  function logic [NUM_PRIO_MAX-1:0] xoff_vector(int i);
    logic [NUM_PRIO_MAX-1:0] v;
    for (int p = 0; p < NUM_PRIO_MAX; p++) v[p] = xoff[8*i+p];
    return v;
  endfunction

endclass
