// Formal harness of cs_bm_freelist: the free list hands out only addresses
// that are free, each at least free_delay cycles after it was freed, and
// loses none. The solver picks one address, and the harness follows it:
// while free it is in exactly one place of the list, and while in use in none.
module fv_bm_addresses_freelist
  import cs_bm_pkg::*;
(
    input logic              clk_i,
    input logic              reset_i,
    input logic              take_i,
    input logic              free_valid_i,
    input logic [ADDR_W-1:0] free_addr_i,
    input logic [ADDR_W-1:0] watched_i
);

  localparam cs_bm_cfg_t CFG = BM_CFG_FORMAL;
  localparam int unsigned NC = CFG.num_cell;
  localparam int unsigned CELL_AW = $clog2(NC);
  localparam int unsigned SLOT_W = $clog2(NC);
  localparam int unsigned FRESH_W = $clog2(NC + 1);
  localparam int unsigned D = (CFG.free_delay > 4) ? CFG.free_delay - 4 : 0;
  localparam int unsigned DELAY_STAGES = (D > 0) ? D : 1;
  localparam int unsigned AGE_W = $clog2(CFG.free_delay + 1);
  localparam int unsigned COUNT_W6 = $clog2(NC + 1) + 1;
  // Depth of the free list's prefetch buffer
  localparam int unsigned PREFETCH_DEPTH = 8;
  localparam int unsigned PREFETCH_PTR_W = $clog2(PREFETCH_DEPTH);
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Design and environment
  // ---------------------------------------------------------------------------

  logic                                    rst_ni;
  logic                                    ready;
  logic [          ADDR_W-1:0]             addr;
  logic                                    err_valid;
  logic [         FRESH_W-1:0]             fresh;
  logic [    DELAY_STAGES-1:0]             delay_valid;
  logic [    DELAY_STAGES-1:0][ADDR_W-1:0] delay_addr;
  logic [          SLOT_W-1:0]             write_slot;
  logic [          SLOT_W-1:0]             read_slot;
  logic [         FRESH_W-1:0]             fill;
  logic [              NC-1:0][ADDR_W-1:0] slot_addr;
  logic [                 1:0]             pending;
  logic [                 1:0][ADDR_W-1:0] pending_addr;
  logic [  PREFETCH_DEPTH-1:0][ADDR_W-1:0] prefetch;
  logic [  PREFETCH_PTR_W-1:0]             prefetch_head;
  logic [  PREFETCH_PTR_W-1:0]             prefetch_tail;
  logic                                    ram_read;
  logic [PREFETCH_COUNT_W-1:0]             prefetch_count;

  fv_bm_freelist_dut u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_o         (ready),
      .addr_o          (addr),
      .take_i          (take_i),
      .free_valid_i    (free_valid_i),
      .free_addr_i     (free_addr_i),
      .err_valid_o     (err_valid),
      .fresh_o         (fresh),
      .delay_valid_o   (delay_valid),
      .delay_addr_o    (delay_addr),
      .write_slot_o    (write_slot),
      .read_slot_o     (read_slot),
      .fill_o          (fill),
      .slot_addr_o     (slot_addr),
      .pending_o       (pending),
      .pending_addr_o  (pending_addr),
      .prefetch_o      (prefetch),
      .prefetch_head_o (prefetch_head),
      .prefetch_tail_o (prefetch_tail),
      .ram_read_o      (ram_read),
      .prefetch_count_o(prefetch_count)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assign rst_ni = reset_i;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // The watched address, whether it is handed out and not yet freed, and the
  // cycles since it was freed
  logic [ADDR_W-1:0] watched_q;
  logic              in_use_q;
  logic [ AGE_W-1:0] age_q;
  logic              take_watched;
  logic              free_watched;

  always_ff @(posedge clk_i) watched_q <= watched_i;

  // Addresses in use, counted over all of them
  logic [COUNT_W6-1:0] used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) used_q <= '0;
    else used_q <= used_q + (COUNT_W6)'(take_i) - (COUNT_W6)'(free_valid_i);
  end

  assign take_watched = take_i && addr == watched_i;
  assign free_watched = free_valid_i && free_addr_i == watched_i;

  // The watched address is one of the buffer's and stays the same. The
  // ingress takes only while an address is ready, and the egress frees an
  // address only while it is in use, which the harness knows of the
  // watched one.
  always_comb begin
    assume (int'(watched_i) < NC);
    if (started_q) assume (watched_i == watched_q);
    if (rst_ni) begin
      if (take_i) assume (ready);
      // Only an address handed out can be freed, and every address handed
      // out is below the never-used ones
      if (free_valid_i) assume (free_addr_i < ADDR_W'(fresh) && used_q != '0);
      if (free_watched) assume (in_use_q && !take_watched);
      if (free_valid_i && !free_watched) assume (used_q > (COUNT_W6)'(in_use_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= 1'b0;
      age_q    <= AGE_W'(CFG.free_delay);
    end else begin
      if (take_watched) in_use_q <= 1'b1;
      if (free_watched) begin
        in_use_q <= 1'b0;
        age_q    <= AGE_W'(1);
      end else if (age_q != AGE_W'(CFG.free_delay)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Where each address is
  // ---------------------------------------------------------------------------

  logic [NC-1:0] slot_live;
  logic [PREFETCH_DEPTH-1:0] prefetch_live;
  localparam int unsigned PLACES = NC + D + 2 + PREFETCH_DEPTH;

  logic [  PLACES-1:0]             place_live;
  logic [  PLACES-1:0][ADDR_W-1:0] place_addr;
  logic [  PLACES-1:0]             place_watched;
  logic [COUNT_W6-1:0]             seen;

  always_comb begin
    // Offsets from the read slot and the prefetch head, modulo their sizes
    for (int s = 0; s < NC; s++) begin
      logic [SLOT_W-1:0] offset;
      offset = SLOT_W'(s) - read_slot;
      slot_live[s] = ({1'b0, offset} < fill) || (fill == FRESH_W'(NC));
    end
    for (int k = 0; k < PREFETCH_DEPTH; k++) begin
      logic [PREFETCH_PTR_W-1:0] place;
      place = PREFETCH_PTR_W'(k) - prefetch_head;
      prefetch_live[k] = {1'b0, place} < prefetch_count;
    end
    for (int s = 0; s < NC; s++) begin
      place_live[s] = slot_live[s];
      place_addr[s] = slot_addr[s];
    end
    for (int k = 0; k < D; k++) begin
      place_live[NC+k] = delay_valid[k];
      place_addr[NC+k] = delay_addr[k];
    end
    for (int r = 0; r < 2; r++) begin
      place_live[NC+D+r] = pending[r];
      place_addr[NC+D+r] = pending_addr[r];
    end
    for (int k = 0; k < PREFETCH_DEPTH; k++) begin
      place_live[NC+D+2+k] = prefetch_live[k];
      place_addr[NC+D+2+k] = prefetch[k];
    end

    // Places of the watched address, the never-used range counted as one
    seen = (COUNT_W6)'(FRESH_W'(watched_q) >= fresh);
    for (int e = 0; e < PLACES; e++) begin
      place_watched[e] = place_live[e] && place_addr[e] == watched_q;
      seen = seen + (COUNT_W6)'(place_watched[e]);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      if (take_i) assert (int'(addr) < NC);
      if (take_watched) begin
        assert (!in_use_q);
        assert (age_q == AGE_W'(CFG.free_delay));
      end
      assert (!err_valid);
      assert (seen == (COUNT_W6)'(!in_use_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      // Pointers and counts
      assert (fresh <= FRESH_W'(NC));
      assert (fill <= FRESH_W'(NC));
      assert (prefetch_count <= PREFETCH_COUNT_W'(PREFETCH_DEPTH));
      assert (write_slot == SLOT_W'(int'(read_slot) + int'(fill)));
      assert ((PREFETCH_COUNT_W + 1)'(prefetch_count) + (PREFETCH_COUNT_W + 1)'(pending[0])
          + (PREFETCH_COUNT_W + 1)'(pending[1]) <= (PREFETCH_COUNT_W + 1)'(PREFETCH_DEPTH));
      assert (prefetch_tail == prefetch_head + PREFETCH_PTR_W'(prefetch_count));
      assert (ram_read == pending[0]);

      // The never-used counter has handed out every address that is now in
      // use or in the list
      assert ((COUNT_W6)'(fill) + (COUNT_W6)'(pending[0]) + (COUNT_W6)'(pending[1])
          + (COUNT_W6)'(prefetch_count) + (COUNT_W6)'($countones(
          delay_valid
      ) * (D > 0)) + used_q == (COUNT_W6)'(fresh));
      assert (used_q <= (COUNT_W6)'(fresh));
      if (in_use_q) assert (used_q != '0);

      // Every place holds an address below the never-used ones, and each
      // place of the watched address holds it long enough for that place
      assert (age_q >= AGE_W'(1) && age_q <= AGE_W'(CFG.free_delay));
      if (FRESH_W'(watched_q) >= fresh) assert (age_q == AGE_W'(CFG.free_delay));
      if (in_use_q) assert (FRESH_W'(watched_q) < fresh);
      for (int e = 0; e < PLACES; e++) begin
        if (place_live[e]) assert (place_addr[e] < ADDR_W'(fresh));
      end
      for (int s = 0; s < NC; s++) begin
        if (place_watched[s]) assert (age_q >= AGE_W'(D + 1));
      end
      for (int k = 0; k < D; k++) begin
        if (place_watched[NC+k]) assert (age_q >= AGE_W'(k + 1));
      end
      for (int r = 0; r < 2; r++) begin
        if (place_watched[NC+D+r]) assert (age_q >= AGE_W'(D + 2 + r));
      end
      for (int k = 0; k < PREFETCH_DEPTH; k++) begin
        if (place_watched[NC+D+2+k]) assert (age_q == AGE_W'(CFG.free_delay));
      end
    end
  end

endmodule
