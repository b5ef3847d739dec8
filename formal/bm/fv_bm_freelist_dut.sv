// cs_bm_freelist at the formal size, with its FIFO, reads in flight and
// prefetch buffer brought out
module fv_bm_freelist_dut
  import cs_bm_pkg::*;
#(
    localparam cs_bm_cfg_t CFG = BM_CFG_FORMAL,
    localparam int unsigned NC = CFG.num_cell,
    localparam int unsigned SLOT_W = $clog2(NC),
    localparam int unsigned FRESH_W = $clog2(NC + 1),
    localparam int unsigned DELAY_STAGES = (CFG.free_delay > 4) ? CFG.free_delay - 4 : 1,
    localparam int unsigned PREFETCH_DEPTH = 8,
    localparam int unsigned PREFETCH_PTR_W = $clog2(PREFETCH_DEPTH),
    localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic              ready_o,
    output logic [ADDR_W-1:0] addr_o,
    input  logic              take_i,
    input  logic              free_valid_i,
    input  logic [ADDR_W-1:0] free_addr_i,
    output logic              err_valid_o,

    output logic [         FRESH_W-1:0]             fresh_o,
    output logic [    DELAY_STAGES-1:0]             delay_valid_o,
    output logic [    DELAY_STAGES-1:0][ADDR_W-1:0] delay_addr_o,
    output logic [          SLOT_W-1:0]             write_slot_o,
    output logic [          SLOT_W-1:0]             read_slot_o,
    output logic [         FRESH_W-1:0]             fill_o,
    output logic [              NC-1:0][ADDR_W-1:0] slot_addr_o,
    output logic [                 1:0]             pending_o,
    output logic [                 1:0][ADDR_W-1:0] pending_addr_o,
    output logic [  PREFETCH_DEPTH-1:0][ADDR_W-1:0] prefetch_o,
    output logic [  PREFETCH_PTR_W-1:0]             prefetch_head_o,
    output logic [  PREFETCH_PTR_W-1:0]             prefetch_tail_o,
    output logic                                    ram_read_o,
    output logic [PREFETCH_COUNT_W-1:0]             prefetch_count_o
);

  /* verilator lint_off PINCONNECTEMPTY */
  cs_bm_freelist #(
      .CFG(CFG)
  ) u_freelist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .soft_reset_i(1'b0),
      .ready_o     (ready_o),
      .addr_o      (addr_o),
      .take_i      (take_i),
      .free_valid_i(free_valid_i),
      .free_addr_i (free_addr_i),
      .err_valid_o (err_valid_o),
      .err_o       (),
      .sbe_o       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The FIFO's own four cycles count towards free_delay, so the formal size
  // has no delay stage.
  if (CFG.free_delay > 4) begin : g_delay
    assign delay_valid_o = u_freelist.g_delay.stage_valid_q;
    assign delay_addr_o  = u_freelist.g_delay.stage_addr_q;
  end else begin : g_no_delay
    assign delay_valid_o = '0;
    assign delay_addr_o  = '0;
  end

  assign fresh_o      = u_freelist.fresh;
  assign write_slot_o = u_freelist.write_slot_q;
  assign read_slot_o  = u_freelist.read_slot_q;
  assign fill_o       = u_freelist.fill_q;

  // Words of the RAM and of its two read registers, address bits only
  for (genvar s = 0; s < NC; s++) begin : g_slot
    assign slot_addr_o[s] = u_freelist.u_ram.g_flops.memory[s][ADDR_W-1:0];
  end

  assign pending_o         = u_freelist.pending_q;
  assign pending_addr_o[0] = u_freelist.u_ram.g_flops.memory_rdata_q[ADDR_W-1:0];
  assign pending_addr_o[1] = u_freelist.u_ram.rdata_q[ADDR_W-1:0];
  assign prefetch_o        = u_freelist.prefetch_q;
  assign prefetch_head_o   = u_freelist.prefetch_head;
  assign prefetch_tail_o   = u_freelist.prefetch_tail_q;
  assign ram_read_o        = u_freelist.u_ram.read_q;
  assign prefetch_count_o  = u_freelist.prefetch_count;

endmodule
