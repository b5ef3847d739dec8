// Control and status of the buffer manager: registers, commands, the
// configuration sets, statistics, the error log and the interrupt.
//
// cs_bm_csr_axi turns the bus into register writes, which may be held back,
// and reads with one cycle of latency. Writes are decoded here and in
// cs_bm_csr_config, which also runs CONFIG_APPLY. A read registers one word in
// each of this module, the configuration and the statistics, and the next
// cycle picks the one that owns the address. Commands, the soft reset pulse and
// init_done come from cs_bm_csr_cmd.
module cs_bm_csr
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT,
    parameter int unsigned AXI_AW = 13
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // AXI4-Lite slave
    input  logic                                                      s_axi_awvalid_i,
    output logic                                                      s_axi_awready_o,
    input  logic                [       AXI_AW-1:0]                   s_axi_awaddr_i,
    input  logic                                                      s_axi_wvalid_i,
    output logic                                                      s_axi_wready_o,
    input  logic                [             31:0]                   s_axi_wdata_i,
    input  logic                [              3:0]                   s_axi_wstrb_i,
    output logic                                                      s_axi_bvalid_o,
    input  logic                                                      s_axi_bready_i,
    output logic                [              1:0]                   s_axi_bresp_o,
    input  logic                                                      s_axi_arvalid_i,
    output logic                                                      s_axi_arready_o,
    input  logic                [       AXI_AW-1:0]                   s_axi_araddr_i,
    output logic                                                      s_axi_rvalid_o,
    input  logic                                                      s_axi_rready_i,
    output logic                [             31:0]                   s_axi_rdata_o,
    output logic                [              1:0]                   s_axi_rresp_o,
    output logic                                                      irq_o,
    // Control of the other units
    output logic                                                      soft_reset_o,
    output logic                                                      init_done_o,
    output cs_bm_conf_t                                               conf_o,
    output logic                [NUM_INPUT_MAX-1:0]                   input_enable_o,
    // Status
    input  logic                [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0] xoff_i,
    input  cs_bm_occ_t                                                occ_i,
    input  cs_bm_queue_status_t                                       queue_status_i,
    // Events and errors
    input  logic                                                      in_event_valid_i,
    input  cs_bm_in_event_t                                           in_event_i,
    input  logic                                                      ingress_err_valid_i,
    input  cs_bm_err_t                                                ingress_err_i,
    input  logic                                                      free_err_valid_i,
    input  cs_bm_err_t                                                free_err_i,
    input  logic                                                      free_sbe_i,
    input  logic                                                      queue_err_valid_i,
    input  cs_bm_err_t                                                queue_err_i,
    input  logic                [              1:0]                   queue_sbe_i
);

  localparam int unsigned REG_AW = 13;
  localparam int unsigned NI = CFG.num_input;
  localparam int unsigned NP = CFG.num_prio;
  localparam int unsigned NPORT = CFG.num_port;
  localparam int unsigned NUM_CHECK = 6;
  localparam int unsigned LEVEL_W = $clog2(CFG.log_depth + 1);
  localparam logic [31:0] BLOCK_ID = 32'h4342_0100;

  // Register words, byte offset / 4
  localparam logic [10:0] WORD_ID = 11'h000;
  localparam logic [10:0] WORD_SIZES = 11'h001;
  localparam logic [10:0] WORD_CELLS = 11'h002;
  localparam logic [10:0] WORD_STATUS = 11'h003;
  localparam logic [10:0] WORD_IRQ_STATUS = 11'h004;
  localparam logic [10:0] WORD_IRQ_ENABLE = 11'h005;
  localparam logic [10:0] WORD_INPUT_ENABLE = 11'h006;
  localparam logic [10:0] WORD_CMD = 11'h007;
  localparam logic [10:0] WORD_CMD_STATUS = 11'h008;
  localparam logic [10:0] WORD_SHARED_SIZE = 11'h009;
  localparam logic [10:0] WORD_POOL_USE = 11'h00A;
  localparam logic [10:0] WORD_FROZEN_LO = 11'h00B;
  localparam logic [10:0] WORD_FROZEN_HI = 11'h00C;
  localparam logic [10:0] WORD_LOG_LEVEL = 11'h00D;
  localparam logic [10:0] WORD_LOG_DROPPED = 11'h00E;
  localparam logic [10:0] WORD_LOG_INFO = 11'h010;
  localparam logic [10:0] WORD_LOG_DATA = 11'h011;
  localparam logic [10:0] WORD_LOG_POP = 11'h012;

  // Tables by word[10:6]: occupancy at 0x1400 to 0x18FF, input shared use at
  // 0x1900 to 0x191F
  localparam logic [4:0] TABLE_OCCUPANCY = 5'h14;
  localparam logic [4:0] TABLE_SHARED_USE = 5'h15;
  localparam logic [4:0] TABLE_HEADROOM_USE = 5'h16;
  localparam logic [4:0] TABLE_QUEUE_CELLS = 5'h17;
  localparam logic [4:0] TABLE_QUEUE_PACKETS = 5'h18;
  localparam logic [7:0] BLOCK_INPUT_SHARED = 8'hC8;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_LOGGED = 0;
  localparam int unsigned IRQ_LOG_DROPPED = 1;
  localparam int unsigned IRQ_FROZEN = 2;
  localparam int unsigned NUM_IRQ = 3;

  typedef logic [NUM_INPUT_MAX*NUM_PRIO_MAX-1:0][COUNT_W-1:0] entry_counts_t;

  // Bus
  logic                                           write_valid;
  logic                                           write_ready;
  logic          [       AXI_AW-1:0]              write_addr;
  logic          [             31:0]              write_data;
  logic          [              3:0]              write_strb;
  logic                                           read_valid;
  logic          [       AXI_AW-1:0]              read_addr;
  logic                                           read_done_q;
  logic          [             31:0]              read_data;
  logic          [       REG_AW-1:0]              write_offset;
  logic          [       REG_AW-1:0]              read_offset;
  logic          [             10:0]              write_word;
  logic          [             10:0]              read_word;
  logic                                           write_mapped;
  logic                                           read_mapped;
  logic                                           write_take;
  logic                                           write_staged;

  // Local registers
  logic          [      NUM_IRQ-1:0]              irq_status_q;
  logic          [      NUM_IRQ-1:0]              irq_enable_q;
  logic          [NUM_INPUT_MAX-1:0]              input_enable_q;
  logic          [      NUM_IRQ-1:0]              irq_set;
  logic          [      NUM_IRQ-1:0]              irq_clear;
  logic          [NUM_QUEUE_MAX-1:0]              frozen;
  logic          [NUM_QUEUE_MAX-1:0]              frozen_q;

  // Commands
  logic                                           cmd_write;
  logic                                           cmd_busy;
  cs_bm_status_e                                  cmd_status;
  logic          [    NUM_CHECK-1:0]              cmd_checks;
  logic                                           apply_start;
  logic                                           apply_busy;
  logic                                           apply_done;
  logic          [    NUM_CHECK-1:0]              apply_checks;
  logic                                           soft_reset;
  logic                                           init_done;

  // Log
  logic          [              2:0]              err_valid;
  cs_bm_err_t    [              2:0]              err;
  logic                                           log_pop;
  logic                                           log_head_valid;
  cs_bm_err_t                                     log_head;
  logic          [      LEVEL_W-1:0]              log_level;
  logic          [             31:0]              log_dropped;
  logic                                           log_logged;
  logic                                           log_lost;

  // Read sources
  entry_counts_t                                  occupancy;
  entry_counts_t                                  shared_use;
  entry_counts_t                                  headroom_use;
  entry_counts_t                                  queue_cells;
  entry_counts_t                                  queue_packets;
  logic          [NUM_INPUT_MAX-1:0][COUNT_W-1:0] input_shared;
  logic          [             31:0]              local_data_q;
  logic          [             31:0]              config_data;
  logic          [             31:0]              stats_data;
  logic                                           config_region;
  logic                                           stats_region;
  logic                                           config_region_q;
  logic                                           stats_region_q;

  cs_bm_csr_axi #(
      .AXI_AW(AXI_AW)
  ) u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .write_valid_o  (write_valid),
      .write_ready_i  (write_ready),
      .write_addr_o   (write_addr),
      .write_data_o   (write_data),
      .write_strb_o   (write_strb),
      .read_valid_o   (read_valid),
      .read_addr_o    (read_addr),
      .read_done_i    (read_done_q),
      .read_data_i    (read_data)
  );

  // Address decode. Bits above the 8 KiB map must be zero, and the two low
  // bits are ignored.
  if (AXI_AW > REG_AW) begin : g_wide_address
    assign write_mapped = write_addr[AXI_AW-1:REG_AW] == '0;
    assign read_mapped  = read_addr[AXI_AW-1:REG_AW] == '0;
  end else begin : g_exact_address
    assign write_mapped = 1'b1;
    assign read_mapped  = 1'b1;
  end

  assign write_offset = write_mapped ? write_addr[REG_AW-1:0] : '1;
  assign read_offset = read_mapped ? read_addr[REG_AW-1:0] : '1;
  assign write_word = write_offset[REG_AW-1:2];
  assign read_word = read_offset[REG_AW-1:2];

  // A write to the staged set waits while a command runs, so CONFIG_APPLY
  // checks and applies the set that was there when it started.
  assign write_staged = !write_offset[12] && !write_offset[11]
      && write_offset[10:8] inside {3'd1, 3'd2, 3'd3, 3'd4, 3'd5, 3'd6};
  assign write_ready = !(write_staged && (cmd_busy || apply_busy));
  assign write_take = write_valid && write_ready;

  assign cmd_write = write_take && write_word == WORD_CMD && write_strb[0];
  assign log_pop = write_take && write_word == WORD_LOG_POP;

  // IRQ, enables and frozen queues
  for (genvar q = 0; q < NUM_QUEUE_MAX; q++) begin : g_frozen
    if (q / NUM_PRIO_MAX < NPORT && q % NUM_PRIO_MAX < NP) begin : g_live
      assign frozen[q] = queue_status_i.frozen[q];
    end else begin : g_unused
      assign frozen[q] = 1'b0;
    end
  end

  assign irq_set[IRQ_LOGGED] = log_logged;
  assign irq_set[IRQ_LOG_DROPPED] = log_lost;
  assign irq_set[IRQ_FROZEN] = |(frozen & ~frozen_q);
  assign irq_clear = (write_take && write_word == WORD_IRQ_STATUS && write_strb[0]) ?
      write_data[NUM_IRQ-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
      input_enable_q <= '0;
      frozen_q       <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      frozen_q     <= frozen;
      if (write_take && write_word == WORD_IRQ_ENABLE && write_strb[0]) begin
        irq_enable_q <= write_data[NUM_IRQ-1:0];
      end
      if (write_take && write_word == WORD_INPUT_ENABLE && write_strb[0]) begin
        input_enable_q <= write_data[NUM_INPUT_MAX-1:0] & NUM_INPUT_MAX'((1 << NI) - 1);
      end
    end
  end

  assign irq_o          = |(irq_status_q & irq_enable_q);
  assign input_enable_o = input_enable_q;

  // Commands
  cs_bm_csr_cmd #(
      .CFG(CFG)
  ) u_cmd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_write_i   (cmd_write),
      .cmd_i         (cs_bm_cmd_e'(write_data[7:0])),
      .apply_start_o (apply_start),
      .apply_done_i  (apply_done),
      .apply_checks_i(apply_checks),
      .soft_reset_o  (soft_reset),
      .init_done_o   (init_done),
      .busy_o        (cmd_busy),
      .status_o      (cmd_status),
      .checks_o      (cmd_checks)
  );

  assign soft_reset_o = soft_reset;
  assign init_done_o  = init_done;

  // Configuration sets
  cs_bm_csr_config #(
      .CFG(CFG)
  ) u_config (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (write_take && write_staged),
      .write_addr_i  (write_offset),
      .write_data_i  (write_data),
      .write_strb_i  (write_strb),
      .read_addr_i   (read_offset),
      .read_data_o   (config_data),
      .apply_start_i (apply_start),
      .apply_busy_o  (apply_busy),
      .apply_done_o  (apply_done),
      .apply_checks_o(apply_checks),
      .occ_i         (occ_i),
      .input_enable_i(input_enable_q),
      .conf_o        (conf_o)
  );

  // Statistics
  cs_bm_csr_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .soft_reset_i     (soft_reset),
      .in_event_valid_i (in_event_valid_i),
      .in_event_i       (in_event_i),
      .xoff_i           (xoff_i),
      .occ_i            (occ_i),
      .queue_sbe_i      (queue_sbe_i),
      .free_sbe_i       (free_sbe_i),
      .queue_err_valid_i(queue_err_valid_i),
      .queue_err_i      (queue_err_i),
      .free_err_valid_i (free_err_valid_i),
      .free_err_i       (free_err_i),
      .read_addr_i      (read_offset),
      .read_data_o      (stats_data)
  );

  // Error log, in the order ingress, free list, queues
  assign err_valid = {queue_err_valid_i, free_err_valid_i, ingress_err_valid_i};
  assign err       = {queue_err_i, free_err_i, ingress_err_i};

  cs_bm_csr_log #(
      .DEPTH(CFG.log_depth)
  ) u_log (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .soft_reset_i   (soft_reset),
      .err_valid_i    (err_valid),
      .err_i          (err),
      .pop_i          (log_pop),
      .head_valid_o   (log_head_valid),
      .head_o         (log_head),
      .level_o        (log_level),
      .dropped_count_o(log_dropped),
      .logged_o       (log_logged),
      .dropped_o      (log_lost)
  );

  // Occupancy and queue views, zero above the configured counts
  for (genvar i = 0; i < NUM_INPUT_MAX; i++) begin : g_input
    for (genvar p = 0; p < NUM_PRIO_MAX; p++) begin : g_prio
      localparam int unsigned K = NUM_PRIO_MAX * i + p;
      if (i < NI && p < NP) begin : g_live
        assign occupancy[K]    = occ_i.occupancy[i][p];
        assign shared_use[K]   = occ_i.shared_use[i][p];
        assign headroom_use[K] = occ_i.headroom_use[i][p];
      end else begin : g_unused
        assign occupancy[K]    = '0;
        assign shared_use[K]   = '0;
        assign headroom_use[K] = '0;
      end
      if (i < NPORT && p < NP) begin : g_queue
        assign queue_cells[K]   = queue_status_i.cells[K];
        assign queue_packets[K] = queue_status_i.packets[K];
      end else begin : g_no_queue
        assign queue_cells[K]   = '0;
        assign queue_packets[K] = '0;
      end
    end
    if (i < NI) begin : g_live_input
      assign input_shared[i] = occ_i.input_shared[i];
    end else begin : g_unused_input
      assign input_shared[i] = '0;
    end
  end

  // Read, first cycle: the words of this module and the region owning the
  // address
  assign config_region = !read_offset[12] && read_offset[10:8] inside {3'd1, 3'd2, 3'd3, 3'd4,
      3'd5, 3'd6};
  assign stats_region = read_offset[12] ? (read_offset[11:10] == 2'b00
      || read_offset[11:8] == 4'h9 && read_offset[7:6] != 2'b00
      || read_offset[11:8] == 4'hA) : read_word >= 11'h014 && read_word <= 11'h01A;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_data_q    <= '0;
      config_region_q <= 1'b0;
      stats_region_q  <= 1'b0;
      read_done_q     <= 1'b0;
    end else begin
      read_done_q     <= read_valid;
      config_region_q <= config_region;
      stats_region_q  <= stats_region;
      local_data_q    <= '0;
      if (read_offset[12]) begin
        case (read_word[10:6])
          TABLE_OCCUPANCY:     local_data_q <= 32'(occupancy[read_word[5:0]]);
          TABLE_SHARED_USE:    local_data_q <= 32'(shared_use[read_word[5:0]]);
          TABLE_HEADROOM_USE:  local_data_q <= 32'(headroom_use[read_word[5:0]]);
          TABLE_QUEUE_CELLS:   local_data_q <= 32'(queue_cells[read_word[5:0]]);
          TABLE_QUEUE_PACKETS: local_data_q <= 32'(queue_packets[read_word[5:0]]);
          default: begin
            if (read_word[10:3] == BLOCK_INPUT_SHARED) begin
              local_data_q <= 32'(input_shared[read_word[2:0]]);
            end
          end
        endcase
      end else begin
        case (read_word)
          WORD_ID:           local_data_q <= BLOCK_ID;
          WORD_SIZES:        local_data_q <= {8'd0, 8'(NP), 8'(NPORT), 8'(NI)};
          WORD_CELLS:        local_data_q <= {8'd0, 8'(CFG.free_delay), 16'(CFG.num_cell)};
          WORD_STATUS:       local_data_q <= 32'({|frozen, log_head_valid, cmd_busy, init_done});
          WORD_IRQ_STATUS:   local_data_q <= 32'(irq_status_q);
          WORD_IRQ_ENABLE:   local_data_q <= 32'(irq_enable_q);
          WORD_INPUT_ENABLE: local_data_q <= 32'(input_enable_q);
          WORD_CMD_STATUS:   local_data_q <= {10'd0, cmd_checks, 7'd0, cmd_busy, cmd_status};
          WORD_SHARED_SIZE:  local_data_q <= 32'(conf_o.shared_size);
          WORD_POOL_USE:     local_data_q <= 32'(occ_i.pool_use);
          WORD_FROZEN_LO:    local_data_q <= frozen[31:0];
          WORD_FROZEN_HI:    local_data_q <= frozen[63:32];
          WORD_LOG_LEVEL:    local_data_q <= 32'(log_level);
          WORD_LOG_DROPPED:  local_data_q <= log_dropped;
          WORD_LOG_INFO: begin
            local_data_q[31]    <= log_head_valid;
            local_data_q[27:24] <= log_head.code;
            local_data_q[22:20] <= log_head.malformed;
            local_data_q[18:16] <= log_head.where;
            local_data_q[14:12] <= log_head.prio;
          end
          WORD_LOG_DATA: begin
            local_data_q[ADDR_W-1:0]  <= log_head.addr;
            local_data_q[16+:COUNT_W] <= log_head.count;
          end
          default:           ;
        endcase
      end
    end
  end

  // Read, second cycle
  always_comb begin
    if (config_region_q) begin
      read_data = config_data;
    end else if (stats_region_q) begin
      read_data = stats_data;
    end else begin
      read_data = local_data_q;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  if (AXI_AW < REG_AW) begin : g_address_check
    $error("cs_bm_csr needs AXI_AW >= %0d", REG_AW);
  end

  irq_level_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q))
  else $error("irq_o disagrees with the enabled IRQ_STATUS bits");

  enables_configured_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (input_enable_o & ~NUM_INPUT_MAX'((1 << NI) - 1)) == '0)
  else $error("an input above the configured count is enabled");

  frozen_configured_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_status_i.frozen == frozen)
  else $error("a queue above the configured counts is frozen");
`endif

endmodule
