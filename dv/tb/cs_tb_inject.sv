// Stored-bit flips in the context RAMs, and probes of the row pointers and error reports
package cs_tb_inject_pkg;

  import cs_pkg::*;

  // One stored codeword bit of one block's RAM; the block is named by its num_ctx
  typedef struct {
    int unsigned num_ctx;
    cs_ram_e     ram;
    int unsigned row;
    int unsigned bit_index;
  } cs_flip_t;

  // A block as the memory-error tests see it, sampled at every falling edge
  class cs_tb_probe;
    event              sampled;
    logic [CTX_W-1:0]  scrub_send_idx;
    logic [FLOW_W-1:0] scrub_flow_idx;
    logic [CTX_W-1:0]  scrub_recv_idx;
    logic [FLOW_W-1:0] visit_flow_idx;
    logic [3:0]        evq_err_valid;
    cs_err_t           evq_err[4];
    logic              s_err_valid;
    cs_err_t           s_err;
    logic              r_err_valid;
    cs_err_t           r_err;
  endclass

  cs_flip_t flips[$];
  event flip_now;
  int unsigned flipped;
  cs_tb_probe probes[int unsigned];

  function automatic int unsigned row_words(cs_ram_e ram);
    case (ram)
      RAM_SEND: return SROW_WORDS;
      RAM_FLOW: return FROW_WORDS;
      default:  return RROW_WORDS;
    endcase
  endfunction

  // Flip the given codeword bits of one row, word w holding bits 72 * w (data
  // bit 0) to 72 * w + 71 (check bit 7). Call it at a falling edge, so the flips
  // land between two RAM reads. ok is clear when a bit has no macro tile.
  task automatic flip(int unsigned num_ctx, cs_ram_e ram, int unsigned row,
                      int unsigned bits[$], output bit ok);
    int unsigned count;
    foreach (bits[i]) flips.push_back('{num_ctx, ram, row, bits[i]});
    count = flipped;
    ->flip_now;
    #1ps;
    ok = flipped - count == bits.size();
    flips.delete();
  endtask

endpackage

// Bound into every testbench copy of the block; hierarchical names follow the
// context memory's "Error injection" section
module cs_tb_inject
  import cs_pkg::*;
  import cs_tb_inject_pkg::*;
#(
    parameter cs_cfg_t CFG = CS_CFG_DEFAULT
) ();

  localparam int unsigned MACRO_ROWS = 128;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned FLOP_LIMIT = 4096;

  localparam int unsigned SEND_W = SROW_WORDS * CODE_W;
  localparam int unsigned FLOW_W_CODE = FROW_WORDS * CODE_W;
  localparam int unsigned RECV_W = RROW_WORDS * CODE_W;

  localparam bit SEND_MACRO = CFG.num_ctx * SEND_W > FLOP_LIMIT;
  localparam bit FLOW_MACRO = CFG.num_flow * FLOW_W_CODE > FLOP_LIMIT;
  localparam bit RECV_MACRO = CFG.num_ctx * RECV_W > FLOP_LIMIT;

  localparam int unsigned CTX_BANKS = (CFG.num_ctx + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam int unsigned FLOW_BANKS = (CFG.num_flow + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam int unsigned SEND_SLICES = (SEND_W + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned FLOW_SLICES = (FLOW_W_CODE + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned RECV_SLICES = (RECV_W + MACRO_BITS - 1) / MACRO_BITS;

  cs_tb_probe probe;

  initial begin
    probe = new;
    probes[CFG.num_ctx] = probe;
  end

  function automatic bit wanted(cs_flip_t flip, cs_ram_e ram, int unsigned bank,
                                int unsigned slice);
    return flip.num_ctx == CFG.num_ctx && flip.ram == ram && flip.row / MACRO_ROWS == bank
        && flip.bit_index / MACRO_BITS == slice;
  endfunction

  // Flop RAMs are written from always_ff, which no other process may write, so
  // only macro tiles can be flipped. A flip in a flop RAM does not land and the
  // test that asked for it fails.

  // Sender RAM
  if (SEND_MACRO) begin : g_send
    for (genvar bank = 0; bank < CTX_BANKS; bank++) begin : g_bank
      for (genvar slice = 0; slice < SEND_SLICES; slice++) begin : g_slice
        always @(flip_now) begin
          int unsigned address;
          int unsigned position;
          foreach (flips[i]) begin
            if (wanted(flips[i], RAM_SEND, bank, slice)) begin
              address = flips[i].row % MACRO_ROWS;
              position = flips[i].bit_index % MACRO_BITS;
              u_dut.u_ctxmem.u_send_store.u_ram.g_macro.g_bank[bank].g_slice[slice].u_regfile
                  .memory[address][position] ^= 1'b1;
              flipped++;
            end
          end
        end
      end
    end
  end

  // Flow RAM
  if (FLOW_MACRO) begin : g_flow
    for (genvar bank = 0; bank < FLOW_BANKS; bank++) begin : g_bank
      for (genvar slice = 0; slice < FLOW_SLICES; slice++) begin : g_slice
        always @(flip_now) begin
          int unsigned address;
          int unsigned position;
          foreach (flips[i]) begin
            if (wanted(flips[i], RAM_FLOW, bank, slice)) begin
              address = flips[i].row % MACRO_ROWS;
              position = flips[i].bit_index % MACRO_BITS;
              u_dut.u_ctxmem.u_flow_store.u_ram.g_macro.g_bank[bank].g_slice[slice].u_regfile
                  .memory[address][position] ^= 1'b1;
              flipped++;
            end
          end
        end
      end
    end
  end

  // Receiver RAM
  if (RECV_MACRO) begin : g_recv
    for (genvar bank = 0; bank < CTX_BANKS; bank++) begin : g_bank
      for (genvar slice = 0; slice < RECV_SLICES; slice++) begin : g_slice
        always @(flip_now) begin
          int unsigned address;
          int unsigned position;
          foreach (flips[i]) begin
            if (wanted(flips[i], RAM_RECV, bank, slice)) begin
              address = flips[i].row % MACRO_ROWS;
              position = flips[i].bit_index % MACRO_BITS;
              u_dut.u_ctxmem.u_recv_store.u_ram.g_macro.g_bank[bank].g_slice[slice].u_regfile
                  .memory[address][position] ^= 1'b1;
              flipped++;
            end
          end
        end
      end
    end
  end

  // Scrub pointers, the visit pointer and the error reports as cs_csr takes them
  always @(negedge u_dut.clk_i) begin
    probe.scrub_send_idx = u_dut.u_ctxmem.scrub_send_idx_o;
    probe.scrub_flow_idx = u_dut.u_ctxmem.scrub_flow_idx_o;
    probe.scrub_recv_idx = u_dut.u_ctxmem.scrub_recv_idx_o;
    probe.visit_flow_idx = FLOW_W'(u_dut.u_ctxmem.visit_flow_q);
    probe.evq_err_valid = u_dut.u_csr.evq_err_valid_i;
    for (int s = 0; s < 4; s++) probe.evq_err[s] = u_dut.u_csr.evq_err_i[s];
    probe.s_err_valid = u_dut.u_csr.s_err_valid_i;
    probe.s_err = u_dut.u_csr.s_err_i;
    probe.r_err_valid = u_dut.u_csr.r_err_valid_i;
    probe.r_err = u_dut.u_csr.r_err_i;
    ->probe.sampled;
  end

endmodule

bind cs_tb_dut cs_tb_inject #(.CFG(CFG)) u_inject ();
