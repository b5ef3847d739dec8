// One cs_bm_csr with its bus driver, a model of the configuration sets and
// the CONFIG_APPLY checks, and the test sequence
module tb_cs_bm_csr_env
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG  = BM_CFG_DEFAULT,
    parameter string      NAME = "default"
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  localparam int NI = CFG.num_input;
  localparam int NP = CFG.num_prio;
  localparam int NPORT = CFG.num_port;
  localparam int POOL_TOTAL = CFG.num_cell - CFG.num_input - CFG.free_delay;
  localparam int MAX_PACKET = (CFG.max_len + 127) / 128;
  localparam int INIT_CYCLES = CFG.free_delay > CFG.num_input + 4 ?
      CFG.free_delay : CFG.num_input + 4;
  localparam int COUNT_MAX = 16383;
  localparam int POLL_LIMIT = 400;
  localparam int RANDOM_ROUNDS = 40;

  // Register offsets, from the register map
  localparam logic [12:0] REG_ID = 13'h000;
  localparam logic [12:0] REG_SIZES = 13'h004;
  localparam logic [12:0] REG_CELLS = 13'h008;
  localparam logic [12:0] REG_STATUS = 13'h00C;
  localparam logic [12:0] REG_INPUT_ENABLE = 13'h018;
  localparam logic [12:0] REG_CMD = 13'h01C;
  localparam logic [12:0] REG_CMD_STATUS = 13'h020;
  localparam logic [12:0] REG_SHARED_SIZE = 13'h024;
  localparam logic [12:0] REG_T_H = 13'h100;
  localparam logic [12:0] REG_T_H_N = 13'h104;
  localparam logic [12:0] REG_HYST_POOL = 13'h108;
  localparam logic [12:0] REG_HYST_INPUT = 13'h10C;
  localparam logic [12:0] REG_HEADROOM_MIN = 13'h110;
  localparam logic [12:0] REG_PAUSE_QUANTA = 13'h114;
  localparam logic [12:0] REG_REFRESH_NS = 13'h118;
  localparam logic [12:0] REG_INPUT_MODE = 13'h120;
  localparam logic [12:0] REG_PORT_QUANTUM = 13'h140;
  localparam logic [12:0] ACTIVE_OFFSET = 13'h800;

  // Tables of the staged set, base offset 0x200 + 0x100 * table
  localparam int TABLE_MIN = 0;
  localparam int TABLE_HEADROOM = 1;
  localparam int TABLE_CREDITS = 2;
  localparam int TABLE_XOFF = 3;
  localparam int TABLE_XON = 4;
  localparam int NUM_TABLE = 5;

  // Check bits, CMD_STATUS[21:16]
  localparam int BIT_POOLS = 0;
  localparam int BIT_CREDITS = 1;
  localparam int BIT_XON = 2;
  localparam int BIT_HEADROOM = 3;
  localparam int BIT_THRESHOLD = 4;
  localparam int BIT_BUSY = 5;
  localparam int STATUS_BAD_CMD = 7;

  typedef struct {
    int table_value[NUM_TABLE][8][8];
    bit credit_mode[8];
    bit lossless[8][8];
    int t_h;
    int t_h_n;
    int hyst_pool;
    int hyst_input;
    int headroom_min;
    int pause_quanta;
    longint refresh_ns;
    int quantum[8];
    int shared_size;
  } model_set_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                                      rst_n;
  logic                                                      awvalid;
  logic                                                      awready;
  logic                [             12:0]                   awaddr;
  logic                                                      wvalid;
  logic                                                      wready;
  logic                [             31:0]                   wdata;
  logic                [              3:0]                   wstrb;
  logic                                                      bvalid;
  logic                                                      bready;
  logic                [              1:0]                   bresp;
  logic                                                      arvalid;
  logic                                                      arready;
  logic                [             12:0]                   araddr;
  logic                                                      rvalid;
  logic                                                      rready;
  logic                [             31:0]                   rdata;
  logic                [              1:0]                   rresp;
  logic                                                      irq;
  logic                                                      soft_reset;
  logic                                                      init_done;
  cs_bm_conf_t                                               conf;
  logic                [NUM_INPUT_MAX-1:0]                   input_enable;
  logic                [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0] xoff;
  cs_bm_occ_t                                                occ;
  cs_bm_queue_status_t                                       queue_status;
  logic                                                      in_event_valid;
  cs_bm_in_event_t                                           in_event;
  logic                [              2:0]                   err_valid;
  cs_bm_err_t          [              2:0]                   err;
  logic                                                      free_sbe;
  logic                [              1:0]                   queue_sbe;

  cs_bm_csr #(
      .CFG   (CFG),
      .AXI_AW(13)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .s_axi_awvalid_i    (awvalid),
      .s_axi_awready_o    (awready),
      .s_axi_awaddr_i     (awaddr),
      .s_axi_wvalid_i     (wvalid),
      .s_axi_wready_o     (wready),
      .s_axi_wdata_i      (wdata),
      .s_axi_wstrb_i      (wstrb),
      .s_axi_bvalid_o     (bvalid),
      .s_axi_bready_i     (bready),
      .s_axi_bresp_o      (bresp),
      .s_axi_arvalid_i    (arvalid),
      .s_axi_arready_o    (arready),
      .s_axi_araddr_i     (araddr),
      .s_axi_rvalid_o     (rvalid),
      .s_axi_rready_i     (rready),
      .s_axi_rdata_o      (rdata),
      .s_axi_rresp_o      (rresp),
      .irq_o              (irq),
      .soft_reset_o       (soft_reset),
      .init_done_o        (init_done),
      .conf_o             (conf),
      .input_enable_o     (input_enable),
      .xoff_i             (xoff),
      .occ_i              (occ),
      .queue_status_i     (queue_status),
      .in_event_valid_i   (in_event_valid),
      .in_event_i         (in_event),
      .ingress_err_valid_i(err_valid[0]),
      .ingress_err_i      (err[0]),
      .free_err_valid_i   (err_valid[1]),
      .free_err_i         (err[1]),
      .free_sbe_i         (free_sbe),
      .queue_err_valid_i  (err_valid[2]),
      .queue_err_i        (err[2]),
      .queue_sbe_i        (queue_sbe)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int errors = 0;
  int applies = 0;

  task automatic check(input string what, input longint value, input longint expected);
    if (value != expected) begin
      errors++;
      $error("%s: %s is 0x%0h, expected 0x%0h", NAME, what, value, expected);
    end
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver. Tasks start and end just after a falling edge.
  // ---------------------------------------------------------------------------

  task automatic write_reg(input logic [12:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    bit address_taken = 1'b0;
    bit data_taken = 1'b0;
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = $urandom_range(0, 3) != 0;
    wdata   = data;
    wstrb   = strb;
    while (!(address_taken && data_taken)) begin
      @(posedge clk_i);
      if (awvalid && awready) begin
        address_taken = 1'b1;
      end
      if (wvalid && wready) begin
        data_taken = 1'b1;
      end
      @(negedge clk_i);
      awvalid = !address_taken;
      wvalid  = !data_taken;
    end
    bready = $urandom_range(0, 1);
    do begin
      @(posedge clk_i);
      if (bvalid && bready) begin
        break;
      end
      @(negedge clk_i);
      bready = 1'b1;
    end while (1);
    check($sformatf("BRESP of 0x%03h", addr), bresp, 0);
    @(negedge clk_i);
    bready = 1'b0;
  endtask

  task automatic read_reg(input logic [12:0] addr, output logic [31:0] data);
    arvalid = 1'b1;
    araddr  = addr;
    do @(posedge clk_i); while (!arready);
    @(negedge clk_i);
    arvalid = 1'b0;
    rready  = 1'b1;
    do @(posedge clk_i); while (!rvalid);
    data = rdata;
    check($sformatf("RRESP of 0x%03h", addr), rresp, 0);
    @(negedge clk_i);
    rready = 1'b0;
  endtask

  task automatic expect_reg(input logic [12:0] addr, input longint expected, input string what);
    logic [31:0] value;
    read_reg(addr, value);
    check($sformatf("%s (0x%04h)", what, addr), value, expected);
  endtask

  // ---------------------------------------------------------------------------
  // Model of the sets
  // ---------------------------------------------------------------------------

  model_set_t staged;
  model_set_t active;
  int         occupancy[8] [8];
  int         pool_use;
  bit         enabled  [8];

  function automatic model_set_t reset_set();
    model_set_t set;
    for (int t = 0; t < NUM_TABLE; t++) begin
      for (int i = 0; i < 8; i++) begin
        for (int p = 0; p < 8; p++) begin
          set.table_value[t][i][p] = 0;
        end
      end
    end
    for (int i = 0; i < 8; i++) begin
      set.credit_mode[i] = 1'b0;
      set.quantum[i] = i < NPORT ? 6 : 0;
      for (int p = 0; p < 8; p++) begin
        set.lossless[i][p] = 1'b0;
        if (i < NI && p < NP) begin
          set.table_value[TABLE_XOFF][i][p] = POOL_TOTAL / NI;
          set.table_value[TABLE_XON][i][p]  = POOL_TOTAL / NI / 2;
        end
      end
    end
    set.t_h          = POOL_TOTAL;
    set.t_h_n        = POOL_TOTAL / NI;
    set.hyst_pool    = 0;
    set.hyst_input   = 0;
    set.headroom_min = 0;
    set.pause_quanta = 'hFFFF;
    set.refresh_ns   = 100000;
    set.shared_size  = POOL_TOTAL;
    return set;
  endfunction

  function automatic logic [12:0] table_offset(int table_index, int i, int p);
    return 13'(32'h200 + 32'h100 * table_index + 4 * (8 * i + p));
  endfunction

  // Stage one value, in the model and in the block
  task automatic stage_table(int table_index, int i, int p, int value);
    write_reg(table_offset(table_index, i, p), 32'(value));
    if (i < NI && p < NP) begin
      staged.table_value[table_index][i][p] = value & COUNT_MAX;
    end
  endtask

  task automatic stage_mode(int i, bit credit, logic [7:0] lossless);
    write_reg(REG_INPUT_MODE + 13'(4 * i), {16'd0, lossless, 7'd0, credit});
    if (i < NI) begin
      staged.credit_mode[i] = credit;
      for (int p = 0; p < 8; p++) begin
        staged.lossless[i][p] = p < NP ? lossless[p] : 1'b0;
      end
    end
  endtask

  task automatic stage_scalar(logic [12:0] addr, int value);
    write_reg(addr, 32'(value));
    case (addr)
      REG_T_H:          staged.t_h = value & COUNT_MAX;
      REG_T_H_N:        staged.t_h_n = value & COUNT_MAX;
      REG_HYST_POOL:    staged.hyst_pool = value & COUNT_MAX;
      REG_HYST_INPUT:   staged.hyst_input = value & COUNT_MAX;
      REG_HEADROOM_MIN: staged.headroom_min = value & COUNT_MAX;
      REG_PAUSE_QUANTA: staged.pause_quanta = value & 'hFFFF;
      default:          staged.refresh_ns = longint'(unsigned'(value));
    endcase
  endtask

  task automatic set_enables(bit [7:0] mask);
    write_reg(REG_INPUT_ENABLE, {24'd0, mask});
    for (int i = 0; i < 8; i++) begin
      enabled[i] = i < NI ? mask[i] : 1'b0;
    end
  endtask

  // Occupancy as the accounting would show it, driven between falling edges
  task automatic set_occupancy(int i, int p, int cells);
    occupancy[i][p] = cells;
    occ.occupancy[i][p] = COUNT_W'(cells);
  endtask

  task automatic set_pool_use(int cells);
    pool_use = cells;
    occ.pool_use = COUNT_W'(cells);
  endtask

  // The sum of the counted pools
  function automatic int pool_sum(model_set_t set);
    int sum = 0;
    for (int i = 0; i < NI; i++) begin
      for (int p = 0; p < NP; p++) begin
        if (set.credit_mode[i]) begin
          sum += set.table_value[TABLE_CREDITS][i][p];
        end else begin
          sum += set.table_value[TABLE_MIN][i][p];
          if (set.lossless[i][p]) begin
            sum += set.table_value[TABLE_HEADROOM][i][p];
          end
        end
      end
    end
    return sum;
  endfunction

  function automatic bit input_changes(int i);
    if (staged.credit_mode[i] != active.credit_mode[i]) begin
      return 1'b1;
    end
    for (int p = 0; p < NP; p++) begin
      if (staged.lossless[i][p] != active.lossless[i][p]) begin
        return 1'b1;
      end
      for (int t = TABLE_MIN; t <= TABLE_CREDITS; t++) begin
        if (staged.table_value[t][i][p] != active.table_value[t][i][p]) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Expected CMD_STATUS[21:16] of a CONFIG_APPLY of the staged set now
  function automatic bit [5:0] expected_checks();
    bit [5:0] checks = '0;
    int sum = pool_sum(staged);
    int shared = POOL_TOTAL - sum;
    checks[BIT_POOLS] = sum > POOL_TOTAL;
    for (int i = 0; i < NI; i++) begin
      bit holding = enabled[i];
      for (int p = 0; p < NP; p++) begin
        int xoff_level = staged.table_value[TABLE_XOFF][i][p];
        if (staged.credit_mode[i] && staged.table_value[TABLE_CREDITS][i][p] < MAX_PACKET) begin
          checks[BIT_CREDITS] = 1'b1;
        end
        if (xoff_level < 1 || staged.table_value[TABLE_XON][i][p] > xoff_level) begin
          checks[BIT_XON] = 1'b1;
        end
        if (!staged.credit_mode[i] && staged.lossless[i][p]
            && staged.table_value[TABLE_HEADROOM][i][p] < staged.headroom_min) begin
          checks[BIT_HEADROOM] = 1'b1;
        end
        holding = holding || occupancy[i][p] != 0;
      end
      if (input_changes(i) && holding) begin
        checks[BIT_BUSY] = 1'b1;
      end
    end
    if (staged.t_h_n < 1 || staged.hyst_input > staged.t_h_n || staged.hyst_pool > staged.t_h) begin
      checks[BIT_XON] = 1'b1;
    end
    if (staged.t_h > shared || staged.t_h_n > staged.t_h) begin
      checks[BIT_THRESHOLD] = 1'b1;
    end
    if (pool_use > shared) begin
      checks[BIT_BUSY] = 1'b1;
    end
    return checks;
  endfunction

  function automatic int status_code(bit [5:0] checks);
    for (int b = 0; b < 6; b++) begin
      if (checks[b]) begin
        return b + 1;
      end
    end
    return 0;
  endfunction

  // Every register of a set, against the model
  task automatic compare_set(input bit read_active, input model_set_t set, input string what);
    logic [12:0] base = read_active ? ACTIVE_OFFSET : '0;
    expect_reg(base + REG_T_H, set.t_h, {what, " T_H"});
    expect_reg(base + REG_T_H_N, set.t_h_n, {what, " T_H_N"});
    expect_reg(base + REG_HYST_POOL, set.hyst_pool, {what, " HYST_POOL"});
    expect_reg(base + REG_HYST_INPUT, set.hyst_input, {what, " HYST_INPUT"});
    expect_reg(base + REG_HEADROOM_MIN, set.headroom_min, {what, " HEADROOM_MIN"});
    expect_reg(base + REG_PAUSE_QUANTA, set.pause_quanta, {what, " PAUSE_QUANTA"});
    expect_reg(base + REG_REFRESH_NS, set.refresh_ns, {what, " REFRESH_NS"});
    expect_reg(base + 13'h11C, 0, {what, " unlisted word"});
    for (int i = 0; i < 8; i++) begin
      logic [7:0] lossless;
      for (int p = 0; p < 8; p++) begin
        lossless[p] = set.lossless[i][p];
      end
      expect_reg(base + REG_INPUT_MODE + 13'(4 * i), {16'd0, lossless, 7'd0, set.credit_mode[i]},
                 $sformatf("%s INPUT_MODE(%0d)", what, i));
      expect_reg(base + REG_PORT_QUANTUM + 13'(4 * i), set.quantum[i], $sformatf(
                 "%s PORT_QUANTUM(%0d)", what, i));
    end
    for (int t = 0; t < NUM_TABLE; t++) begin
      for (int i = 0; i < 8; i++) begin
        for (int p = 0; p < 8; p++) begin
          expect_reg(base + table_offset(t, i, p), set.table_value[t][i][p], $sformatf(
                     "%s table %0d (%0d,%0d)", what, t, i, p));
        end
      end
    end
  endtask

  // The active set as the other units see it
  task automatic compare_conf(input string what);
    check({what, " conf shared_size"}, conf.shared_size, active.shared_size);
    check({what, " conf t_h"}, conf.t_h, active.t_h);
    check({what, " conf t_h_n"}, conf.t_h_n, active.t_h_n);
    for (int i = 0; i < NI; i++) begin
      check($sformatf("%s conf credit_mode[%0d]", what, i), conf.credit_mode[i],
            active.credit_mode[i]);
      for (int p = 0; p < NP; p++) begin
        check($sformatf("%s conf credits[%0d][%0d]", what, i, p), conf.credits[i][p],
              active.table_value[TABLE_CREDITS][i][p]);
        check($sformatf("%s conf headroom[%0d][%0d]", what, i, p), conf.headroom[i][p],
              active.table_value[TABLE_HEADROOM][i][p]);
      end
    end
  endtask

  // One CONFIG_APPLY, checked against the model. want_bit names the check
  // that the case is built around and want_set whether it must fail, so a
  // case that misses its edge is reported as well.
  task automatic apply(input string what, input int want_bit = -1, input bit want_set = 1'b0,
                       input bit full_compare = 1'b1);
    bit [5:0] expected = expected_checks();
    logic [31:0] value;
    int polls = 0;
    applies++;
    if (want_bit >= 0 && expected[want_bit] != want_set) begin
      errors++;
      $error("%s: %s: the case does not sit at its edge (model bits %06b)", NAME, what, expected);
    end
    write_reg(REG_CMD, 32'(BCMD_CONFIG_APPLY));
    do begin
      read_reg(REG_CMD_STATUS, value);
      polls++;
    end while (value[8] && polls < POLL_LIMIT);
    check({what, ": CMD_STATUS busy"}, value[8], 0);
    check({what, ": CMD_STATUS check bits"}, value[21:16], expected);
    check({what, ": CMD_STATUS status"}, value[7:0], status_code(expected));
    if (expected == '0) begin
      active = staged;
      active.shared_size = POOL_TOTAL - pool_sum(staged);
    end
    expect_reg(REG_SHARED_SIZE, active.shared_size, {what, ": SHARED_SIZE"});
    compare_conf(what);
    if (full_compare) begin
      compare_set(1'b1, active, {what, ": active"});
    end
  endtask

  // Back to a set that passes, with every input a disabled, empty PFC input
  // with lossy priorities and T_H at half the shared pool
  task automatic restore_base();
    model_set_t base = reset_set();
    set_enables('0);
    set_pool_use(0);
    for (int i = 0; i < NI; i++) begin
      for (int p = 0; p < NP; p++) begin
        set_occupancy(i, p, 0);
      end
    end
    for (int t = 0; t < NUM_TABLE; t++) begin
      for (int i = 0; i < NI; i++) begin
        for (int p = 0; p < NP; p++) begin
          if (staged.table_value[t][i][p] != base.table_value[t][i][p]) begin
            stage_table(t, i, p, base.table_value[t][i][p]);
          end
        end
      end
    end
    for (int i = 0; i < NI; i++) begin
      stage_mode(i, 1'b0, 8'h00);
    end
    stage_scalar(REG_T_H, POOL_TOTAL / 2);
    stage_scalar(REG_T_H_N, base.t_h_n);
    stage_scalar(REG_HYST_POOL, 0);
    stage_scalar(REG_HYST_INPUT, 0);
    stage_scalar(REG_HEADROOM_MIN, 0);
    apply("base", BIT_BUSY, 1'b0, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Cases, each at the edge of one check, passing and then failing by one
  // ---------------------------------------------------------------------------

  task automatic case_pools();
    int credit_sum = NP * MAX_PACKET;
    int headroom = 3;
    int last_input = NI - 1;
    int reserved = POOL_TOTAL - 1 - credit_sum - headroom;
    restore_base();
    stage_scalar(REG_T_H, 1);
    stage_scalar(REG_T_H_N, 1);
    for (int p = 0; p < NP; p++) begin
      stage_table(TABLE_XOFF, 0, p, 1);
      stage_table(TABLE_XON, 0, p, 0);
    end

    // Counted: MIN and lossless HEADROOM of PFC inputs, CREDITS of credit
    // inputs. Not counted: lossy HEADROOM, MIN of a credit input.
    stage_mode(last_input, 1'b1, 8'h00);
    for (int p = 0; p < NP; p++) begin
      stage_table(TABLE_CREDITS, last_input, p, MAX_PACKET);
      stage_table(TABLE_MIN, last_input, p, 100);
    end
    stage_mode(0, 1'b0, 8'(1 << (NP - 1)));
    stage_table(TABLE_HEADROOM, 0, NP - 1, headroom);
    stage_table(TABLE_HEADROOM, 0, 0, 5000);
    stage_table(TABLE_MIN, 0, 0, reserved);
    apply("pools one below the total", BIT_POOLS, 1'b0);
    check("pools one below: shared size", active.shared_size, 1);

    stage_table(TABLE_MIN, 0, 0, reserved + 1);
    apply("pools at the total", BIT_POOLS, 1'b0);
    stage_table(TABLE_MIN, 0, 0, reserved + 2);
    apply("pools one past the total", BIT_POOLS, 1'b1);
  endtask

  task automatic case_credits();
    restore_base();
    stage_mode(0, 1'b1, 8'hFF);
    stage_scalar(REG_HEADROOM_MIN, 7);
    for (int p = 0; p < NP; p++) begin
      stage_table(TABLE_CREDITS, 0, p, MAX_PACKET);
    end
    apply("credits at a maximum packet", BIT_CREDITS, 1'b0);
    check("credits at a maximum packet: applied", active.credit_mode[0], 1);
    stage_table(TABLE_CREDITS, 0, NP - 1, MAX_PACKET - 1);
    apply("credits one below a maximum packet", BIT_CREDITS, 1'b1);

    // A PFC input's CREDITS are not checked
    restore_base();
    stage_table(TABLE_CREDITS, 0, 0, 1);
    apply("credits of a PFC input", BIT_CREDITS, 1'b0);
  endtask

  task automatic case_xon();
    int i = NI - 1;
    int p = NP - 1;
    restore_base();
    stage_table(TABLE_XOFF, i, p, 5);
    stage_table(TABLE_XON, i, p, 5);
    apply("XON at XOFF", BIT_XON, 1'b0);
    stage_table(TABLE_XON, i, p, 6);
    apply("XON one above XOFF", BIT_XON, 1'b1);

    stage_table(TABLE_XOFF, i, p, 1);
    stage_table(TABLE_XON, i, p, 1);
    apply("XOFF at 1", BIT_XON, 1'b0);
    stage_table(TABLE_XON, i, p, 0);
    stage_table(TABLE_XOFF, i, p, 0);
    apply("XOFF at 0", BIT_XON, 1'b1);
    stage_table(TABLE_XOFF, i, p, 1);

    stage_scalar(REG_T_H_N, 1);
    apply("T_H_N at 1", BIT_XON, 1'b0);
    stage_scalar(REG_T_H_N, 0);
    apply("T_H_N at 0", BIT_XON, 1'b1);

    stage_scalar(REG_T_H_N, 40 % POOL_TOTAL + 2);
    stage_scalar(REG_HYST_INPUT, 40 % POOL_TOTAL + 2);
    apply("HYST_INPUT at T_H_N", BIT_XON, 1'b0);
    stage_scalar(REG_HYST_INPUT, 40 % POOL_TOTAL + 3);
    apply("HYST_INPUT one above T_H_N", BIT_XON, 1'b1);
    stage_scalar(REG_HYST_INPUT, 0);

    stage_scalar(REG_HYST_POOL, staged.t_h);
    apply("HYST_POOL at T_H", BIT_XON, 1'b0);
    stage_scalar(REG_HYST_POOL, staged.t_h + 1);
    apply("HYST_POOL one above T_H", BIT_XON, 1'b1);
  endtask

  task automatic case_headroom();
    restore_base();
    stage_scalar(REG_HEADROOM_MIN, 3);
    stage_mode(0, 1'b0, 8'(1 << (NP - 1)));
    stage_table(TABLE_HEADROOM, 0, NP - 1, 3);
    apply("headroom at the minimum", BIT_HEADROOM, 1'b0);
    stage_table(TABLE_HEADROOM, 0, NP - 1, 2);
    apply("headroom one below the minimum", BIT_HEADROOM, 1'b1);

    // Lossy priorities and credit inputs are not checked
    stage_table(TABLE_HEADROOM, 0, NP - 1, 3);
    stage_mode(NI - 1, 1'b1, 8'hFF);
    for (int p = 0; p < NP; p++) begin
      stage_table(TABLE_CREDITS, NI - 1, p, MAX_PACKET);
    end
    apply("headroom of a credit input and lossy priorities", BIT_HEADROOM, 1'b0);
  endtask

  task automatic case_threshold();
    int reserved = POOL_TOTAL / 2;
    int shared = POOL_TOTAL - reserved;
    restore_base();
    stage_scalar(REG_T_H_N, 1);
    stage_table(TABLE_MIN, 0, 0, reserved);
    stage_scalar(REG_T_H, shared);
    apply("T_H at the shared pool", BIT_THRESHOLD, 1'b0);
    stage_scalar(REG_T_H, shared + 1);
    apply("T_H one above the shared pool", BIT_THRESHOLD, 1'b1);

    stage_scalar(REG_T_H, shared - 1);
    stage_scalar(REG_T_H_N, shared - 1);
    apply("T_H_N at T_H", BIT_THRESHOLD, 1'b0);
    stage_scalar(REG_T_H_N, shared);
    apply("T_H_N one above T_H", BIT_THRESHOLD, 1'b1);
  endtask

  task automatic case_busy();
    int i = NI - 1;
    int reserved = POOL_TOTAL / 4;
    int shared = POOL_TOTAL - reserved;
    restore_base();

    // A pool change on an enabled input, then on a disabled one with cells
    stage_table(TABLE_MIN, i, 0, reserved);
    set_enables(8'(1 << i));
    apply("pool change on an enabled input", BIT_BUSY, 1'b1);
    set_enables('0);
    set_occupancy(i, NP - 1, 1);
    apply("pool change on an input holding a cell", BIT_BUSY, 1'b1);

    // Cells and enables of inputs that keep their pools do not matter
    set_occupancy(i, NP - 1, 0);
    if (NI > 1) begin
      set_occupancy(0, 0, 9);
      set_enables(8'h01);
    end
    stage_scalar(REG_T_H, shared);
    set_pool_use(shared);
    apply("pool use at the new shared pool", BIT_BUSY, 1'b0);

    // Thresholds may change under traffic
    set_enables(8'((1 << NI) - 1));
    stage_scalar(REG_T_H_N, 1);
    stage_table(TABLE_XON, 0, 0, 1);
    stage_table(TABLE_XOFF, 0, 0, 2);
    apply("threshold change under traffic", BIT_BUSY, 1'b0);

    // Mode and lossless changes
    stage_mode(0, 1'b0, 8'h01);
    apply("lossless change on an enabled input", BIT_BUSY, 1'b1);
    set_enables('0);
    set_occupancy(0, 0, 0);
    apply("lossless change on an idle input", BIT_BUSY, 1'b0);
    stage_mode(0, 1'b1, 8'h01);
    for (int p = 0; p < NP; p++) begin
      stage_table(TABLE_CREDITS, 0, p, MAX_PACKET);
    end
    set_occupancy(0, NP - 1, 1);
    apply("mode change on an input holding a cell", BIT_BUSY, 1'b1);
    set_occupancy(0, NP - 1, 0);

    // Pool use one above the new shared pool
    stage_mode(0, 1'b0, 8'h01);
    for (int p = 0; p < NP; p++) begin
      stage_table(TABLE_CREDITS, 0, p, 0);
    end
    set_pool_use(shared + 1);
    apply("pool use one above the new shared pool", BIT_BUSY, 1'b1);
    set_pool_use(0);
  endtask

  // Random sets around the edges, with random enables and cells
  task automatic case_random();
    restore_base();
    for (int round = 0; round < RANDOM_ROUNDS; round++) begin
      int changes = $urandom_range(1, 6);
      for (int change = 0; change < changes; change++) begin
        int i = $urandom_range(0, NI - 1);
        int p = $urandom_range(0, NP - 1);
        case ($urandom_range(
            0, 9
        ))
          0: stage_mode(i, $urandom_range(0, 1), 8'($urandom()));
          1: stage_table(TABLE_MIN, i, p, $urandom_range(0, POOL_TOTAL / NI + 2));
          2: stage_table(TABLE_HEADROOM, i, p, $urandom_range(0, POOL_TOTAL / NI + 2));
          3: stage_table(TABLE_CREDITS, i, p, $urandom_range(MAX_PACKET - 1, MAX_PACKET + 1));
          4:
          stage_table(TABLE_XON, i, p, staged.table_value[TABLE_XOFF][i][p] + $urandom_range(0, 1
                      ) - 1 + ($urandom_range(0, 3) == 0));
          5: stage_scalar(REG_T_H, POOL_TOTAL - pool_sum(staged) + $urandom_range(0, 2) - 1);
          6: stage_scalar(REG_T_H_N, staged.t_h + $urandom_range(0, 1) - $urandom_range(0, 3));
          7: stage_scalar(REG_HEADROOM_MIN, $urandom_range(0, 4));
          8: set_occupancy(i, p, $urandom_range(0, 1));
          default: begin
            set_enables(8'($urandom()));
            set_pool_use(POOL_TOTAL - pool_sum(staged) + $urandom_range(0, 2) - 1);
          end
        endcase
      end
      apply($sformatf("random round %0d", round), -1, 1'b0, round % 8 == 7);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset, registers and commands
  // ---------------------------------------------------------------------------

  task automatic case_reset();
    int low_cycles = 0;
    logic [31:0] value;
    while (!init_done) begin
      @(negedge clk_i);
      low_cycles++;
    end
    check("cycles from reset to init_done", low_cycles, INIT_CYCLES);
    expect_reg(REG_ID, 32'h4342_0100, "ID");
    expect_reg(REG_SIZES, {8'd0, 8'(NP), 8'(NPORT), 8'(NI)}, "SIZES");
    expect_reg(REG_CELLS, {8'd0, 8'(CFG.free_delay), 16'(CFG.num_cell)}, "CELLS");
    expect_reg(REG_STATUS, 32'h1, "STATUS");
    expect_reg(REG_CMD_STATUS, 0, "CMD_STATUS");
    expect_reg(REG_SHARED_SIZE, POOL_TOTAL, "SHARED_SIZE");
    compare_set(1'b0, staged, "staged after reset");
    compare_set(1'b1, active, "active after reset");
    compare_conf("after reset");

    // Entries above the configured counts ignore writes
    write_reg(table_offset(TABLE_MIN, 7, 7), 32'h5);
    write_reg(REG_INPUT_MODE + 13'd28, 32'hFF01);
    write_reg(REG_PORT_QUANTUM + 13'd28, 32'h9);
    set_enables(8'hFF);
    expect_reg(table_offset(TABLE_MIN, 7, 7), NI == 8 && NP == 8 ? 5 : 0, "MIN(7,7)");
    expect_reg(REG_INPUT_MODE + 13'd28, NI == 8 ? 32'hFF01 & {16'd0, 8'((1 << NP) - 1), 8'h01} : 0,
               "INPUT_MODE(7)");
    expect_reg(REG_PORT_QUANTUM + 13'd28, NPORT == 8 ? 9 : 0, "PORT_QUANTUM(7)");
    expect_reg(REG_INPUT_ENABLE, (1 << NI) - 1, "INPUT_ENABLE");
    if (NI == 8 && NP == 8) begin
      staged.table_value[TABLE_MIN][7][7] = 5;
      staged.credit_mode[7] = 1'b1;
      for (int p = 0; p < 8; p++) begin
        staged.lossless[7][p] = 1'b1;
      end
    end
    if (NPORT == 8) begin
      staged.quantum[7] = 9;
    end
    write_reg(REG_PORT_QUANTUM + 13'd28, 32'h6);
    staged.quantum[7] = NPORT == 8 ? 6 : 0;

    // Byte strobes
    write_reg(REG_REFRESH_NS, 32'hAABB_CCDD, 4'b0101);
    expect_reg(REG_REFRESH_NS, 32'h00BB_86DD, "REFRESH_NS after a strobed write");
    write_reg(REG_REFRESH_NS, 32'(staged.refresh_ns));
    read_reg(REG_CMD_STATUS, value);
  endtask

  task automatic case_commands();
    logic [31:0] value;
    int low_cycles = 0;

    // Unknown code
    write_reg(REG_CMD, 32'h0000_0033);
    expect_reg(REG_CMD_STATUS, STATUS_BAD_CMD, "CMD_STATUS after an unknown code");

    // Soft reset keeps both sets and the enables
    set_enables(8'h01);
    write_reg(REG_CMD, 32'(BCMD_SOFT_RESET));
    check("init_done after SOFT_RESET", init_done, 0);
    while (!init_done) begin
      @(negedge clk_i);
      low_cycles++;
    end
    check("init_done low after the SOFT_RESET write", low_cycles <= INIT_CYCLES + 1, 1);
    expect_reg(REG_CMD_STATUS, 0, "CMD_STATUS after SOFT_RESET");
    expect_reg(REG_INPUT_ENABLE, 1, "INPUT_ENABLE after SOFT_RESET");
    expect_reg(REG_SHARED_SIZE, active.shared_size, "SHARED_SIZE after SOFT_RESET");
    compare_conf("after SOFT_RESET");
    set_enables('0);
    read_reg(REG_STATUS, value);
    check("STATUS after SOFT_RESET", value[1:0], 2'b01);
  endtask

  // ---------------------------------------------------------------------------
  // Statistics, status reads, the log and the interrupt
  // ---------------------------------------------------------------------------

  localparam logic [12:0] REG_IRQ_STATUS = 13'h010;
  localparam logic [12:0] REG_IRQ_ENABLE = 13'h014;
  localparam logic [12:0] REG_POOL_USE = 13'h028;
  localparam logic [12:0] REG_FROZEN_LO = 13'h02C;
  localparam logic [12:0] REG_FROZEN_HI = 13'h030;
  localparam logic [12:0] REG_LOG_LEVEL = 13'h034;
  localparam logic [12:0] REG_LOG_DROPPED = 13'h038;
  localparam logic [12:0] REG_LOG_INFO = 13'h040;
  localparam logic [12:0] REG_LOG_DATA = 13'h044;
  localparam logic [12:0] REG_LOG_POP = 13'h048;
  localparam logic [12:0] REG_SBE_LINK = 13'h050;
  localparam logic [12:0] REG_LOST_CELLS = 13'h068;

  function automatic logic [12:0] entry_offset(int base, int i, int p);
    return 13'(base + 4 * (8 * i + p));
  endfunction

  task automatic pulse_event(cs_bm_iev_e kind, int i, int p,
                             cs_bm_malformed_e malformed = MAL_NONE);
    in_event_valid = 1'b1;
    in_event.kind = kind;
    in_event.malformed = (kind == IEV_MALFORMED && malformed == MAL_NONE) ? MAL_NO_SOP : malformed;
    in_event.input_idx = INPUT_W'(i);
    in_event.prio = PRIO_W'(p);
    @(negedge clk_i);
    in_event_valid = 1'b0;
  endtask

  function automatic cs_bm_err_t error_record(cs_bm_err_e code, int where, int prio, int addr,
                                              int count);
    cs_bm_err_t record;
    record.code = code;
    record.malformed = code == BERR_MALFORMED ? MAL_CUT : MAL_NONE;
    record.where = INPUT_W'(where);
    record.prio = PRIO_W'(prio);
    record.addr = ADDR_W'(addr);
    record.count = COUNT_W'(count);
    return record;
  endfunction

  task automatic case_status();
    int i = NI - 1;
    int p = NP - 1;
    int q = 8 * (NPORT - 1) + NP - 1;
    logic [31:0] value;

    // Counters of one input and priority
    repeat (3) pulse_event(IEV_ADMIT, i, p);
    // Sops admitted and cut or overlong at once
    pulse_event(IEV_ADMIT, i, p, MAL_CUT);
    pulse_event(IEV_ADMIT, i, p, MAL_LONG);
    pulse_event(IEV_LOSSY, i, p);
    pulse_event(IEV_HEADROOM, i, p);
    pulse_event(IEV_CREDIT, i, p);
    repeat (2) pulse_event(IEV_MALFORMED, i, 0);
    pulse_event(IEV_DISABLED, i, 0);
    pulse_event(IEV_ADMIT, 0, 0);
    xoff[i][p] = 1'b1;
    occ.headroom_use[i][p] = 14'd5;
    @(negedge clk_i);
    xoff[i][p] = 1'b0;
    occ.headroom_use[i][p] = 14'd3;
    @(negedge clk_i);
    xoff[i][p] = 1'b1;
    @(negedge clk_i);
    queue_sbe = 2'b11;
    free_sbe  = 1'b1;
    @(negedge clk_i);
    queue_sbe = 2'b01;
    free_sbe  = 1'b0;
    @(negedge clk_i);
    queue_sbe = 2'b00;
    repeat (3) @(negedge clk_i);
    expect_reg(entry_offset('h1000, i, p), 5, "ADMITTED");
    expect_reg(entry_offset('h1000, 0, 0), 1, "ADMITTED(0,0)");
    expect_reg(entry_offset('h1100, i, p), 3, "DROPPED");
    expect_reg(entry_offset('h1200, i, p), 2, "XOFF_COUNT");
    expect_reg(entry_offset('h1300, i, p), 5, "HEADROOM_PEAK");
    expect_reg(13'('h1940 + 4 * i), 1, "HEADROOM_OVF");
    expect_reg(13'('h1980 + 4 * i), 1, "CREDIT_VIOL");
    expect_reg(13'('h19C0 + 4 * i), 4, "MALFORMED");
    expect_reg(13'('h1A00 + 4 * i), 1, "DISABLED_DROPS");
    expect_reg(REG_SBE_LINK, 2, "SBE_LINK");
    expect_reg(REG_SBE_LINK + 13'd4, 1, "SBE_PKT");
    expect_reg(REG_SBE_LINK + 13'd8, 1, "SBE_FREE");

    // Occupancy and queue reads, and entries above the configured counts
    occ.occupancy[i][p] = 14'd11;
    occ.shared_use[i][p] = 14'd12;
    occ.input_shared[i] = 14'd13;
    occ.pool_use = 14'd14;
    queue_status.cells[q] = 14'd15;
    queue_status.packets[q] = 14'd16;
    @(negedge clk_i);
    expect_reg(entry_offset('h1400, i, p), 11, "OCCUPANCY");
    expect_reg(entry_offset('h1500, i, p), 12, "SHARED_USE");
    expect_reg(entry_offset('h1600, i, p), 3, "HEADROOM_USE");
    expect_reg(13'('h1900 + 4 * i), 13, "INPUT_SHARED");
    expect_reg(REG_POOL_USE, 14, "POOL_USE");
    expect_reg(13'('h1700 + 4 * q), 15, "QUEUE_CELLS");
    expect_reg(13'('h1800 + 4 * q), 16, "QUEUE_PACKETS");

    // Entries above the configured counts read 0 whatever the units drive there
    for (int k = 0; k < 64; k++) begin
      if (k / 8 >= NI || k % 8 >= NP) begin
        occ.occupancy[k/8][k%8]    = 14'd21;
        occ.shared_use[k/8][k%8]   = 14'd22;
        occ.headroom_use[k/8][k%8] = 14'd23;
      end
    end
    for (int k = NI; k < 8; k++) occ.input_shared[k] = 14'd24;
    @(negedge clk_i);
    if (NP < 8) begin
      expect_reg(entry_offset('h1000, i, NP), 0, "ADMITTED above the priorities");
      expect_reg(entry_offset('h1400, 0, NP), 0, "OCCUPANCY above the priorities");
      expect_reg(entry_offset('h1500, 0, NP), 0, "SHARED_USE above the priorities");
      expect_reg(entry_offset('h1600, 0, NP), 0, "HEADROOM_USE above the priorities");
    end
    if (NI < 8) begin
      expect_reg(13'('h19C0 + 4 * NI), 0, "MALFORMED above the inputs");
      expect_reg(entry_offset('h1400, NI, 0), 0, "OCCUPANCY above the inputs");
      expect_reg(entry_offset('h1500, NI, 0), 0, "SHARED_USE above the inputs");
      expect_reg(entry_offset('h1600, NI, 0), 0, "HEADROOM_USE above the inputs");
      expect_reg(13'('h1900 + 4 * NI), 0, "INPUT_SHARED above the inputs");
    end
    occ = '0;
    queue_status.cells = '0;
    queue_status.packets = '0;

    // A frozen queue
    write_reg(REG_IRQ_STATUS, 32'h7);
    write_reg(REG_IRQ_ENABLE, 32'h4);
    check("irq before a freeze", irq, 0);
    queue_status.frozen[q] = 1'b1;
    repeat (2) @(negedge clk_i);
    check("irq after a freeze", irq, 1);
    expect_reg(q < 32 ? REG_FROZEN_LO : REG_FROZEN_HI, 32'(1) << (q % 32), "FROZEN");
    read_reg(REG_STATUS, value);
    check("STATUS[3] with a frozen queue", value[3], 1);
    expect_reg(REG_IRQ_STATUS, 4, "IRQ_STATUS after a freeze");
    write_reg(REG_IRQ_STATUS, 32'h4);
    check("irq after the clear", irq, 0);
    queue_status.frozen[q] = 1'b0;
    write_reg(REG_IRQ_ENABLE, 32'h0);

    // Double-bit errors and lost cells
    err_valid = 3'b110;
    err[1] = error_record(BERR_FREE_DBE, 0, 0, 9, 1);
    err[2] = error_record(BERR_LINK_DBE, NPORT - 1, NP - 1, 33, 7);
    @(negedge clk_i);
    err[2] = error_record(BERR_PKT_DBE, 0, 0, 34, 20);
    err_valid = 3'b100;
    @(negedge clk_i);
    err_valid = '0;
    repeat (3) @(negedge clk_i);
    expect_reg(REG_SBE_LINK + 13'd12, 1, "DBE_LINK");
    expect_reg(REG_SBE_LINK + 13'd16, 1, "DBE_PKT");
    expect_reg(REG_SBE_LINK + 13'd20, 1, "DBE_FREE");
    expect_reg(REG_LOST_CELLS, 28, "LOST_CELLS");
    while (1) begin
      read_reg(REG_LOG_LEVEL, value);
      if (value == 0) begin
        break;
      end
      write_reg(REG_LOG_POP, 32'h0);
    end
  endtask

  // Three reporters in one cycle go in ingress, free list, queue order, and
  // entries that find the log full are dropped and counted
  task automatic case_log();
    int depth = CFG.log_depth;
    write_reg(REG_IRQ_STATUS, 32'h7);
    write_reg(REG_IRQ_ENABLE, 32'h3);
    err_valid = 3'b111;
    err[0] = error_record(BERR_MALFORMED, NI - 1, 1, 0, 0);
    err[1] = error_record(BERR_FREE_DBE, 0, 0, 77, 1);
    err[2] = error_record(BERR_LINK_DBE, NPORT - 1, NP - 1, 1234, 99);
    @(negedge clk_i);
    err_valid = '0;
    repeat (3) @(negedge clk_i);
    check("irq after logging", irq, 1);
    expect_reg(REG_LOG_LEVEL, 3, "LOG_LEVEL");
    expect_reg(REG_IRQ_STATUS, 1, "IRQ_STATUS after logging");
    expect_reg(REG_STATUS, 32'h5, "STATUS with the log not empty");
    expect_reg(REG_LOG_INFO, 32'h8000_0000 | (3 << 24) | (3 << 20) | ((NI - 1) << 16) | (1 << 12),
               "LOG_INFO of the first entry");
    expect_reg(REG_LOG_DATA, 0, "LOG_DATA of the first entry");
    write_reg(REG_LOG_POP, 32'h0);
    expect_reg(REG_LOG_INFO, 32'h8000_0000 | (6 << 24), "LOG_INFO of the second entry");
    expect_reg(REG_LOG_DATA, (1 << 16) | 77, "LOG_DATA of the second entry");
    write_reg(REG_LOG_POP, 32'h0, 4'h0);
    expect_reg(REG_LOG_INFO, 32'h8000_0000 | (4 << 24) | ((NPORT - 1) << 16) | ((NP - 1) << 12),
               "LOG_INFO of the third entry");
    expect_reg(REG_LOG_DATA, (99 << 16) | 1234, "LOG_DATA of the third entry");
    write_reg(REG_LOG_POP, 32'h0);
    expect_reg(REG_LOG_INFO, 0, "LOG_INFO of the empty log");
    write_reg(REG_LOG_POP, 32'h0);
    expect_reg(REG_LOG_LEVEL, 0, "LOG_LEVEL after popping more than it held");

    // Fill the log and overflow it by two
    for (int entry = 0; entry < depth + 2; entry++) begin
      err_valid = 3'b001;
      err[0] = error_record(BERR_HEADROOM, entry % NI, 0, entry, 0);
      @(negedge clk_i);
    end
    err_valid = '0;
    repeat (3) @(negedge clk_i);
    expect_reg(REG_LOG_LEVEL, depth, "LOG_LEVEL when full");
    expect_reg(REG_LOG_DROPPED, 2, "LOG_DROPPED");
    expect_reg(REG_IRQ_STATUS, 3, "IRQ_STATUS after an overflow");
    expect_reg(REG_LOG_DATA, 0, "LOG_DATA of the oldest entry");
    write_reg(REG_IRQ_STATUS, 32'h3);
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after the clear");
    check("irq after the clear", irq, 0);
    write_reg(REG_IRQ_ENABLE, 32'h0);

    // A soft reset empties the log and clears the counters
    write_reg(REG_CMD, 32'(BCMD_SOFT_RESET));
    while (!init_done) begin
      @(negedge clk_i);
    end
    expect_reg(REG_LOG_LEVEL, 0, "LOG_LEVEL after SOFT_RESET");
    expect_reg(REG_LOG_DROPPED, 0, "LOG_DROPPED after SOFT_RESET");
    expect_reg(entry_offset('h1000, NI - 1, NP - 1), 0, "ADMITTED after SOFT_RESET");
    expect_reg(REG_LOST_CELLS, 0, "LOST_CELLS after SOFT_RESET");
    expect_reg(entry_offset('h1300, NI - 1, NP - 1), 0, "HEADROOM_PEAK after SOFT_RESET");
    expect_reg(entry_offset('h1200, NI - 1, NP - 1), 0, "XOFF_COUNT after SOFT_RESET");
    xoff = '0;
  endtask

  // Every soft reset pulse is followed by exactly INIT_CYCLES cycles of
  // init_done low
  always @(posedge clk_i) begin
    if (rst_n && soft_reset) begin
      fork
        begin
          for (int cycle = 1; cycle <= INIT_CYCLES; cycle++) begin
            @(posedge clk_i);
            check($sformatf("init_done %0d cycles after the soft reset pulse", cycle), init_done,
                  0);
          end
          @(posedge clk_i);
          check("init_done after the soft reset", init_done, 1);
        end
      join_none
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    done_o         = 1'b0;
    errors_o       = 0;
    rst_n          = 1'b0;
    awvalid        = 1'b0;
    awaddr         = '0;
    wvalid         = 1'b0;
    wdata          = '0;
    wstrb          = '0;
    bready         = 1'b0;
    arvalid        = 1'b0;
    araddr         = '0;
    rready         = 1'b0;
    xoff           = '0;
    occ            = '0;
    queue_status   = '0;
    in_event_valid = 1'b0;
    in_event       = '0;
    err_valid      = '0;
    err            = '0;
    free_sbe       = 1'b0;
    queue_sbe      = '0;
    staged         = reset_set();
    active         = reset_set();
    pool_use       = 0;
    for (int i = 0; i < 8; i++) begin
      enabled[i] = 1'b0;
      for (int p = 0; p < 8; p++) begin
        occupancy[i][p] = 0;
      end
    end
    wait (start_i === 1'b1);
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    case_reset();
    case_pools();
    case_credits();
    case_xon();
    case_headroom();
    case_threshold();
    case_busy();
    case_random();
    case_status();
    case_log();
    case_commands();
    compare_set(1'b0, staged, "staged at the end");

    $display("%s: %0d applies, %0d errors", NAME, applies, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
