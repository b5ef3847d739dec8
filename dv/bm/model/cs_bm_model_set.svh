// One configuration set, staged or active, as the registers 0x100 to 0x6FF hold it
class cs_bm_set;

  cs_bm_cfg_t cfg;

  int unsigned t_h;
  int unsigned t_h_n;
  int unsigned hyst_pool;
  int unsigned hyst_input;
  int unsigned headroom_min;
  int unsigned pause_quanta;
  int unsigned refresh_ns;
  bit credit_mode[NUM_INPUT_MAX];
  bit [NUM_PRIO_MAX-1:0] lossless[NUM_INPUT_MAX];
  int unsigned port_quantum[NUM_PORT_MAX];
  int unsigned reserved[NUM_QUEUE_MAX];
  int unsigned headroom[NUM_QUEUE_MAX];
  int unsigned credits[NUM_QUEUE_MAX];
  int unsigned xoff[NUM_QUEUE_MAX];
  int unsigned xon[NUM_QUEUE_MAX];

  function new(cs_bm_cfg_t cfg);
    this.cfg = cfg;
    reset_values();
  endfunction

  function int unsigned buffer_pools();
    return cfg.num_cell - cfg.num_input - cfg.free_delay;
  endfunction

  function void reset_values();
    int unsigned size = buffer_pools();
    t_h = size;
    t_h_n = size / cfg.num_input;
    hyst_pool = 0;
    hyst_input = 0;
    headroom_min = 0;
    pause_quanta = 16'hFFFF;
    refresh_ns = 100_000;
    for (int i = 0; i < NUM_INPUT_MAX; i++) begin
      credit_mode[i] = 0;
      lossless[i] = '0;
    end
    for (int p = 0; p < NUM_PORT_MAX; p++) port_quantum[p] = 6;
    for (int k = 0; k < NUM_QUEUE_MAX; k++) begin
      reserved[k] = 0;
      headroom[k] = 0;
      credits[k] = 0;
      xoff[k] = in_range(k) ? size / cfg.num_input : 0;
      xon[k] = in_range(k) ? size / cfg.num_input / 2 : 0;
    end
  endfunction

  function bit in_range(int unsigned k);
    return k / NUM_PRIO_MAX < cfg.num_input && k % NUM_PRIO_MAX < cfg.num_prio;
  endfunction

  function cs_bm_set copy();
    cs_bm_set other = new(cfg);
    other.t_h = t_h;
    other.t_h_n = t_h_n;
    other.hyst_pool = hyst_pool;
    other.hyst_input = hyst_input;
    other.headroom_min = headroom_min;
    other.pause_quanta = pause_quanta;
    other.refresh_ns = refresh_ns;
    other.credit_mode = credit_mode;
    other.lossless = lossless;
    other.port_quantum = port_quantum;
    other.reserved = reserved;
    other.headroom = headroom;
    other.credits = credits;
    other.xoff = xoff;
    other.xon = xon;
    return other;
  endfunction

  // Offset within the set, 0x100 to 0x6FF; returns 0 where nothing is there
  function bit write(logic [12:0] addr, logic [31:0] data);
    int unsigned k;
    if (addr >= REG_MIN && addr < REG_XON + 13'h100) begin
      k = (addr & 13'hFF) >> 2;
      if (!in_range(k)) return 0;
      case (addr & 13'hF00)
        REG_MIN: reserved[k] = data[13:0];
        REG_HEADROOM: headroom[k] = data[13:0];
        REG_CREDITS: credits[k] = data[13:0];
        REG_XOFF: xoff[k] = data[13:0];
        REG_XON: xon[k] = data[13:0];
        default: return 0;
      endcase
      return 1;
    end
    if (addr >= REG_INPUT_MODE && addr < REG_INPUT_MODE + 4 * NUM_INPUT_MAX) begin
      k = (addr - REG_INPUT_MODE) >> 2;
      if (k >= cfg.num_input) return 0;
      credit_mode[k] = data[0];
      lossless[k] = data[15:8] & NUM_PRIO_MAX'((1 << cfg.num_prio) - 1);
      return 1;
    end
    if (addr >= REG_PORT_QUANTUM && addr < REG_PORT_QUANTUM + 4 * NUM_PORT_MAX) begin
      k = (addr - REG_PORT_QUANTUM) >> 2;
      if (k >= cfg.num_port) return 0;
      port_quantum[k] = data[7:0];
      return 1;
    end
    case (addr)
      REG_T_H: t_h = data[13:0];
      REG_T_H_N: t_h_n = data[13:0];
      REG_HYST_POOL: hyst_pool = data[13:0];
      REG_HYST_INPUT: hyst_input = data[13:0];
      REG_HEADROOM_MIN: headroom_min = data[13:0];
      REG_PAUSE_QUANTA: pause_quanta = data[15:0];
      REG_REFRESH_NS: refresh_ns = data;
      default: return 0;
    endcase
    return 1;
  endfunction

  // Read of an offset within the set; valid is clear outside it
  function logic [31:0] read(logic [12:0] addr, output bit valid);
    int unsigned k;
    valid = 1;
    if (addr >= REG_MIN && addr < REG_XON + 13'h100) begin
      k = (addr & 13'hFF) >> 2;
      if (!in_range(k)) return 0;
      case (addr & 13'hF00)
        REG_MIN: return reserved[k];
        REG_HEADROOM: return headroom[k];
        REG_CREDITS: return credits[k];
        REG_XOFF: return xoff[k];
        REG_XON: return xon[k];
        default: return 0;
      endcase
    end
    if (addr >= REG_INPUT_MODE && addr < REG_INPUT_MODE + 4 * NUM_INPUT_MAX) begin
      k = (addr - REG_INPUT_MODE) >> 2;
      if (k >= cfg.num_input) return 0;
      return {16'd0, lossless[k], 7'd0, credit_mode[k]};
    end
    if (addr >= REG_PORT_QUANTUM && addr < REG_PORT_QUANTUM + 4 * NUM_PORT_MAX) begin
      k = (addr - REG_PORT_QUANTUM) >> 2;
      if (k >= cfg.num_port) return 0;
      return port_quantum[k];
    end
    case (addr)
      REG_T_H: return t_h;
      REG_T_H_N: return t_h_n;
      REG_HYST_POOL: return hyst_pool;
      REG_HYST_INPUT: return hyst_input;
      REG_HEADROOM_MIN: return headroom_min;
      REG_PAUSE_QUANTA: return pause_quanta;
      REG_REFRESH_NS: return refresh_ns;
      default: ;
    endcase
    valid = addr >= 13'h100 && addr < 13'h700;
    return 0;
  endfunction

  // Cells held back from the shared pool by the counted allocations
  function int counted_cells();
    int sum = 0;
    for (int i = 0; i < cfg.num_input; i++)
      for (int p = 0; p < cfg.num_prio; p++) begin
        if (credit_mode[i]) sum += credits[8*i+p];
        else begin
          sum += reserved[8*i+p];
          if (lossless[i][p]) sum += headroom[8*i+p];
        end
      end
    return sum;
  endfunction

  // Shared pool size of this set, negative when the allocations overrun it
  function int shared_size();
    return int'(buffer_pools()) - counted_cells();
  endfunction

  // Whether input i's pool allocation differs from the other set
  function bit input_changed(cs_bm_set other, int unsigned i);
    if (credit_mode[i] != other.credit_mode[i] || lossless[i] != other.lossless[i]) return 1;
    for (int p = 0; p < cfg.num_prio; p++) begin
      int unsigned k = 8 * i + p;
      if (reserved[k] != other.reserved[k] || headroom[k] != other.headroom[k] || credits[k] != other.credits[k])
        return 1;
    end
    return 0;
  endfunction

  // Check bits of CONFIG_APPLY but BUSY, which needs the block's state
  function logic [5:0] static_checks();
    logic [5:0] bits = '0;
    int size = shared_size();
    int unsigned max_cells = (cfg.max_len + CELL_BYTES - 1) / CELL_BYTES;
    if (size < 0) bits[CHECK_POOLS] = 1;
    for (int i = 0; i < cfg.num_input; i++)
      for (int p = 0; p < cfg.num_prio; p++) begin
        int unsigned k = 8 * i + p;
        if (credit_mode[i] && credits[k] < max_cells) bits[CHECK_CREDITS] = 1;
        if (xoff[k] < 1 || xon[k] > xoff[k]) bits[CHECK_XON] = 1;
        if (!credit_mode[i] && lossless[i][p] && headroom[k] < headroom_min)
          bits[CHECK_HEADROOM] = 1;
      end
    if (t_h_n < 1 || hyst_input > t_h_n || hyst_pool > t_h) bits[CHECK_XON] = 1;
    if (int'(t_h) > size || t_h_n > t_h) bits[CHECK_THRESHOLD] = 1;
    return bits;
  endfunction

endclass
