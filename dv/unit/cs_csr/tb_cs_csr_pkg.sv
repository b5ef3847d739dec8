// Register map and expected values for the cs_csr unit test
package tb_cs_csr_pkg;
  import cs_pkg::*;

  // Offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h004;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h00C;
  localparam logic [11:0] REG_MARK_EN = 12'h010;
  localparam logic [11:0] REG_STAMP_EN = 12'h014;
  localparam logic [11:0] REG_CMD_ARG0 = 12'h020;
  localparam logic [11:0] REG_CMD_ARG1 = 12'h024;
  localparam logic [11:0] REG_CMD_RATE_LO = 12'h028;
  localparam logic [11:0] REG_CMD_RATE_HI = 12'h02C;
  localparam logic [11:0] REG_CMD = 12'h030;
  localparam logic [11:0] REG_CMD_STATUS = 12'h034;
  localparam logic [11:0] REG_RES_R_LO = 12'h040;
  localparam logic [11:0] REG_RES_R_HI = 12'h044;
  localparam logic [11:0] REG_RES_ECE = 12'h048;
  localparam logic [11:0] REG_RES_AGE_FB_LO = 12'h04C;
  localparam logic [11:0] REG_ERR_INFO = 12'h070;
  localparam logic [11:0] REG_ERR_INDEX = 12'h074;
  localparam logic [11:0] REG_ERR_T_LO = 12'h078;
  localparam logic [11:0] REG_ERR_T_HI = 12'h07C;
  localparam logic [11:0] REG_LOG_DROPPED = 12'h080;
  localparam logic [11:0] REG_LOG_LEVEL = 12'h084;
  localparam logic [11:0] REG_SBE_SEND = 12'h090;
  localparam logic [11:0] REG_DBE_SEND = 12'h09C;
  localparam logic [11:0] REG_HOLD_S = 12'h0A8;
  localparam logic [11:0] REG_HOLD_R = 12'h0AC;
  localparam logic [11:0] REG_HOLD_E = 12'h0B0;
  localparam logic [11:0] REG_STAGED = 12'h200;
  localparam logic [11:0] REG_ACTIVE = 12'h300;
  localparam logic [11:0] REG_ERR_COUNT = 12'h400;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Mapped addresses and their access
  typedef enum int {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WO
  } access_e;

  function automatic access_e access_of(logic [11:0] offset);
    /* verilator no_inline_task */
    if (offset[1:0] != 2'b00) return access_of({offset[11:2], 2'b00});
    case (offset)
      12'h000, 12'h004, 12'h034: return ACCESS_RO;
      12'h008: return ACCESS_W1C;
      12'h00C, 12'h010, 12'h014, 12'h020, 12'h024, 12'h028, 12'h02C: return ACCESS_RW;
      12'h030: return ACCESS_WO;
      default: ;
    endcase
    if (offset >= 12'h040 && offset <= 12'h068) return ACCESS_RO;
    if (offset >= 12'h070 && offset <= 12'h084) return ACCESS_RO;
    if (offset >= 12'h090 && offset <= 12'h0B0) return ACCESS_RO;
    if (offset >= 12'h200 && offset <= 12'h27C) return ACCESS_RW;
    if (offset >= 12'h300 && offset <= 12'h37C) return ACCESS_RO;
    if (offset >= 12'h400 && offset <= 12'h57C) return ACCESS_RO;
    return ACCESS_NONE;
  endfunction

  // Writable bits of the plain read-write registers
  function automatic logic [31:0] rw_mask(logic [11:0] offset);
    /* verilator no_inline_task */
    case (offset)
      12'h00C: return 32'h0000_0007;
      12'h010, 12'h014: return 32'h0000_00FF;
      12'h020: return 32'h0037_0FFF;
      12'h024: return 32'h0000_3FFF;
      12'h028: return 32'hFFFF_FFFF;
      12'h02C: return 32'h0000_003F;
      default: return 32'h0;
    endcase
  endfunction

  // Parameter layout: word, low bit and width of every field
  localparam int NUM_FIELDS = 22;
  localparam int FIELD_WORD[NUM_FIELDS] = '{
      0,
      0,
      0,
      1,
      2,
      4,
      6,
      8,
      10,
      12,
      14,
      16,
      18,
      20,
      22,
      23,
      24,
      26,
      27,
      28,
      29,
      31
  };
  localparam int FIELD_LSB[NUM_FIELDS] = '{
      0,
      8,
      16,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0
  };
  localparam int FIELD_WIDTH[NUM_FIELDS] = '{
      4,
      4,
      3,
      20,
      33,
      33,
      33,
      38,
      38,
      38,
      38,
      38,
      36,
      36,
      32,
      32,
      36,
      32,
      32,
      8,
      36,
      16
  };

  function automatic logic [63:0] get_field(cs_param_t set, int field);
    /* verilator no_inline_task */
    case (field)
      0: return 64'(set.q_shift);
      1: return 64'(set.m_shift);
      2: return 64'(set.gap_shift);
      3: return 64'(set.b_target);
      4: return 64'(set.w_init);
      5: return 64'(set.w_min);
      6: return 64'(set.w_max);
      7: return 64'(set.a_def);
      8: return 64'(set.r_min_def);
      9: return 64'(set.r_seed);
      10: return 64'(set.r_max);
      11: return 64'(set.r_min_ceil);
      12: return 64'(set.t_ss);
      13: return 64'(set.t_probe);
      14: return 64'(set.ctrl_interval);
      15: return 64'(set.idle_cap);
      16: return 64'(set.fb_floor);
      17: return 64'(set.bucket);
      18: return 64'(set.fold_spacing);
      19: return 64'(set.est_pkts);
      20: return 64'(set.est_stale);
      default: return 64'(set.mtu);
    endcase
  endfunction

  function automatic void set_field(ref cs_param_t set, input int field, input logic [63:0] value);
    /* verilator no_inline_task */
    case (field)
      0: set.q_shift = value[3:0];
      1: set.m_shift = value[3:0];
      2: set.gap_shift = value[2:0];
      3: set.b_target = value[19:0];
      4: set.w_init = value[32:0];
      5: set.w_min = value[32:0];
      6: set.w_max = value[32:0];
      7: set.a_def = value[37:0];
      8: set.r_min_def = value[37:0];
      9: set.r_seed = value[37:0];
      10: set.r_max = value[37:0];
      11: set.r_min_ceil = value[37:0];
      12: set.t_ss = value[35:0];
      13: set.t_probe = value[35:0];
      14: set.ctrl_interval = value[31:0];
      15: set.idle_cap = value[31:0];
      16: set.fb_floor = value[35:0];
      17: set.bucket = value[31:0];
      18: set.fold_spacing = value[31:0];
      19: set.est_pkts = value[7:0];
      20: set.est_stale = value[35:0];
      default: set.mtu = value[15:0];
    endcase
  endfunction

  function automatic logic [63:0] width_mask(int width);
    return (width >= 64) ? '1 : ((64'd1 << width) - 1);
  endfunction

  function automatic logic [31:0] param_word(cs_param_t set, int index);
    /* verilator no_inline_task */
    logic [31:0] word = '0;
    for (int field = 0; field < NUM_FIELDS; field++) begin
      logic [63:0] value = get_field(set, field);
      if (FIELD_WIDTH[field] > 32) begin
        if (FIELD_WORD[field] == index) word = value[31:0];
        if (FIELD_WORD[field] + 1 == index) word = value[63:32];
      end else if (FIELD_WORD[field] == index) begin
        word |= 32'(value << FIELD_LSB[field]);
      end
    end
    return word;
  endfunction

  function automatic logic [31:0] param_mask(int index);
    /* verilator no_inline_task */
    cs_param_t ones;
    for (int field = 0; field < NUM_FIELDS; field++) set_field(ones, field, '1);
    return param_word(ones, index);
  endfunction

  // Relations of PARAM_LOAD, bit i for CMD_STATUS bit 16 + i
  function automatic logic [15:0] violations(cs_param_t set);
    /* verilator no_inline_task */
    logic [ 15:0] bits = '0;
    logic [127:0] horizon = (128'(set.w_init) << set.gap_shift) * 128'(set.r_min_def);
    logic [127:0] service = 128'(set.mtu) * 128'd1000000000;
    logic [127:0] target = 128'(set.b_target) * 128'd1000000000;
    logic [127:0] ceiling = 128'(set.w_max) * 128'(set.r_min_def);
    bits[0] = !(horizon > service);
    bits[1] = !(target <= ceiling);
    bits[2] = !(set.ctrl_interval < set.bucket && set.bucket < set.idle_cap);
    bits[3] = !(set.r_min_def <= set.r_seed);
    bits[4] = !(set.r_min_ceil < set.r_max);
    bits[5] = !(set.r_min_def <= set.r_min_ceil);
    bits[6] = !(set.r_min_def <= set.r_max);
    bits[8] = !(set.q_shift <= 8);
    bits[9] = !(set.ctrl_interval >= 1000000);
    bits[10] = !(set.w_min <= set.w_init && set.w_init <= set.w_max
                 && 64'(set.w_max) <= 64'd1 << 32 && set.w_min >= 1);
    bits[11] = !(set.r_min_def >= 1 && 64'(set.r_max) <= 64'd1 << 37);
    bits[12] = !(set.m_shift >= 5 && set.m_shift <= 13);
    bits[13] = !(64'(set.t_ss) >= 64'd1 << 18 && 64'(set.t_probe) >= 64'd1 << 18);
    bits[14] = !(set.est_pkts >= 1 && set.fold_spacing >= 1 && set.b_target >= 1);
    return bits;
  endfunction

  // Derived constants of a set that passes
  function automatic cs_derived_t derived_of(cs_param_t set);
    /* verilator no_inline_task */
    cs_derived_t derived;
    longint unsigned inv_ss = (64'd1 << 50) / 64'(set.t_ss);
    longint unsigned inv_probe = (64'd1 << 50) / 64'(set.t_probe);
    derived.inv_ss = (inv_ss > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(inv_ss);
    derived.inv_probe = (inv_probe > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(inv_probe);
    derived.k_stale = 56'(64'd4 * 64'(set.b_target) * 64'd1000000000);
    return derived;
  endfunction

  function automatic logic [63:0] random_range64(logic [63:0] low, logic [63:0] high);
    /* verilator no_inline_task */
    logic [63:0] span = high - low + 1;
    logic [63:0] value = {$urandom(), $urandom()};
    return (span == 0) ? value : low + value % span;
  endfunction

  // A set built to pass every relation. Callers may break it afterwards.
  function automatic cs_param_t random_valid_set();
    /* verilator no_inline_task */
    cs_param_t set;
    logic [127:0] needed;
    logic [63:0] horizon;
    logic [63:0] ceiling;
    set.q_shift = 4'(random_range64(0, 8));
    set.m_shift = 4'(random_range64(5, 13));
    set.gap_shift = 3'(random_range64(0, 7));
    set.w_min = 33'(random_range64(1, 64'd1 << 24));
    set.w_init = 33'(
        random_range64((64'(set.w_min) > 64'd1 << 20) ? 64'(set.w_min) : 64'd1 << 20, 64'd1 << 30));
    set.w_max = 33'(random_range64(64'(set.w_init), 64'd1 << 32));
    set.mtu = 16'(random_range64(64, 9000));
    horizon = 64'(set.w_init) << set.gap_shift;
    needed = (128'(set.mtu) * 128'd1000000000) / 128'(horizon) + 1;
    set.r_min_def = 38'(random_range64(64'(needed), 64'(needed) + 64'(random_range64(0, 1 << 20))));
    set.r_seed = 38'(random_range64(64'(set.r_min_def), 64'd1 << 36));
    set.r_min_ceil = 38'(random_range64(64'(set.r_min_def), (64'd1 << 37) - 1));
    set.r_max = 38'(random_range64(64'(set.r_min_ceil) + 1, 64'd1 << 37));
    set.a_def = 38'(random_range64(0, (64'd1 << 38) - 1));
    ceiling = 64'((128'(set.w_max) * 128'(set.r_min_def)) / 128'd1000000000);
    set.b_target = 20'(random_range64(1, (ceiling < 64'hF_FFFF) ? ceiling : 64'hF_FFFF));
    set.t_ss = 36'(random_range64(64'd1 << 18, (64'd1 << 36) - 1));
    set.t_probe = 36'(random_range64(64'd1 << 18, (64'd1 << 36) - 1));
    set.ctrl_interval = 32'(random_range64(1000000, 100000000));
    set.bucket = 32'(random_range64(64'(set.ctrl_interval) + 1, 64'(set.ctrl_interval) * 40));
    set.idle_cap = 32'(random_range64(64'(set.bucket) + 1, 64'hFFFF_FFFF));
    set.fb_floor = 36'(random_range64(0, (64'd1 << 36) - 1));
    set.fold_spacing = 32'(random_range64(1, 64'hFFFF_FFFF));
    set.est_pkts = 8'(random_range64(1, 255));
    set.est_stale = 36'(random_range64(0, (64'd1 << 36) - 1));
    return set;
  endfunction

  // Bus accesses
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } bus_request_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
  } bus_response_t;

  // Error records and the expected log
  typedef struct {
    cs_err_t err;
    int      count;
  } log_entry_t;

  function automatic bit counted_cause(cs_cause_e cause);
    return cause != ERR_NONE && cause != ERR_SBE && int'(cause) < NUM_CAUSE;
  endfunction

  function automatic cs_err_t make_err(cs_cause_e cause, cs_source_e source,
                                       logic [FLOW_W-1:0] index, logic [T_W-1:0] t_ns);
    cs_err_t err;
    err.cause  = cause;
    err.source = source;
    err.index  = index;
    err.t_ns   = t_ns;
    return err;
  endfunction

endpackage
