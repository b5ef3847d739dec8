// Environment of the buffer manager proofs: reset, the control unit's nets,
// the input senders and the egress ports, as the interface allows them
module fv_bm_env
  import cs_bm_pkg::*;
#(
    parameter  cs_bm_cfg_t  CFG = BM_CFG_FORMAL,
    localparam int unsigned NI  = CFG.num_input,
    localparam int unsigned NP  = CFG.num_port,
    localparam int unsigned NQ  = CFG.num_prio
) (
    input  logic                                 clk_i,
    output logic                                 rst_ni,
    input  logic                                 reset_i,
    // Control unit nets, cut in the .sby file
    input  logic                                 soft_reset_i,
    input  logic                                 init_done_i,
    input  cs_bm_conf_t                          conf_i,
    input  logic        [NUM_INPUT_MAX-1:0]      input_enable_i,
    // Inputs
    input  logic        [           NI-1:0]      cell_valid_i,
    input  logic        [           NI-1:0]      cell_credit_i,
    output logic        [           NI-1:0][3:0] sender_held_o,
    // Ports
    input  logic        [           NP-1:0]      port_credit_i,
    input  logic                                 deq_valid_i,
    input  cs_bm_deq_t                           deq_i,
    output logic        [           NP-1:0][7:0] port_held_o,
    output logic                                 running_o
);

  // Cycles from reset to init_done, as the control unit counts them
  localparam int unsigned INIT_CYCLES = (CFG.free_delay > NI + 4) ? CFG.free_delay : NI + 4;
  localparam int unsigned INIT_W = $clog2(INIT_CYCLES + 1);

  // Cells of a maximum packet, the least a credit input may be given
  localparam int unsigned MAX_CELLS = (CFG.max_len + CELL_BYTES - 1) / CELL_BYTES;

  // Pools add up to at most the buffer less the addresses held ahead and
  // those in the delay line
  localparam int unsigned POOL_CELLS = CFG.num_cell - NI - CFG.free_delay;

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assign rst_ni = reset_i;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // init_done rises INIT_CYCLES after reset and stays high. A soft reset is
  // left to the simulation twins.
  logic [INIT_W-1:0] init_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) init_count_q <= '0;
    else if (init_count_q != INIT_W'(INIT_CYCLES)) init_count_q <= init_count_q + 1'b1;
  end

  assign running_o = init_count_q == INIT_W'(INIT_CYCLES);

  always_comb begin
    assume (!soft_reset_i);
    assume (init_done_i == running_o);
  end

  // Configuration. Pool sizes, modes and the lossless bits are fixed; every
  // threshold and level may change in any cycle. Every set passes the checks
  // of CONFIG_APPLY, and entries past the configured sizes keep their reset
  // values of zero.
  cs_bm_conf_t conf_q;

  always_ff @(posedge clk_i) conf_q <= conf_i;

  logic [COUNT_W+7:0] pool_sum;

  always_comb begin
    pool_sum = '0;
    for (int i = 0; i < NI; i++) begin
      for (int p = 0; p < NQ; p++) begin
        if (conf_i.credit_mode[i]) begin
          pool_sum = pool_sum + (COUNT_W + 8)'(conf_i.credits[i][p]);
        end else begin
          pool_sum = pool_sum + (COUNT_W + 8)'(conf_i.reserved[i][p]);
          if (conf_i.lossless[i][p]) pool_sum = pool_sum + (COUNT_W + 8)'(conf_i.headroom[i][p]);
        end
      end
    end
  end

  always_comb begin
    if (started_q) begin
      assume (conf_i.credit_mode == conf_q.credit_mode);
      assume (conf_i.lossless == conf_q.lossless);
      assume (conf_i.reserved == conf_q.reserved);
      assume (conf_i.headroom == conf_q.headroom);
      assume (conf_i.credits == conf_q.credits);
      assume (conf_i.shared_size == conf_q.shared_size);
    end

    assume (pool_sum <= (COUNT_W + 8)'(POOL_CELLS));
    assume ((COUNT_W + 8)'(conf_i.shared_size) == (COUNT_W + 8)'(POOL_CELLS) - pool_sum);
    assume (conf_i.t_h <= conf_i.shared_size);
    assume (conf_i.t_h_n <= conf_i.t_h);
    assume (conf_i.t_h_n >= COUNT_W'(1));
    assume (conf_i.hyst_input <= conf_i.t_h_n);
    assume (conf_i.hyst_pool <= conf_i.t_h);

    for (int i = 0; i < NUM_INPUT_MAX; i++) begin
      if (i >= NI) begin
        assume (!conf_i.credit_mode[i]);
        assume (conf_i.lossless[i] == '0);
      end
      for (int p = 0; p < NUM_PRIO_MAX; p++) begin
        if (i >= NI || p >= NQ) begin
          assume (conf_i.reserved[i][p] == '0);
          assume (conf_i.headroom[i][p] == '0);
          assume (conf_i.credits[i][p] == '0);
          assume (!conf_i.lossless[i][p]);
        end else begin
          assume (conf_i.xoff[i][p] >= COUNT_W'(1));
          assume (conf_i.xon[i][p] <= conf_i.xoff[i][p]);
          if (conf_i.credit_mode[i])
            assume (conf_i.credits[i][p] >= COUNT_W'(MAX_CELLS));
            else if (conf_i.lossless[i][p]) assume (conf_i.headroom[i][p] >= conf_i.headroom_min);
        end
      end
    end

    assume (input_enable_i[NUM_INPUT_MAX-1:NI] == '0);
  end

  // Senders: a cell only with a credit held, a credit pulsed in cycle k
  // spendable from k+1. Cell contents are free, so cut, overlong and
  // zero-length packets, a sop inside a packet, a cell without sop and
  // indices out of range are all among the inputs.
  logic [NI-1:0][3:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int i = 0; i < NI; i++) begin
        held_q[i] <= held_q[i] + 4'(cell_credit_i[i]) - 4'(cell_valid_i[i]);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NI; i++) begin
      if (rst_ni && cell_valid_i[i]) assume (held_q[i] != '0);
    end
  end

  assign sender_held_o = held_q;

  // Ports return a credit only for a cell they were sent or as an initial
  // grant, and never hold the block above 254 credits
  logic [NP-1:0][7:0] port_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_held_q <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        port_held_q[p] <= port_held_q[p] + 8'(port_credit_i[p])
            - 8'(deq_valid_i && deq_i.port == PORT_W'(p));
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      if (rst_ni && port_credit_i[p]) assume (port_held_q[p] < 8'd254);
    end
  end

  assign port_held_o = port_held_q;

endmodule
