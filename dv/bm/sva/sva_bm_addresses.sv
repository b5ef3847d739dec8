// addresses proof, simulation form: no cell address is lost or handed out twice
module sva_bm_addresses
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT,
    localparam int unsigned FRESH_W = $clog2(CFG.num_cell + 1)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              soft_reset,
    input logic                              enq_rsp_valid_o,
    input cs_bm_enq_rsp_t                    enq_rsp_o,
    input logic                              deq_valid_o,
    input cs_bm_deq_t                        deq_o,
    input logic                              free_ready,
    input logic                [ ADDR_W-1:0] free_addr,
    input logic                              free_take,
    input logic                              link_wr_valid,
    input cs_bm_link_wr_t                    link_wr,
    input logic                              append_valid,
    input cs_bm_pkt_t                        append,
    input logic                              free_valid,
    input cs_bm_free_t                       free,
    input cs_bm_queue_status_t               queue_status,
    input logic                [FRESH_W-1:0] fresh,
    input logic                [FRESH_W-1:0] fill,
    input logic                [        1:0] pending,
    input logic                [        3:0] prefetch_count,
    input int                                delay_count,
    input int                                lost_count
);

  localparam int unsigned NC = CFG.num_cell;

  typedef enum logic [1:0] {
    OWN_FREE,
    OWN_AHEAD,
    OWN_STORED,
    OWN_QUEUED
  } owner_e;

  // Shadow owner, input and queue of every address, and the cycle of its
  // last deq. Ages run on through a soft reset, so an address freed just
  // before one is still checked against free_delay.
  owner_e               owner         [           NC];
  logic   [INPUT_W-1:0] cell_input    [           NC];
  logic   [ PORT_W-1:0] cell_port     [           NC];
  logic   [ PRIO_W-1:0] cell_prio     [           NC];
  longint               freed_at      [           NC];
  longint               now;

  logic                 take_bad_q;
  logic                 store_bad_q;
  logic                 append_bad_q;
  logic                 free_bad_q;
  logic                 reuse_early_q;
  string                detail_q;

  int                   free_count;
  int                   queued_count  [NUM_QUEUE_MAX];
  int                   list_count;

  always @(posedge clk_i or negedge rst_ni) begin
    int unsigned a;
    int          stored;
    if (!rst_ni) begin
      for (int n = 0; n < NC; n++) begin
        owner[n]    = OWN_FREE;
        freed_at[n] = -longint'(CFG.free_delay);
      end
      now = 0;
      take_bad_q    <= 1'b0;
      store_bad_q   <= 1'b0;
      append_bad_q  <= 1'b0;
      free_bad_q    <= 1'b0;
      reuse_early_q <= 1'b0;
    end else begin
      take_bad_q    <= 1'b0;
      store_bad_q   <= 1'b0;
      append_bad_q  <= 1'b0;
      free_bad_q    <= 1'b0;
      reuse_early_q <= 1'b0;
      now = now + 1;

      // A cell sent on deq goes back to the free list
      if (free_valid) begin
        a = int'(free.addr);
        if (a >= NC || owner[a] != OWN_QUEUED || cell_port[a] != deq_o.port
            || cell_prio[a] != deq_o.prio || cell_input[a] != free.input_idx
            || free.prio != deq_o.prio || free.addr != deq_o.addr || !deq_valid_o) begin
          free_bad_q <= 1'b1;
          detail_q <= $sformatf(
              "deq of address %0d, which queue %0d.%0d does not hold", a, deq_o.port, deq_o.prio
          );
        end else begin
          owner[a]    = OWN_FREE;
          freed_at[a] = now;
        end
      end

      // A stored cell takes its input's address ahead, no sooner than
      // free_delay cycles after that address was last sent
      if (enq_rsp_valid_o && !enq_rsp_o.drop) begin
        a = int'(enq_rsp_o.addr);
        if (a >= NC || owner[a] != OWN_AHEAD || !link_wr_valid || link_wr.addr != enq_rsp_o.addr) begin
          store_bad_q <= 1'b1;
          detail_q <= $sformatf("cell stored at address %0d, which was not handed out", a);
        end else begin
          owner[a]      = OWN_STORED;
          cell_input[a] = enq_rsp_o.input_idx;
          if (now - freed_at[a] < longint'(CFG.free_delay)) begin
            reuse_early_q <= 1'b1;
            detail_q <= $sformatf(
                "address %0d stored %0d cycles after its deq", a, now - freed_at[a]
            );
          end
        end
      end else if (link_wr_valid) begin
        store_bad_q <= 1'b1;
        detail_q <= "cell link written without a stored cell";
      end

      // An append moves the stored cells of its input into its queue
      if (append_valid) begin
        stored = 0;
        for (int n = 0; n < NC; n++) begin
          if (owner[n] == OWN_STORED && cell_input[n] == append.input_idx) begin
            owner[n]     = OWN_QUEUED;
            cell_port[n] = append.port;
            cell_prio[n] = append.prio;
            stored++;
          end
        end
        if (stored != int'(append.cells) || int'(append.first) >= NC
            || owner[int'(append.first) % NC] != OWN_QUEUED) begin
          append_bad_q <= 1'b1;
          detail_q <= $sformatf(
              "append of %0d cells from input %0d, which stored %0d",
              append.cells,
              append.input_idx,
              stored
          );
        end
      end

      // A take hands out an address from the free list
      if (free_take) begin
        a = int'(free_addr);
        if (!free_ready || a >= NC || owner[a] != OWN_FREE) begin
          take_bad_q <= 1'b1;
          detail_q   <= $sformatf("address %0d handed out while in use", a);
        end else begin
          owner[a] = OWN_AHEAD;
        end
      end

      // A soft reset empties the queues and restarts the free list
      if (soft_reset) begin
        for (int n = 0; n < NC; n++) owner[n] = OWN_FREE;
      end
    end
  end

  always_comb begin
    free_count = 0;
    for (int q = 0; q < NUM_QUEUE_MAX; q++) queued_count[q] = 0;
    for (int n = 0; n < NC; n++) begin
      if (owner[n] == OWN_FREE) free_count++;
      if (owner[n] == OWN_QUEUED) queued_count[queue_of(cell_port[n], cell_prio[n])]++;
    end
    list_count = NC - int'(fresh) + int'(fill) + int'(pending[0]) + int'(pending[1])
        + int'(prefetch_count) + delay_count + lost_count;
  end

  default clocking @(posedge clk_i);
  endclocking

  addresses_take_a :
  assert property (disable iff (!rst_ni) !take_bad_q)
  else $error("%s", detail_q);

  addresses_store_a :
  assert property (disable iff (!rst_ni) !store_bad_q && !reuse_early_q)
  else $error("%s", detail_q);

  addresses_append_a :
  assert property (disable iff (!rst_ni) !append_bad_q)
  else $error("%s", detail_q);

  addresses_free_a :
  assert property (disable iff (!rst_ni) !free_bad_q)
  else $error("%s", detail_q);

  // Every address the shadow calls free is in the free list or counted as
  // lost to a double-bit error, and every queue holds the cells the shadow
  // put there. A queue counts its cell on deq until the cycle after the deq.
  addresses_conserved_a :
  assert property (disable iff (!rst_ni || soft_reset) free_count == list_count)
  else $error("%0d addresses free, the free list holds %0d", free_count, list_count);

  for (genvar q = 0; q < NUM_QUEUE_MAX; q++) begin : g_queue
    addresses_queued_a :
    assert property (disable iff (!rst_ni || soft_reset)
        queued_count[q] == int'(queue_status.cells[q]))
    else
      $error(
          "queue %0d holds %0d cells, the shadow %0d",
          q,
          $sampled(
              queue_status.cells[q]
          ),
          $sampled(
              queued_count[q]
          )
      );
  end

endmodule

bind cs_bm_top sva_bm_addresses #(
    .CFG(CFG)
) u_sva_bm_addresses (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .soft_reset     (soft_reset),
    .enq_rsp_valid_o(enq_rsp_valid_o),
    .enq_rsp_o      (enq_rsp_o),
    .deq_valid_o    (deq_valid_o),
    .deq_o          (deq_o),
    .free_ready     (free_ready),
    .free_addr      (free_addr),
    .free_take      (free_take),
    .link_wr_valid  (link_wr_valid),
    .link_wr        (link_wr),
    .append_valid   (append_valid),
    .append         (append),
    .free_valid     (free_valid),
    .free           (free),
    .queue_status   (queue_status),
    .fresh          (u_freelist.fresh),
    .fill           (u_freelist.fill_q),
    .pending        (u_freelist.pending_q),
    .prefetch_count (u_freelist.prefetch_count),
    .delay_count    (u_freelist.delay_count),
    .lost_count     (u_freelist.lost_q)
);
