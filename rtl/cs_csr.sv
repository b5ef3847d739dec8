// Control and status of the engine: AXI4-Lite registers, commands, parameter
// sets, error counters and log, and the interrupt.
//
// cs_csr_axi turns the bus into one-cycle register writes and reads, which are
// decoded here. Commands run in cs_csr_cmd, the parameter sets and their
// checker in cs_csr_param, and the error reports of cs_evq and the two lanes
// are registered once and then counted in cs_csr_stats and logged in
// cs_csr_log.
module cs_csr
  import cs_pkg::*;
#(
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT,
    parameter int unsigned AXI_AW = 12
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // AXI4-Lite slave
    input  logic                           s_axi_awvalid_i,
    output logic                           s_axi_awready_o,
    input  logic        [      AXI_AW-1:0] s_axi_awaddr_i,
    input  logic                           s_axi_wvalid_i,
    output logic                           s_axi_wready_o,
    input  logic        [            31:0] s_axi_wdata_i,
    input  logic        [             3:0] s_axi_wstrb_i,
    output logic                           s_axi_bvalid_o,
    input  logic                           s_axi_bready_i,
    output logic        [             1:0] s_axi_bresp_o,
    input  logic                           s_axi_arvalid_i,
    output logic                           s_axi_arready_o,
    input  logic        [      AXI_AW-1:0] s_axi_araddr_i,
    output logic                           s_axi_rvalid_o,
    input  logic                           s_axi_rready_i,
    output logic        [            31:0] s_axi_rdata_o,
    output logic        [             1:0] s_axi_rresp_o,
    output logic                           irq_o,
    input  logic                           init_done_i,
    // Parameter sets and enables
    output cs_param_t                      params_o,
    output cs_derived_t                    derived_o,
    output logic        [NUM_PORT_MAX-1:0] mark_en_o,
    output logic        [NUM_PORT_MAX-1:0] stamp_en_o,
    // Commands to cs_evq
    output logic                           cmd_valid_o,
    output logic                           cmd_s_en_o,
    output cs_s_issue_t                    cmd_s_o,
    output logic                           cmd_r_en_o,
    output cs_r_issue_t                    cmd_r_o,
    input  logic                           cmd_accept_i,
    output logic                           quiesce_req_o,
    input  logic                           quiesce_ack_i,
    // Command completion from the lanes
    input  logic                           s_done_valid_i,
    input  cs_s_done_t                     s_done_i,
    input  logic                           r_done_valid_i,
    input  cs_r_done_t                     r_done_i,
    // Errors and events
    input  logic        [             3:0] evq_err_valid_i,
    input  cs_err_t     [             3:0] evq_err_i,
    input  logic                           s_err_valid_i,
    input  cs_err_t                        s_err_i,
    input  logic                           r_err_valid_i,
    input  cs_err_t                        r_err_i,
    input  logic        [             2:0] ecc_sbe_i,
    input  logic        [             2:0] ecc_dbe_i,
    input  logic                           hold_s_i,
    input  logic                           hold_r_i,
    input  logic                           hold_e_i,
    input  logic                           scrub_starved_s_i,
    input  logic                           scrub_starved_r_i
);

  localparam int unsigned NUM_REPORTER = 6;
  localparam int unsigned LEVEL_W = $clog2(CFG.log_depth + 1);
  localparam logic [31:0] BLOCK_ID = 32'h4343_0100;

  // Register offsets
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_STATUS = 12'h004;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h008;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h00C;
  localparam logic [11:0] ADDR_MARK_EN = 12'h010;
  localparam logic [11:0] ADDR_STAMP_EN = 12'h014;
  localparam logic [11:0] ADDR_CMD_ARG0 = 12'h020;
  localparam logic [11:0] ADDR_CMD_ARG1 = 12'h024;
  localparam logic [11:0] ADDR_CMD_RATE_LO = 12'h028;
  localparam logic [11:0] ADDR_CMD_RATE_HI = 12'h02C;
  localparam logic [11:0] ADDR_CMD = 12'h030;
  localparam logic [11:0] ADDR_CMD_STATUS = 12'h034;
  localparam logic [11:0] ADDR_RES_R_LO = 12'h040;
  localparam logic [11:0] ADDR_RES_R_HI = 12'h044;
  localparam logic [11:0] ADDR_RES_ECE = 12'h048;
  localparam logic [11:0] ADDR_RES_AGE_FB_LO = 12'h04C;
  localparam logic [11:0] ADDR_RES_AGE_FB_HI = 12'h050;
  localparam logic [11:0] ADDR_RES_AGE_LOC_LO = 12'h054;
  localparam logic [11:0] ADDR_RES_AGE_LOC_HI = 12'h058;
  localparam logic [11:0] ADDR_RES_AGE_CAP_LO = 12'h05C;
  localparam logic [11:0] ADDR_RES_AGE_CAP_HI = 12'h060;
  localparam logic [11:0] ADDR_RES_AGE_CTRL_LO = 12'h064;
  localparam logic [11:0] ADDR_RES_AGE_CTRL_HI = 12'h068;
  localparam logic [11:0] ADDR_ERR_INFO = 12'h070;
  localparam logic [11:0] ADDR_ERR_INDEX = 12'h074;
  localparam logic [11:0] ADDR_ERR_T_LO = 12'h078;
  localparam logic [11:0] ADDR_ERR_T_HI = 12'h07C;
  localparam logic [11:0] ADDR_LOG_DROPPED = 12'h080;
  localparam logic [11:0] ADDR_LOG_LEVEL = 12'h084;
  localparam logic [11:0] ADDR_SBE_SEND = 12'h090;
  localparam logic [11:0] ADDR_SBE_FLOW = 12'h094;
  localparam logic [11:0] ADDR_SBE_RECV = 12'h098;
  localparam logic [11:0] ADDR_DBE_SEND = 12'h09C;
  localparam logic [11:0] ADDR_DBE_FLOW = 12'h0A0;
  localparam logic [11:0] ADDR_DBE_RECV = 12'h0A4;
  localparam logic [11:0] ADDR_HOLD_S = 12'h0A8;
  localparam logic [11:0] ADDR_HOLD_R = 12'h0AC;
  localparam logic [11:0] ADDR_HOLD_E = 12'h0B0;

  // Blocks by addr[11:7]: staged parameters, active parameters, and the error
  // counters by addr[11:9] with the source in addr[8:6]
  localparam logic [4:0] BLOCK_STAGED = 5'b00100;
  localparam logic [4:0] BLOCK_ACTIVE = 5'b00110;
  localparam logic [2:0] BLOCK_COUNTERS = 3'b010;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_LOG_FILLED = 0;
  localparam int unsigned IRQ_LOG_DROPPED = 1;
  localparam int unsigned IRQ_DBE = 2;

  logic                                    write;
  // Every register is word aligned, so the two low address bits are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [      AXI_AW-1:0]       write_addr;
  logic           [      AXI_AW-1:0]       read_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [            31:0]       write_data;
  logic           [             3:0]       write_strb;
  logic                                    write_error;
  logic           [            31:0]       read_data;
  logic                                    read_error;
  logic           [            11:0]       write_offset;
  logic           [            11:0]       read_offset;
  logic                                    write_in_range;
  logic                                    read_in_range;

  logic           [             2:0]       irq_status_q;
  logic           [             2:0]       irq_enable_q;
  logic           [NUM_PORT_MAX-1:0]       mark_en_q;
  logic           [NUM_PORT_MAX-1:0]       stamp_en_q;
  logic           [            31:0]       arg0_q;
  logic           [            31:0]       arg1_q;
  logic           [            31:0]       rate_lo_q;
  logic           [            31:0]       rate_hi_q;
  logic           [             2:0]       irq_set;
  logic           [             2:0]       irq_clear;

  logic                                    cmd_write;
  logic                                    cmd_busy;
  logic                                    param_busy;
  logic                                    cmd_overrun;
  cs_cmd_status_e                          cmd_status;
  logic           [            15:0]       violations;
  // The status of a CTX_READ reaches CMD_STATUS through the sequencer.
  /* verilator lint_off UNUSEDSIGNAL */
  cs_s_done_t                              read_s;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [       ECE_W-1:0]       read_rx_ece;
  logic                                    check_start;
  logic                                    check_done;
  logic           [            15:0]       check_violations;
  logic                                    commit;
  logic                                    pop;
  logic                                    pop_done;
  logic                                    pop_empty;

  logic                                    param_write;
  logic           [            31:0]       param_read_data;

  logic           [NUM_REPORTER-1:0]       err_valid;
  cs_err_t        [NUM_REPORTER-1:0]       err;
  logic           [NUM_REPORTER-1:0]       err_valid_q;
  cs_err_t        [NUM_REPORTER-1:0]       err_q;
  cs_source_e     [NUM_REPORTER-1:0]       err_source;
  cs_cause_e      [NUM_REPORTER-1:0]       err_cause;
  logic           [             2:0]       ecc_sbe_q;
  logic           [             2:0]       ecc_dbe_q;
  logic                                    hold_s_q;
  logic                                    hold_r_q;
  logic                                    hold_e_q;
  logic                                    scrub_starved_s_q;
  logic                                    scrub_starved_r_q;
  logic           [            31:0]       error_count;
  logic           [             2:0][31:0] sbe_count;
  logic           [             2:0][31:0] dbe_count;
  logic           [            31:0]       hold_s_count;
  logic           [            31:0]       hold_r_count;
  logic           [            31:0]       hold_e_count;
  logic                                    entry_valid;
  cs_err_t                                 entry;
  logic           [            15:0]       entry_repeat;
  logic           [     LEVEL_W-1:0]       log_level;
  logic           [            31:0]       dropped_count;
  logic                                    log_filled;
  logic                                    log_dropped;

  // Bus
  cs_csr_axi #(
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
      .write_o        (write),
      .write_addr_o   (write_addr),
      .write_data_o   (write_data),
      .write_strb_o   (write_strb),
      .write_error_i  (write_error),
      .read_addr_o    (read_addr),
      .read_data_i    (read_data),
      .read_error_i   (read_error)
  );

  // Word offsets. Address bits above the 4 KiB map must be zero, and the two
  // low bits are ignored.
  if (AXI_AW > 12) begin : g_wide_address
    assign write_in_range = write_addr[AXI_AW-1:12] == '0;
    assign read_in_range  = read_addr[AXI_AW-1:12] == '0;
  end else begin : g_map_address
    assign write_in_range = 1'b1;
    assign read_in_range  = 1'b1;
  end

  assign write_offset = {write_addr[11:2], 2'b00};
  assign read_offset  = {read_addr[11:2], 2'b00};

  // Address map
  function automatic logic mapped(logic [11:0] offset);
    unique case (offset)
      ADDR_ID, ADDR_STATUS, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_MARK_EN, ADDR_STAMP_EN,
      ADDR_CMD_ARG0, ADDR_CMD_ARG1, ADDR_CMD_RATE_LO, ADDR_CMD_RATE_HI, ADDR_CMD,
      ADDR_CMD_STATUS, ADDR_RES_R_LO, ADDR_RES_R_HI, ADDR_RES_ECE, ADDR_RES_AGE_FB_LO,
      ADDR_RES_AGE_FB_HI, ADDR_RES_AGE_LOC_LO, ADDR_RES_AGE_LOC_HI, ADDR_RES_AGE_CAP_LO,
      ADDR_RES_AGE_CAP_HI, ADDR_RES_AGE_CTRL_LO, ADDR_RES_AGE_CTRL_HI, ADDR_ERR_INFO,
      ADDR_ERR_INDEX, ADDR_ERR_T_LO, ADDR_ERR_T_HI, ADDR_LOG_DROPPED, ADDR_LOG_LEVEL,
      ADDR_SBE_SEND, ADDR_SBE_FLOW, ADDR_SBE_RECV, ADDR_DBE_SEND, ADDR_DBE_FLOW, ADDR_DBE_RECV,
      ADDR_HOLD_S, ADDR_HOLD_R, ADDR_HOLD_E:
      return 1'b1;
      default:
      return offset[11:7] == BLOCK_STAGED || offset[11:7] == BLOCK_ACTIVE
          || (offset[11:9] == BLOCK_COUNTERS && offset[8:6] < 3'(NUM_SOURCE));
    endcase
  endfunction

  // Write decode. Writes to read-only registers are ignored.
  always_comb begin
    write_error = write && !(write_in_range && mapped(write_offset));
    irq_clear   = '0;
    cmd_write   = 1'b0;
    param_write = 1'b0;
    if (write && !write_error) begin
      if (write_offset == ADDR_IRQ_STATUS && write_strb[0]) begin
        irq_clear = write_data[2:0];
      end
      if (write_offset == ADDR_CMD) begin
        cmd_write = write_strb[0];
      end
      // The staged set is frozen from a PARAM_LOAD write to its end
      if (write_offset[11:7] == BLOCK_STAGED) begin
        write_error = param_busy;
        param_write = !param_busy;
      end
    end
  end

  // Byte-enabled registers
  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] strobes);
    logic [31:0] merged = old_value;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (strobes[byte_index]) begin
        merged[8*byte_index+:8] = new_value[8*byte_index+:8];
      end
    end
    return merged;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      mark_en_q    <= '1;
      stamp_en_q   <= '1;
      arg0_q       <= '0;
      arg1_q       <= '0;
      rate_lo_q    <= '0;
      rate_hi_q    <= '0;
    end else if (write && write_in_range) begin
      unique case (write_offset)
        ADDR_IRQ_ENABLE: irq_enable_q <= 3'(merge_bytes(32'(irq_enable_q), write_data, write_strb));
        ADDR_MARK_EN:
        mark_en_q <= NUM_PORT_MAX'(merge_bytes(32'(mark_en_q), write_data, write_strb));
        ADDR_STAMP_EN:
        stamp_en_q <= NUM_PORT_MAX'(merge_bytes(32'(stamp_en_q), write_data, write_strb));
        ADDR_CMD_ARG0: arg0_q <= merge_bytes(arg0_q, write_data, write_strb) & 32'h0037_0FFF;
        ADDR_CMD_ARG1: arg1_q <= merge_bytes(arg1_q, write_data, write_strb) & 32'h0000_3FFF;
        ADDR_CMD_RATE_LO: rate_lo_q <= merge_bytes(rate_lo_q, write_data, write_strb);
        ADDR_CMD_RATE_HI:
        rate_hi_q <= merge_bytes(rate_hi_q, write_data, write_strb) & 32'h0000_003F;
        default: ;
      endcase
    end
  end

  assign mark_en_o  = mark_en_q;
  assign stamp_en_o = stamp_en_q;

  // Interrupt. An event in the cycle of a clear wins.
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_LOG_FILLED] = log_filled;
    irq_set[IRQ_LOG_DROPPED] = log_dropped;
    irq_set[IRQ_DBE] = |ecc_dbe_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // Commands
  cs_csr_cmd #(
      .CFG(CFG)
  ) u_cmd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .write_i       (cmd_write),
      .code_i        (write_data[3:0]),
      .ctx_i         (arg0_q[CTX_W-1:0]),
      .flow_i        (arg1_q[FLOW_W-1:0]),
      .port_i        (arg0_q[16+:PORT_W]),
      .mode_i        (arg0_q[21:20]),
      .rate_i        ({rate_hi_q[RATE_INT_W-33:0], rate_lo_q}),
      .busy_o        (cmd_busy),
      .param_busy_o  (param_busy),
      .overrun_o     (cmd_overrun),
      .status_o      (cmd_status),
      .violations_o  (violations),
      .cmd_valid_o   (cmd_valid_o),
      .cmd_s_en_o    (cmd_s_en_o),
      .cmd_s_o       (cmd_s_o),
      .cmd_r_en_o    (cmd_r_en_o),
      .cmd_r_o       (cmd_r_o),
      .cmd_accept_i  (cmd_accept_i),
      .s_done_valid_i(s_done_valid_i),
      .s_done_i      (s_done_i),
      .r_done_valid_i(r_done_valid_i),
      .r_done_i      (r_done_i),
      .read_s_o      (read_s),
      .read_rx_ece_o (read_rx_ece),
      .check_start_o (check_start),
      .check_done_i  (check_done),
      .violations_i  (check_violations),
      .quiesce_req_o (quiesce_req_o),
      .quiesce_ack_i (quiesce_ack_i),
      .commit_o      (commit),
      .pop_o         (pop),
      .pop_done_i    (pop_done),
      .pop_empty_i   (pop_empty)
  );

  // Parameter sets
  cs_csr_param u_param (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (param_write),
      .write_index_i(write_offset[6:2]),
      .write_data_i (write_data),
      .write_strb_i (write_strb),
      .read_active_i(read_offset[8]),
      .read_index_i (read_offset[6:2]),
      .read_data_o  (param_read_data),
      .check_start_i(check_start),
      .check_done_o (check_done),
      .violations_o (check_violations),
      .commit_i     (commit),
      .params_o     (params_o),
      .derived_o    (derived_o)
  );

  // Error reports, registered once
  assign err_valid = {r_err_valid_i, s_err_valid_i, evq_err_valid_i};
  assign err       = {r_err_i, s_err_i, evq_err_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
      ecc_sbe_q   <= '0;
      ecc_dbe_q   <= '0;
      hold_s_q    <= 1'b0;
      hold_r_q    <= 1'b0;
      hold_e_q    <= 1'b0;
      scrub_starved_s_q <= 1'b0;
      scrub_starved_r_q <= 1'b0;
    end else begin
      err_valid_q <= err_valid;
      ecc_sbe_q   <= ecc_sbe_i;
      ecc_dbe_q   <= ecc_dbe_i;
      hold_s_q    <= hold_s_i;
      hold_r_q    <= hold_r_i;
      hold_e_q    <= hold_e_i;
      scrub_starved_s_q <= scrub_starved_s_i;
      scrub_starved_r_q <= scrub_starved_r_i;
    end
  end

  for (genvar reporter = 0; reporter < NUM_REPORTER; reporter++) begin : g_report
    always_ff @(posedge clk_i) begin
      if (err_valid[reporter]) begin
        err_q[reporter] <= err[reporter];
      end
    end

    assign err_source[reporter] = err_q[reporter].source;
    assign err_cause[reporter]  = err_q[reporter].cause;
  end

  cs_csr_stats #(
      .NUM_REPORTER(NUM_REPORTER)
  ) u_stats (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .err_valid_i   (err_valid_q),
      .err_source_i  (err_source),
      .err_cause_i   (err_cause),
      .ecc_sbe_i     (ecc_sbe_q),
      .ecc_dbe_i     (ecc_dbe_q),
      .hold_s_i      (hold_s_q),
      .hold_r_i      (hold_r_q),
      .hold_e_i      (hold_e_q),
      .read_source_i (read_offset[8:6]),
      .read_cause_i  (read_offset[5:2]),
      .read_count_o  (error_count),
      .sbe_count_o   (sbe_count),
      .dbe_count_o   (dbe_count),
      .hold_s_count_o(hold_s_count),
      .hold_r_count_o(hold_r_count),
      .hold_e_count_o(hold_e_count)
  );

  cs_csr_log #(
      .NUM_REPORTER(NUM_REPORTER),
      .DEPTH       (CFG.log_depth)
  ) u_log (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .err_valid_i    (err_valid_q),
      .err_i          (err_q),
      .pop_i          (pop),
      .pop_done_o     (pop_done),
      .pop_empty_o    (pop_empty),
      .entry_valid_o  (entry_valid),
      .entry_o        (entry),
      .entry_repeat_o (entry_repeat),
      .level_o        (log_level),
      .dropped_count_o(dropped_count),
      .filled_o       (log_filled),
      .dropped_o      (log_dropped)
  );

  // Read decode
  always_comb begin
    read_data  = '0;
    read_error = !(read_in_range && mapped(read_offset));
    if (!read_error) begin
      unique case (read_offset)
        ADDR_ID: read_data = BLOCK_ID;
        ADDR_STATUS: begin
          read_data[0] = init_done_i;
          read_data[1] = cmd_busy;
          read_data[2] = param_busy;
          read_data[3] = log_level != '0;
          read_data[4] = irq_status_q[IRQ_LOG_DROPPED];
          read_data[5] = irq_status_q[IRQ_DBE];
          read_data[6] = cmd_overrun;
          read_data[7] = scrub_starved_s_q;
          read_data[8] = scrub_starved_r_q;
        end
        ADDR_IRQ_STATUS: read_data[2:0] = irq_status_q;
        ADDR_IRQ_ENABLE: read_data[2:0] = irq_enable_q;
        ADDR_MARK_EN: read_data[NUM_PORT_MAX-1:0] = mark_en_q;
        ADDR_STAMP_EN: read_data[NUM_PORT_MAX-1:0] = stamp_en_q;
        ADDR_CMD_ARG0: read_data = arg0_q;
        ADDR_CMD_ARG1: read_data = arg1_q;
        ADDR_CMD_RATE_LO: read_data = rate_lo_q;
        ADDR_CMD_RATE_HI: read_data = rate_hi_q;
        ADDR_CMD: ;
        ADDR_CMD_STATUS: begin
          read_data[3:0]   = cmd_status;
          read_data[8]     = cmd_busy;
          read_data[31:16] = violations;
        end
        ADDR_RES_R_LO: read_data = read_s.r[31:0];
        ADDR_RES_R_HI: read_data[RATE_W-33:0] = read_s.r[RATE_W-1:32];
        ADDR_RES_ECE: begin
          read_data[ECE_W-1:0] = read_s.tx_ece;
          read_data[16+:ECE_W] = read_rx_ece;
          read_data[31:30]     = read_s.regime;
        end
        ADDR_RES_AGE_FB_LO: read_data = read_s.age_fb[31:0];
        ADDR_RES_AGE_FB_HI: read_data = read_s.age_fb[63:32];
        ADDR_RES_AGE_LOC_LO: read_data = read_s.age_loc[31:0];
        ADDR_RES_AGE_LOC_HI: read_data = read_s.age_loc[63:32];
        ADDR_RES_AGE_CAP_LO: read_data = read_s.age_cap[31:0];
        ADDR_RES_AGE_CAP_HI: read_data = read_s.age_cap[63:32];
        ADDR_RES_AGE_CTRL_LO: read_data = read_s.age_ctrl[31:0];
        ADDR_RES_AGE_CTRL_HI: read_data = read_s.age_ctrl[63:32];
        ADDR_ERR_INFO: begin
          read_data[3:0]  = entry.cause;
          read_data[6:4]  = entry.source;
          read_data[23:8] = entry_repeat;
          read_data[31]   = entry_valid;
        end
        ADDR_ERR_INDEX: read_data[FLOW_W-1:0] = entry.index;
        ADDR_ERR_T_LO: read_data = entry.t_ns[31:0];
        ADDR_ERR_T_HI: read_data = entry.t_ns[63:32];
        ADDR_LOG_DROPPED: read_data = dropped_count;
        ADDR_LOG_LEVEL: read_data = 32'(log_level);
        ADDR_SBE_SEND: read_data = sbe_count[RAM_SEND];
        ADDR_SBE_FLOW: read_data = sbe_count[RAM_FLOW];
        ADDR_SBE_RECV: read_data = sbe_count[RAM_RECV];
        ADDR_DBE_SEND: read_data = dbe_count[RAM_SEND];
        ADDR_DBE_FLOW: read_data = dbe_count[RAM_FLOW];
        ADDR_DBE_RECV: read_data = dbe_count[RAM_RECV];
        ADDR_HOLD_S: read_data = hold_s_count;
        ADDR_HOLD_R: read_data = hold_r_count;
        ADDR_HOLD_E: read_data = hold_e_count;
        default: read_data = (read_offset[11:9] == BLOCK_COUNTERS) ? error_count : param_read_data;
      endcase
    end
  end

  // Assertions
`ifndef SYNTHESIS
  if (AXI_AW < 12) begin : g_size_check
    $error("cs_csr needs AXI_AW >= 12");
  end

  for (genvar reporter = 0; reporter < 4; reporter++) begin : g_check_source
    channel_source_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        err_valid_q[reporter] |-> err_q[reporter].source == cs_source_e'(reporter))
    else $error("channel check %0d reported another source", reporter);
  end

  s_lane_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_q[4] |-> err_q[4].source inside {SRC_SEND, SRC_FB, SRC_SLANE})
  else $error("S-lane error record with a source of another lane");

  r_lane_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_q[5] |-> err_q[5].source inside {SRC_RX, SRC_RLANE})
  else $error("R-lane error record with a source of another lane");

  reports_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {err_valid_q, ecc_sbe_q, ecc_dbe_q, hold_s_q, hold_r_q, hold_e_q}
  ))
  else $error("error or event input unknown");
`endif

endmodule
