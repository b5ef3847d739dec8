// Statistics counters and headroom peaks.
//
// The input events, the XOFF state, the RAM error pulses and the error
// records are registered once and then counted, one saturating counter per
// register, so every event of a cycle is counted in the next. Reset and soft
// reset clear every counter and peak.
module cs_bm_csr_stats
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT,
    localparam int unsigned REG_AW = 13
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  soft_reset_i,
    // Events
    input  logic                                                  in_event_valid_i,
    input  cs_bm_in_event_t                                       in_event_i,
    input  logic            [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0] xoff_i,
    // Only the headroom use is read, for the peaks
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_bm_occ_t                                            occ_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [              1:0]                   queue_sbe_i,
    input  logic                                                  free_sbe_i,
    input  logic                                                  queue_err_valid_i,
    input  cs_bm_err_t                                            queue_err_i,
    input  logic                                                  free_err_valid_i,
    // A free list record is counted by its code, and every register is word
    // aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  cs_bm_err_t                                            free_err_i,
    // Register read, one register after the address
    input  logic            [       REG_AW-1:0]                   read_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [             31:0]                   read_data_o
);

  localparam int unsigned NI = CFG.num_input;
  localparam int unsigned NP = CFG.num_prio;
  localparam int unsigned LOST_ADD_W = COUNT_W + 1;

  // RAM error counters at 0x050 to 0x068, by word
  localparam int unsigned RAM_SBE_LINK = 0;
  localparam int unsigned RAM_SBE_PKT = 1;
  localparam int unsigned RAM_SBE_FREE = 2;
  localparam int unsigned RAM_DBE_LINK = 3;
  localparam int unsigned RAM_DBE_PKT = 4;
  localparam int unsigned RAM_DBE_FREE = 5;
  localparam int unsigned NUM_RAM_COUNT = 6;
  localparam logic [9:0] WORD_SBE_LINK = 10'h014;
  localparam logic [9:0] WORD_SBE_PKT = 10'h015;
  localparam logic [9:0] WORD_SBE_FREE = 10'h016;
  localparam logic [9:0] WORD_DBE_LINK = 10'h017;
  localparam logic [9:0] WORD_DBE_PKT = 10'h018;
  localparam logic [9:0] WORD_DBE_FREE = 10'h019;
  localparam logic [9:0] WORD_LOST = 10'h01A;

  // Per input counters at 0x1940, 0x1980, 0x19C0 and 0x1A00
  localparam int unsigned INPUT_HEADROOM_OVF = 0;
  localparam int unsigned INPUT_CREDIT_VIOL = 1;
  localparam int unsigned INPUT_MALFORMED = 2;
  localparam int unsigned INPUT_DISABLED = 3;
  localparam int unsigned NUM_INPUT_COUNT = 4;

  typedef logic [NUM_INPUT_MAX*NUM_PRIO_MAX-1:0][31:0] entry_words_t;

  logic                                                           in_event_valid_q;
  cs_bm_in_event_t                                                in_event_q;
  logic            [  NUM_INPUT_MAX-1:0][ NUM_PRIO_MAX-1:0]       xoff_q;
  // Only the rises of the configured entries are counted
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [  NUM_INPUT_MAX-1:0][ NUM_PRIO_MAX-1:0]       xoff_rise;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [                1:0]                          queue_sbe_q;
  logic                                                           free_sbe_q;
  logic                                                           queue_err_valid_q;
  // Of a queue record only the code and the cells lost are counted
  /* verilator lint_off UNUSEDSIGNAL */
  cs_bm_err_t                                                     queue_err_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                           free_err_valid_q;
  logic            [  NUM_RAM_COUNT-1:0]                          ram_event;
  logic            [     LOST_ADD_W-1:0]                          lost_add;

  entry_words_t                                                   admitted;
  entry_words_t                                                   dropped;
  entry_words_t                                                   xoff_count;
  entry_words_t                                                   headroom_peak;
  logic            [NUM_INPUT_COUNT-1:0][NUM_INPUT_MAX-1:0][31:0] input_count;
  logic            [  NUM_RAM_COUNT-1:0][             31:0]       ram_count;
  logic            [               31:0]                          lost_count;
  logic            [               31:0]                          read_data_q;

  // Event registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_event_valid_q  <= 1'b0;
      in_event_q        <= '0;
      xoff_q            <= '0;
      queue_sbe_q       <= '0;
      free_sbe_q        <= 1'b0;
      queue_err_valid_q <= 1'b0;
      queue_err_q       <= '0;
      free_err_valid_q  <= 1'b0;
    end else begin
      in_event_valid_q  <= in_event_valid_i && !soft_reset_i;
      in_event_q        <= in_event_i;
      xoff_q            <= xoff_i;
      queue_sbe_q       <= soft_reset_i ? '0 : queue_sbe_i;
      free_sbe_q        <= free_sbe_i && !soft_reset_i;
      queue_err_valid_q <= queue_err_valid_i && !soft_reset_i;
      queue_err_q       <= queue_err_i;
      free_err_valid_q  <= free_err_valid_i && free_err_i.code == BERR_FREE_DBE && !soft_reset_i;
    end
  end

  // The XOFF state is followed through a soft reset, so a priority that
  // stays in XOFF across it is not counted again
  assign xoff_rise = xoff_i & ~xoff_q;

  // Per input and priority
  for (genvar i = 0; i < NUM_INPUT_MAX; i++) begin : g_input
    for (genvar p = 0; p < NUM_PRIO_MAX; p++) begin : g_prio
      localparam int unsigned K = NUM_PRIO_MAX * i + p;

      if (i < NI && p < NP) begin : g_live
        logic here;
        logic [COUNT_W-1:0] peak_q;

        assign here = in_event_valid_q && 32'(in_event_q.input_idx) == i
            && 32'(in_event_q.prio) == p;

        cs_bm_csr_counter u_admitted (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .clear_i(soft_reset_i),
            .add_i  (here && in_event_q.kind == IEV_ADMIT),
            .count_o(admitted[K])
        );

        cs_bm_csr_counter u_dropped (
            .clk_i(clk_i),
            .rst_ni(rst_ni),
            .clear_i(soft_reset_i),
            .add_i  (here && (in_event_q.kind == IEV_LOSSY || in_event_q.kind == IEV_HEADROOM
                || in_event_q.kind == IEV_CREDIT)),
            .count_o(dropped[K])
        );

        cs_bm_csr_counter u_xoff (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .clear_i(soft_reset_i),
            .add_i  (xoff_rise[i][p] && !soft_reset_i),
            .count_o(xoff_count[K])
        );

        // Headroom peak
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            peak_q <= '0;
          end else if (soft_reset_i) begin
            peak_q <= '0;
          end else if (occ_i.headroom_use[i][p] > peak_q) begin
            peak_q <= occ_i.headroom_use[i][p];
          end
        end

        assign headroom_peak[K] = 32'(peak_q);
      end else begin : g_unused
        assign admitted[K]      = '0;
        assign dropped[K]       = '0;
        assign xoff_count[K]    = '0;
        assign headroom_peak[K] = '0;
      end
    end
  end

  // Per input
  for (genvar i = 0; i < NUM_INPUT_MAX; i++) begin : g_input_count
    if (i < NI) begin : g_live
      logic here;
      logic [NUM_INPUT_COUNT-1:0] add;

      assign here = in_event_valid_q && 32'(in_event_q.input_idx) == i;
      assign add[INPUT_HEADROOM_OVF] = here && in_event_q.kind == IEV_HEADROOM;
      assign add[INPUT_CREDIT_VIOL] = here && in_event_q.kind == IEV_CREDIT;
      // A sop that is admitted and cut or overlong at once comes as IEV_ADMIT
      // with its malformed kind, and counts here as well as in ADMITTED.
      assign add[INPUT_MALFORMED] = here
          && (in_event_q.kind == IEV_MALFORMED || in_event_q.malformed != MAL_NONE);
      assign add[INPUT_DISABLED] = here && in_event_q.kind == IEV_DISABLED;

      for (genvar c = 0; c < NUM_INPUT_COUNT; c++) begin : g_count
        cs_bm_csr_counter u_count (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .clear_i(soft_reset_i),
            .add_i  (add[c]),
            .count_o(input_count[c][i])
        );
      end
    end else begin : g_unused
      for (genvar c = 0; c < NUM_INPUT_COUNT; c++) begin : g_count
        assign input_count[c][i] = '0;
      end
    end
  end

  // RAM errors and lost cells
  assign ram_event[RAM_SBE_LINK] = queue_sbe_q[0];
  assign ram_event[RAM_SBE_PKT] = queue_sbe_q[1];
  assign ram_event[RAM_SBE_FREE] = free_sbe_q;
  assign ram_event[RAM_DBE_LINK] = queue_err_valid_q && queue_err_q.code == BERR_LINK_DBE;
  assign ram_event[RAM_DBE_PKT] = queue_err_valid_q && queue_err_q.code == BERR_PKT_DBE;
  assign ram_event[RAM_DBE_FREE] = free_err_valid_q;

  assign lost_add = ((ram_event[RAM_DBE_LINK] || ram_event[RAM_DBE_PKT]) ?
      LOST_ADD_W'(queue_err_q.count) : '0) + LOST_ADD_W'(free_err_valid_q);

  for (genvar c = 0; c < NUM_RAM_COUNT; c++) begin : g_ram_count
    cs_bm_csr_counter u_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(soft_reset_i),
        .add_i  (ram_event[c]),
        .count_o(ram_count[c])
    );
  end

  cs_bm_csr_counter #(
      .ADD_W(LOST_ADD_W)
  ) u_lost (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(soft_reset_i),
      .add_i  (lost_add),
      .count_o(lost_count)
  );

  // Read port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else begin
      read_data_q <= '0;
      if (read_addr_i[12]) begin
        if (read_addr_i[11:10] == 2'b00) begin
          case (read_addr_i[9:8])
            2'd0: read_data_q <= admitted[read_addr_i[7:2]];
            2'd1: read_data_q <= dropped[read_addr_i[7:2]];
            2'd2: read_data_q <= xoff_count[read_addr_i[7:2]];
            default: read_data_q <= headroom_peak[read_addr_i[7:2]];
          endcase
        end else if (read_addr_i[11:8] == 4'h9 && read_addr_i[7:6] != 2'b00
                     && !read_addr_i[5]) begin
          read_data_q <= input_count[read_addr_i[7:6]-1'b1][read_addr_i[4:2]];
        end else if (read_addr_i[11:5] == 7'b1010_000) begin
          read_data_q <= input_count[INPUT_DISABLED][read_addr_i[4:2]];
        end
      end else begin
        case (read_addr_i[11:2])
          WORD_SBE_LINK: read_data_q <= ram_count[RAM_SBE_LINK];
          WORD_SBE_PKT:  read_data_q <= ram_count[RAM_SBE_PKT];
          WORD_SBE_FREE: read_data_q <= ram_count[RAM_SBE_FREE];
          WORD_DBE_LINK: read_data_q <= ram_count[RAM_DBE_LINK];
          WORD_DBE_PKT:  read_data_q <= ram_count[RAM_DBE_PKT];
          WORD_DBE_FREE: read_data_q <= ram_count[RAM_DBE_FREE];
          WORD_LOST:     read_data_q <= lost_count;
          default:       read_data_q <= '0;
        endcase
      end
    end
  end

  assign read_data_o = read_data_q;

  // Assertions
`ifndef SYNTHESIS
  event_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_event_valid_i))
  else $error("input event valid unknown");

  event_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_event_valid_i |-> 32'(in_event_i.input_idx) < NI
      && (in_event_i.kind inside {IEV_MALFORMED, IEV_DISABLED} || 32'(in_event_i.prio) < NP)
      && in_event_i.kind != IEV_NONE)
  else $error("input event outside the configured counts");

  queue_err_code_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_err_valid_i |-> queue_err_i.code inside {BERR_LINK_DBE, BERR_PKT_DBE})
  else $error("queue error record with code %0d", queue_err_i.code);
`endif

endmodule
