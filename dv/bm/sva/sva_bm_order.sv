// order proof, simulation form: each queue sends its packets in append order
// and each packet's cells in the order they were taken
module sva_bm_order
  import cs_bm_pkg::*;
#(
    parameter cs_bm_cfg_t CFG = BM_CFG_DEFAULT
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               init_done_o,
    input logic           [CFG.num_input-1:0] cell_valid_i,
    input cs_bm_cell_t    [CFG.num_input-1:0] cell_i,
    input logic                               enq_rsp_valid_o,
    input cs_bm_enq_rsp_t                     enq_rsp_o,
    input logic                               deq_valid_o,
    input cs_bm_deq_t                         deq_o
);

  localparam int unsigned NUM_INPUT = CFG.num_input;
  localparam int unsigned NUM_QUEUE = CFG.num_port * CFG.num_prio;

  // A deq comes at the earliest in the cycle its packet is appended, which
  // can be before the answer of its last cell. A sent cell waits this long for
  // the answer that tells us which packet it belongs to.
  localparam int unsigned MATCH_WAIT = 8;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic              sop;
    logic              eop;
    logic [LEN_W-1:0]  length;
    logic              bad;
  } cell_record_t;

  typedef struct {
    logic              open;
    logic [PORT_W-1:0] port;
    logic [PRIO_W-1:0] prio;
    logic [LEN_W-1:0]  length;
    int unsigned       expected;
    logic [ADDR_W-1:0] addr[$];
  } packet_t;

  // A soft reset drops the queues, the packets in progress and perhaps
  // answers in flight, so the checks stop at the first one.
  logic init_seen_q;
  logic stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q <= 1'b0;
      stopped_q   <= 1'b0;
    end else begin
      if (init_done_o) init_seen_q <= 1'b1;
      if (init_seen_q && !init_done_o) stopped_q <= 1'b1;
    end
  end

  // Cells waiting for their answer, packets being stored, cells each queue
  // must send and cells sent but not yet matched
  cs_bm_cell_t  arrived          [NUM_INPUT] [$];
  packet_t      packet           [NUM_INPUT];
  cell_record_t expected         [NUM_QUEUE] [$];
  cell_record_t sent             [NUM_QUEUE] [$];
  int unsigned  sent_age         [NUM_QUEUE] [$];

  logic         answer_lost_q;
  logic         stored_outside_q;
  logic         stored_bad_q;
  logic         dropped_inside_q;
  logic         sent_range_q;
  logic         mismatch_q;
  logic         unmatched_q;
  string        detail_q;

  function automatic int unsigned queue_index(logic [PORT_W-1:0] port, logic [PRIO_W-1:0] prio);
    return int'(port) * CFG.num_prio + int'(prio);
  endfunction

  // Append the closed packet of input i to its queue
  task automatic close_packet(int unsigned i, logic bad);
    cell_record_t record;
    int unsigned  q;
    int unsigned  last;
    q = queue_index(packet[i].port, packet[i].prio);
    last = packet[i].addr.size() - 1;
    for (int unsigned k = 0; k <= last; k++) begin
      record.addr   = packet[i].addr[k];
      record.sop    = (k == 0);
      record.eop    = (k == last);
      record.length = (k == 0) ? packet[i].length : '0;
      record.bad    = bad;
      expected[q].push_back(record);
    end
    packet[i].open = 1'b0;
    packet[i].addr.delete();
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    cs_bm_cell_t  taken;
    cell_record_t record;
    int unsigned  i;
    int unsigned  q;
    if (!rst_ni) begin
      for (int n = 0; n < NUM_INPUT; n++) begin
        arrived[n].delete();
        packet[n].open = 1'b0;
        packet[n].addr.delete();
      end
      for (int n = 0; n < NUM_QUEUE; n++) begin
        expected[n].delete();
        sent[n].delete();
        sent_age[n].delete();
      end
      answer_lost_q    <= 1'b0;
      stored_outside_q <= 1'b0;
      stored_bad_q     <= 1'b0;
      dropped_inside_q <= 1'b0;
      sent_range_q     <= 1'b0;
      mismatch_q       <= 1'b0;
      unmatched_q      <= 1'b0;
    end else if (!stopped_q) begin
      answer_lost_q    <= 1'b0;
      stored_outside_q <= 1'b0;
      stored_bad_q     <= 1'b0;
      dropped_inside_q <= 1'b0;
      sent_range_q     <= 1'b0;
      mismatch_q       <= 1'b0;
      unmatched_q      <= 1'b0;

      // Answers, oldest cell of the input first
      if (enq_rsp_valid_o) begin
        i = int'(enq_rsp_o.input_idx);
        if (i >= NUM_INPUT || arrived[i].size() == 0) begin
          answer_lost_q <= 1'b1;
          detail_q      <= $sformatf("answer to input %0d, which has no cell waiting", i);
        end else begin
          taken = arrived[i].pop_front();
          if (!enq_rsp_o.drop) begin
            if (!packet[i].open) begin
              if (!taken.sop) begin
                stored_outside_q <= 1'b1;
                detail_q <= $sformatf("input %0d: a cell without sop stored between packets", i);
              end
              if (int'(taken.length) < MIN_LEN || int'(taken.length) > CFG.max_len
                  || int'(taken.port) >= CFG.num_port || int'(taken.prio) >= CFG.num_prio) begin
                stored_bad_q <= 1'b1;
                detail_q <= $sformatf(
                    "input %0d: sop of length %0d, port %0d, priority %0d stored",
                    i,
                    taken.length,
                    taken.port,
                    taken.prio
                );
              end
              packet[i].open     = 1'b1;
              packet[i].port     = taken.port;
              packet[i].prio     = taken.prio;
              packet[i].length   = taken.length;
              packet[i].expected = int'(cells_of(taken.length));
            end else if (taken.sop) begin
              stored_outside_q <= 1'b1;
              detail_q <= $sformatf("input %0d: a sop stored inside a packet", i);
            end
            packet[i].addr.push_back(enq_rsp_o.addr);
            if (taken.eop) close_packet(i, packet[i].addr.size() < packet[i].expected);
            else if (packet[i].addr.size() >= packet[i].expected) close_packet(i, 1'b1);
          end else if (packet[i].open) begin
            if (taken.sop) begin
              close_packet(i, 1'b1);
            end else begin
              dropped_inside_q <= 1'b1;
              detail_q <= $sformatf("input %0d: a cell inside a stored packet was discarded", i);
            end
          end
        end
      end

      // Cells presented, answered at the earliest in the next cycle
      for (int n = 0; n < NUM_INPUT; n++) begin
        if (cell_valid_i[n]) arrived[n].push_back(cell_i[n]);
      end

      // Cells sent
      if (deq_valid_o) begin
        if (int'(deq_o.port) >= CFG.num_port || int'(deq_o.prio) >= CFG.num_prio) begin
          sent_range_q <= 1'b1;
          detail_q <= $sformatf("deq to port %0d, priority %0d", deq_o.port, deq_o.prio);
        end else begin
          q             = queue_index(deq_o.port, deq_o.prio);
          record.addr   = deq_o.addr;
          record.sop    = deq_o.sop;
          record.eop    = deq_o.eop;
          record.length = deq_o.sop ? deq_o.length : '0;
          record.bad    = deq_o.bad;
          sent[q].push_back(record);
          sent_age[q].push_back(0);
        end
      end

      // Match sent cells with the queues' expected cells
      for (int n = 0; n < NUM_QUEUE; n++) begin
        while (sent[n].size() != 0 && expected[n].size() != 0) begin
          if (sent[n][0] != expected[n][0]) begin
            mismatch_q <= 1'b1;
            detail_q <= $sformatf(
                "queue %0d sent addr %0d sop %0b eop %0b length %0d bad %0b, expected addr %0d sop %0b eop %0b length %0d bad %0b",
                n,
                sent[n][0].addr,
                sent[n][0].sop,
                sent[n][0].eop,
                sent[n][0].length,
                sent[n][0].bad,
                expected[n][0].addr,
                expected[n][0].sop,
                expected[n][0].eop,
                expected[n][0].length,
                expected[n][0].bad
            );
          end
          void'(sent[n].pop_front());
          void'(sent_age[n].pop_front());
          void'(expected[n].pop_front());
        end
        for (int k = 0; k < sent_age[n].size(); k++) sent_age[n][k]++;
        if (sent_age[n].size() != 0 && sent_age[n][0] > MATCH_WAIT) begin
          unmatched_q <= 1'b1;
          detail_q <= $sformatf(
              "queue %0d sent addr %0d, which no packet of it holds", n, sent[n][0].addr
          );
        end
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  order_answer_a :
  assert property (disable iff (!rst_ni) !answer_lost_q)
  else $error("%s", detail_q);

  order_stored_a :
  assert property (disable iff (!rst_ni) !stored_outside_q && !stored_bad_q && !dropped_inside_q)
  else $error("%s", detail_q);

  order_range_a :
  assert property (disable iff (!rst_ni) !sent_range_q)
  else $error("%s", detail_q);

  order_match_a :
  assert property (disable iff (!rst_ni) !mismatch_q && !unmatched_q)
  else $error("%s", detail_q);

endmodule

bind cs_bm_top sva_bm_order #(
    .CFG(CFG)
) u_sva_bm_order (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_o    (init_done_o),
    .cell_valid_i   (cell_valid_i),
    .cell_i         (cell_i),
    .enq_rsp_valid_o(enq_rsp_valid_o),
    .enq_rsp_o      (enq_rsp_o),
    .deq_valid_o    (deq_valid_o),
    .deq_o          (deq_o)
);
