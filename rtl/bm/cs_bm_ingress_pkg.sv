// Packet phases and cell outcomes of the ingress, and the rules that classify a
// cell against its input's packet state
package cs_bm_ingress_pkg;
  import cs_bm_pkg::*;

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_SKIP,
    PH_PACKET
  } phase_e;

  typedef enum logic [1:0] {
    ACT_DISCARD,
    ACT_STORE,
    ACT_ADMIT
  } action_e;

  // Outcome of one cell. For ACT_ADMIT the malformed kind, the append and the
  // release hold only if the sop is admitted, and the release is the rest of a
  // packet cut at its own sop, which goes to the accounting with the admission.
  typedef struct packed {
    action_e            action;
    cs_bm_iev_e         event_kind;
    cs_bm_malformed_e   malformed;
    logic               credit_back;
    logic               append;
    logic               bad;
    logic [CELLS_W-1:0] append_cells;
    logic               release_rest;
    logic [CELLS_W-1:0] release_cells;
  } outcome_t;

  typedef struct packed {
    phase_e phase;
    logic   skip_credit;
    logic   start;
    logic   advance;
  } next_t;

  // A cell between packets, or skipped up to the next sop
  function automatic void between_packets(
      input logic sop, input logic eop, input logic enable, input logic bad_length,
      input logic bad_index, input logic [CELLS_W-1:0] cells, input logic skipping,
      input logic skip_credit, output outcome_t outcome, output next_t next);
    outcome = '0;
    outcome.action = ACT_DISCARD;
    outcome.event_kind = IEV_NONE;
    outcome.malformed = MAL_NONE;
    next = '0;
    next.phase = PH_IDLE;
    if (sop) begin
      if (!enable) begin
        outcome.event_kind = IEV_DISABLED;
      end else if (bad_length || bad_index) begin
        // The length cannot be trusted, so neither can the eop that would end
        // the packet: skip to the next sop, eop or not.
        outcome.event_kind = IEV_MALFORMED;
        outcome.malformed = bad_length ? MAL_LENGTH : MAL_INDEX;
        outcome.credit_back = 1'b1;
        next.phase = PH_SKIP;
        next.skip_credit = 1'b1;
      end else begin
        outcome.action = ACT_ADMIT;
        outcome.append = eop || (cells == CELLS_W'(1));
        outcome.bad = !(eop && (cells == CELLS_W'(1)));
        outcome.append_cells = CELLS_W'(1);
        if (eop && (cells != CELLS_W'(1))) begin
          outcome.malformed = MAL_CUT;
          outcome.release_rest = 1'b1;
          outcome.release_cells = cells - 1'b1;
        end else if (!eop && (cells == CELLS_W'(1))) begin
          outcome.malformed = MAL_LONG;
        end
        // A one-cell packet without eop stays in PH_PACKET past its length,
        // where the next cell learns whether it was stored.
        next.phase = eop ? PH_IDLE : PH_PACKET;
        next.start = 1'b1;
      end
    end else if (skipping) begin
      outcome.credit_back = skip_credit;
      next.phase = PH_SKIP;
      next.skip_credit = skip_credit;
    end else if (!enable) begin
      outcome.event_kind = IEV_DISABLED;
    end else begin
      outcome.event_kind  = IEV_MALFORMED;
      outcome.malformed   = MAL_NO_SOP;
      outcome.credit_back = 1'b1;
    end
  endfunction

  // A cell inside a stored packet, before its last cell has passed
  function automatic void inside_stored(
      input logic sop, input logic eop, input logic [CELLS_W-1:0] cells,
      input logic [CELLS_W-1:0] seen, input logic [CELLS_W-1:0] position, output outcome_t outcome,
      output next_t next);
    outcome = '0;
    outcome.event_kind = IEV_NONE;
    outcome.malformed = MAL_NONE;
    next = '0;
    next.phase = PH_IDLE;
    if (sop) begin
      outcome.action = ACT_DISCARD;
      outcome.event_kind = IEV_MALFORMED;
      outcome.malformed = MAL_SOP_INSIDE;
      outcome.credit_back = 1'b1;
      outcome.append = 1'b1;
      outcome.bad = 1'b1;
      outcome.append_cells = seen;
      outcome.release_rest = 1'b1;
      outcome.release_cells = cells - seen;
      next.phase = PH_SKIP;
      next.skip_credit = 1'b1;
    end else begin
      outcome.action = ACT_STORE;
      if (position == cells) begin
        outcome.append = 1'b1;
        outcome.append_cells = cells;
        if (!eop) begin
          outcome.event_kind = IEV_MALFORMED;
          outcome.malformed = MAL_LONG;
          outcome.bad = 1'b1;
          next.phase = PH_SKIP;
          next.skip_credit = 1'b1;
        end
      end else if (eop) begin
        outcome.event_kind = IEV_MALFORMED;
        outcome.malformed = MAL_CUT;
        outcome.append = 1'b1;
        outcome.bad = 1'b1;
        outcome.append_cells = position;
        outcome.release_rest = 1'b1;
        outcome.release_cells = cells - position;
      end else begin
        next.phase   = PH_PACKET;
        next.advance = 1'b1;
      end
    end
  endfunction

  // A cell inside a packet that was dropped at its admission
  function automatic void inside_dropped(input logic sop, input logic eop, output outcome_t outcome,
                                         output next_t next);
    outcome = '0;
    outcome.action = ACT_DISCARD;
    outcome.event_kind = IEV_NONE;
    outcome.malformed = MAL_NONE;
    next = '0;
    if (sop) begin
      outcome.event_kind = IEV_MALFORMED;
      outcome.malformed = MAL_SOP_INSIDE;
      outcome.credit_back = 1'b1;
      next.phase = PH_SKIP;
      next.skip_credit = 1'b1;
    end else begin
      next.phase = eop ? PH_IDLE : PH_PACKET;
    end
  endfunction

  // A stored packet ended by its stall limit, with no cell
  function automatic void stalled_stored(input logic [CELLS_W-1:0] cells,
                                         input logic [CELLS_W-1:0] seen, output outcome_t outcome,
                                         output next_t next);
    outcome = '0;
    outcome.action = ACT_DISCARD;
    outcome.event_kind = IEV_MALFORMED;
    outcome.malformed = MAL_STALL;
    outcome.append = 1'b1;
    outcome.bad = 1'b1;
    outcome.append_cells = seen;
    outcome.release_rest = 1'b1;
    outcome.release_cells = cells - seen;
    next = '0;
    next.phase = PH_SKIP;
    next.skip_credit = 1'b1;
  endfunction

  // Priority of an input's next operation once the stage-1 cell has passed
  function automatic logic [PRIO_W-1:0] target_after(
      input phase_e phase, input logic start, input logic advance,
      input logic [PRIO_W-1:0] taken_prio, input logic [CELLS_W-1:0] cells,
      input logic [PRIO_W-1:0] cell_prio, input logic [CELLS_W-1:0] position,
      input logic [CELLS_W-1:0] packet_cells, input logic [PRIO_W-1:0] packet_prio,
      input logic beyond);
    logic in_packet;
    logic [PRIO_W-1:0] prio;
    if (start) begin
      in_packet = (phase == PH_PACKET) && (cells > CELLS_W'(1));
      prio = cell_prio;
    end else if (advance) begin
      in_packet = (phase == PH_PACKET) && (position < packet_cells);
      prio = packet_prio;
    end else begin
      in_packet = (phase == PH_PACKET) && !beyond;
      prio = packet_prio;
    end
    return in_packet ? prio : taken_prio;
  endfunction

endpackage
