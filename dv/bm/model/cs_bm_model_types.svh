// Records the model works on

// Error count shared by the model and the testbench
int unsigned bm_errors = 0;
int unsigned bm_max_errors = 20;

function automatic void bm_error(string text);
  bm_errors++;
  $display("ERROR %0t: %s", $time, text);
  if (bm_errors >= bm_max_errors) begin
    $display("stopping after %0d errors", bm_errors);
    $display("TEST FAILED");
    $finish;
  end
endfunction

// A cell as its input presented it, tagged with its packet
typedef struct {
  int unsigned     input_idx;
  bit              sop;
  bit              eop;
  int unsigned     prio;
  int unsigned     port;
  int unsigned     length;
  longint unsigned packet;
  int unsigned     index;
  longint unsigned cycle;
} cs_bm_cell_rec_t;

// One packet in a queue, with the addresses of its stored cells
class cs_bm_packet;
  int unsigned input_idx;
  int unsigned prio;
  int unsigned port;
  int unsigned length;
  int unsigned cells;
  longint unsigned id;
  logic [ADDR_W-1:0] addrs[$];
  bit bad;
  longint unsigned appended;
  // First cycle in which a stalled packet can have joined its queue, or 0
  longint unsigned appended_from;
endclass

// An entry of the error log as the model expects it
typedef struct {
  cs_bm_err_e       code;
  cs_bm_malformed_e kind;
  int unsigned      where;
  int unsigned      prio;
  bit               prio_known;
  int unsigned      count;
  bit               count_known;
  // Cycle logged, and the last cycle in which the block may log it
  longint unsigned  cycle;
  longint unsigned  latest;
} cs_bm_log_entry_t;

typedef enum {
  IN_BETWEEN,
  IN_STORED,
  IN_DROPPED,
  IN_SKIP
} cs_bm_in_state_e;

// A pfc_rx setting of one queue's pause
typedef struct {
  longint unsigned cycle;
  longint unsigned end_ns;
} cs_bm_pause_t;
