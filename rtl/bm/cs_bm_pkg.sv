// Shared types, sizes and codes of the lossless egress buffer manager
package cs_bm_pkg;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned num_input;
    int unsigned num_port;
    int unsigned num_prio;
    int unsigned num_cell;
    int unsigned free_delay;
    int unsigned in_depth;
    int unsigned max_len;
    int unsigned log_depth;
    int unsigned stall_cycles;
  } cs_bm_cfg_t;

  localparam cs_bm_cfg_t BM_CFG_DEFAULT = '{
      num_input: 8,
      num_port: 8,
      num_prio: 8,
      num_cell: 8192,
      free_delay: 16,
      in_depth: 4,
      max_len: 9216,
      log_depth: 16,
      stall_cycles: 1024
  };

  // Smallest size at which requests collide on every shared resource. The
  // maximum packet is cut to 4 cells so that a 32-cell buffer holds several.
  localparam cs_bm_cfg_t BM_CFG_FORMAL = '{
      num_input: 2,
      num_port: 2,
      num_prio: 2,
      num_cell: 32,
      free_delay: 4,
      in_depth: 2,
      max_len: 512,
      log_depth: 4,
      stall_cycles: 8
  };

  localparam cs_bm_cfg_t BM_CFG_LAYOUT = '{
      num_input: 8,
      num_port: 8,
      num_prio: 8,
      num_cell: 1024,
      free_delay: 16,
      in_depth: 4,
      max_len: 9216,
      log_depth: 16,
      stall_cycles: 1024
  };

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------

  localparam int unsigned NUM_INPUT_MAX = 8;
  localparam int unsigned NUM_PORT_MAX = 8;
  localparam int unsigned NUM_PRIO_MAX = 8;
  localparam int unsigned NUM_QUEUE_MAX = NUM_PORT_MAX * NUM_PRIO_MAX;
  localparam int unsigned NUM_CELL_MAX = 8192;

  localparam int unsigned INPUT_W = 3;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned PRIO_W = 3;
  localparam int unsigned QUEUE_W = PORT_W + PRIO_W;
  localparam int unsigned ADDR_W = 13;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned CELLS_W = 7;
  localparam int unsigned COUNT_W = 14;
  localparam int unsigned QUANTA_W = 16;
  localparam int unsigned QUANTUM_W = 8;
  localparam int unsigned REFRESH_W = 32;
  localparam int unsigned T_W = 64;

  localparam int unsigned CELL_BYTES = 128;
  localparam int unsigned CELL_SHIFT = 7;
  localparam int unsigned MIN_LEN = 64;

  // Cells of a packet of len bytes
  function automatic logic [CELLS_W-1:0] cells_of(input logic [LEN_W-1:0] len);
    logic [LEN_W:0] rounded;
    rounded = {1'b0, len} + (LEN_W + 1)'(CELL_BYTES - 1);
    return CELLS_W'(rounded >> CELL_SHIFT);
  endfunction

  // Queue index: port in the high bits, priority in the low bits
  function automatic logic [QUEUE_W-1:0] queue_of(input logic [PORT_W-1:0] port,
                                                  input logic [PRIO_W-1:0] prio);
    return {port, prio};
  endfunction

  // ---------------------------------------------------------------------------
  // Port structs
  // ---------------------------------------------------------------------------

  // One cell from an input. Priority and port are those of the packet on every
  // cell; the block takes them from the sop cell. length is read on sop only.
  typedef struct packed {
    logic              sop;
    logic              eop;
    logic [PRIO_W-1:0] prio;
    logic [PORT_W-1:0] port;
    logic [LEN_W-1:0]  length;
  } cs_bm_cell_t;

  typedef struct packed {
    logic [INPUT_W-1:0] input_idx;
    logic [ADDR_W-1:0]  addr;
    logic               drop;
  } cs_bm_enq_rsp_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [PRIO_W-1:0] prio;
    logic [ADDR_W-1:0] addr;
    logic              sop;
    logic              eop;
    logic [LEN_W-1:0]  length;
    logic              bad;
  } cs_bm_deq_t;

  // PFC request, as received from a port's MAC or sent to an input's MAC
  typedef struct packed {
    logic [NUM_PRIO_MAX-1:0]               class_enable;
    logic [NUM_PRIO_MAX-1:0][QUANTA_W-1:0] pause_time;
  } cs_bm_pfc_t;

  typedef struct packed {
    logic [PRIO_W-1:0]  prio;
    logic [COUNT_W-1:0] count;
    logic               set;
  } cs_bm_credit_t;

  // ---------------------------------------------------------------------------
  // Records between units
  // ---------------------------------------------------------------------------

  // Admission request at sop, and the release of a cut packet's unused cells
  typedef struct packed {
    logic [INPUT_W-1:0] input_idx;
    logic [PRIO_W-1:0]  prio;
    logic [CELLS_W-1:0] cells;
  } cs_bm_admit_t;

  // Cell link write: next is the address allocated ahead for the input
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] next;
  } cs_bm_link_wr_t;

  // A stored packet, appended to queue {port, prio} at its last cell. cells
  // counts the cells stored, which is below cells_of(length) for a cut packet.
  typedef struct packed {
    logic [INPUT_W-1:0] input_idx;
    logic [PORT_W-1:0]  port;
    logic [PRIO_W-1:0]  prio;
    logic [ADDR_W-1:0]  first;
    logic [CELLS_W-1:0] cells;
    logic [LEN_W-1:0]   length;
    logic               bad;
  } cs_bm_pkt_t;

  // A cell sent on deq, back to the accounting and the free list
  typedef struct packed {
    logic [ADDR_W-1:0]  addr;
    logic [INPUT_W-1:0] input_idx;
    logic [PRIO_W-1:0]  prio;
  } cs_bm_free_t;

  // A cell that a credit input sent and that the block discarded without a
  // credit violation: its credit goes straight back
  typedef struct packed {
    logic [INPUT_W-1:0] input_idx;
    logic [PRIO_W-1:0]  prio;
  } cs_bm_credit_ret_t;

  // ---------------------------------------------------------------------------
  // Configuration set
  // ---------------------------------------------------------------------------

  typedef enum logic [0:0] {
    MODE_PFC    = 1'b0,
    MODE_CREDIT = 1'b1
  } cs_bm_mode_e;

  // Active set, as the control unit applies it. Every count is in cells.
  // shared_size is derived at apply: the buffer less the inputs, FREE_DELAY
  // and every reserved, headroom and credit allocation.
  typedef struct packed {
    logic [NUM_INPUT_MAX-1:0]                                credit_mode;
    logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0]              lossless;
    logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0][COUNT_W-1:0] reserved;
    logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0][COUNT_W-1:0] headroom;
    logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0][COUNT_W-1:0] credits;
    logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0][COUNT_W-1:0] xoff;
    logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0][COUNT_W-1:0] xon;
    logic [COUNT_W-1:0]                                      shared_size;
    logic [COUNT_W-1:0]                                      t_h;
    logic [COUNT_W-1:0]                                      t_h_n;
    logic [COUNT_W-1:0]                                      hyst_pool;
    logic [COUNT_W-1:0]                                      hyst_input;
    logic [COUNT_W-1:0]                                      headroom_min;
    logic [QUANTA_W-1:0]                                     pause_quanta;
    logic [REFRESH_W-1:0]                                    refresh_ns;
    logic [NUM_PORT_MAX-1:0][QUANTUM_W-1:0]                  port_quantum_ns;
  } cs_bm_conf_t;

  // ---------------------------------------------------------------------------
  // Status for the control unit
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0][COUNT_W-1:0] occupancy;
    logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0][COUNT_W-1:0] shared_use;
    logic [NUM_INPUT_MAX-1:0][NUM_PRIO_MAX-1:0][COUNT_W-1:0] headroom_use;
    logic [NUM_INPUT_MAX-1:0][COUNT_W-1:0]                   input_shared;
    logic [COUNT_W-1:0]                                      pool_use;
  } cs_bm_occ_t;

  typedef struct packed {
    logic [NUM_QUEUE_MAX-1:0][COUNT_W-1:0] cells;
    logic [NUM_QUEUE_MAX-1:0][COUNT_W-1:0] packets;
    logic [NUM_QUEUE_MAX-1:0]              frozen;
  } cs_bm_queue_status_t;

  // Input events, at most one a cycle: every sop decision and every cell
  // discarded outside a dropped packet
  typedef enum logic [2:0] {
    IEV_NONE      = 3'd0,
    IEV_ADMIT     = 3'd1,
    IEV_LOSSY     = 3'd2,
    IEV_HEADROOM  = 3'd3,
    IEV_CREDIT    = 3'd4,
    IEV_MALFORMED = 3'd5,
    IEV_DISABLED  = 3'd6
  } cs_bm_iev_e;

  typedef enum logic [2:0] {
    MAL_NONE       = 3'd0,
    MAL_NO_SOP     = 3'd1,
    MAL_SOP_INSIDE = 3'd2,
    MAL_CUT        = 3'd3,
    MAL_LONG       = 3'd4,
    MAL_LENGTH     = 3'd5,
    MAL_INDEX      = 3'd6,
    MAL_STALL      = 3'd7
  } cs_bm_malformed_e;

  typedef struct packed {
    cs_bm_iev_e         kind;
    cs_bm_malformed_e   malformed;
    logic [INPUT_W-1:0] input_idx;
    logic [PRIO_W-1:0]  prio;
  } cs_bm_in_event_t;

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    BERR_NONE      = 4'd0,
    BERR_HEADROOM  = 4'd1,
    BERR_CREDIT    = 4'd2,
    BERR_MALFORMED = 4'd3,
    BERR_LINK_DBE  = 4'd4,
    BERR_PKT_DBE   = 4'd5,
    BERR_FREE_DBE  = 4'd6
  } cs_bm_err_e;

  // where is the input or the port, which the code decides; addr is a cell
  // address or a free-list slot; count the cells lost with a frozen queue
  typedef struct packed {
    cs_bm_err_e         code;
    cs_bm_malformed_e   malformed;
    logic [INPUT_W-1:0] where;
    logic [PRIO_W-1:0]  prio;
    logic [ADDR_W-1:0]  addr;
    logic [COUNT_W-1:0] count;
  } cs_bm_err_t;

  // ---------------------------------------------------------------------------
  // RAM words
  // ---------------------------------------------------------------------------

  // Words are protected by the engine's (72,64) SECDED code with the unused
  // data bits at zero. Those bits are not stored: a word holds its live bits
  // and the eight check bits, and the read puts the zeros back.
  localparam int unsigned ECC_W = 8;
  localparam int unsigned LINK_WORD_W = ADDR_W + ECC_W;
  localparam int unsigned FREE_WORD_W = ADDR_W + ECC_W;

  // Packet link word: the queue's next packet after the one at this address
  typedef struct packed {
    logic [INPUT_W-1:0] input_idx;
    logic [ADDR_W-1:0]  first;
    logic [CELLS_W-1:0] cells;
    logic [LEN_W-1:0]   length;
    logic               bad;
  } cs_bm_pkt_link_t;

  localparam int unsigned PKT_LINK_W = $bits(cs_bm_pkt_link_t);
  localparam int unsigned PKT_WORD_W = PKT_LINK_W + ECC_W;

  // ---------------------------------------------------------------------------
  // Commands and status codes of the control unit
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    BCMD_NONE         = 8'd0,
    BCMD_CONFIG_APPLY = 8'd1,
    BCMD_SOFT_RESET   = 8'd2
  } cs_bm_cmd_e;

  typedef enum logic [7:0] {
    BST_OK        = 8'd0,
    BST_POOLS     = 8'd1,
    BST_CREDITS   = 8'd2,
    BST_XON       = 8'd3,
    BST_HEADROOM  = 8'd4,
    BST_THRESHOLD = 8'd5,
    BST_BUSY      = 8'd6,
    BST_BAD_CMD   = 8'd7
  } cs_bm_status_e;

  // ---------------------------------------------------------------------------
  // Records inside the ingress, accounting and free list group
  // ---------------------------------------------------------------------------

  // Admission decision for the sop in the decision stage
  typedef struct packed {
    logic       admit;
    cs_bm_iev_e kind;
  } cs_bm_decision_t;

  // ---------------------------------------------------------------------------
  // Queues and egress
  // ---------------------------------------------------------------------------

  // Walk state of one port, for the scheduler. While sop is set, the loaded
  // packet has not sent its sop and is still the head of its queue. prio_hot
  // and prio_above decode prio (its bit, and the bits of the priorities above
  // it) from registers, because the scheduler's grant is the late input of
  // every walk step. They are valid while loaded is set.
  typedef struct packed {
    logic                    loaded;
    logic                    sop;
    logic [PRIO_W-1:0]       prio;
    logic [NUM_PRIO_MAX-1:0] prio_hot;
    logic [NUM_PRIO_MAX-1:0] prio_above;
    logic                    ready;
  } cs_bm_walk_t;

  // The scheduler's decision for one port, used in the cycle the port steps.
  // best is the highest queue that may start, leaving out the loaded one.
  typedef struct packed {
    logic              send;
    logic              best_valid;
    logic [PRIO_W-1:0] best_prio;
    logic              loaded_paused;
  } cs_bm_pick_t;

endpackage
