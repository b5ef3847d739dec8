// Register offsets of the buffer manager

localparam logic [12:0] REG_ID = 13'h000;
localparam logic [12:0] REG_SIZES = 13'h004;
localparam logic [12:0] REG_CELLS = 13'h008;
localparam logic [12:0] REG_STATUS = 13'h00C;
localparam logic [12:0] REG_IRQ_STATUS = 13'h010;
localparam logic [12:0] REG_IRQ_ENABLE = 13'h014;
localparam logic [12:0] REG_INPUT_ENABLE = 13'h018;
localparam logic [12:0] REG_CMD = 13'h01C;
localparam logic [12:0] REG_CMD_STATUS = 13'h020;
localparam logic [12:0] REG_SHARED_SIZE = 13'h024;
localparam logic [12:0] REG_POOL_USE = 13'h028;
localparam logic [12:0] REG_FROZEN_LO = 13'h02C;
localparam logic [12:0] REG_FROZEN_HI = 13'h030;
localparam logic [12:0] REG_LOG_LEVEL = 13'h034;
localparam logic [12:0] REG_LOG_DROPPED = 13'h038;
localparam logic [12:0] REG_LOG_INFO = 13'h040;
localparam logic [12:0] REG_LOG_DATA = 13'h044;
localparam logic [12:0] REG_LOG_POP = 13'h048;
localparam logic [12:0] REG_SBE_LINK = 13'h050;
localparam logic [12:0] REG_SBE_PKT = 13'h054;
localparam logic [12:0] REG_SBE_FREE = 13'h058;
localparam logic [12:0] REG_DBE_LINK = 13'h05C;
localparam logic [12:0] REG_DBE_PKT = 13'h060;
localparam logic [12:0] REG_DBE_FREE = 13'h064;
localparam logic [12:0] REG_LOST_CELLS = 13'h068;

// Staged set
localparam logic [12:0] REG_T_H = 13'h100;
localparam logic [12:0] REG_T_H_N = 13'h104;
localparam logic [12:0] REG_HYST_POOL = 13'h108;
localparam logic [12:0] REG_HYST_INPUT = 13'h10C;
localparam logic [12:0] REG_HEADROOM_MIN = 13'h110;
localparam logic [12:0] REG_PAUSE_QUANTA = 13'h114;
localparam logic [12:0] REG_REFRESH_NS = 13'h118;
localparam logic [12:0] REG_INPUT_MODE = 13'h120;
localparam logic [12:0] REG_PORT_QUANTUM = 13'h140;
localparam logic [12:0] REG_MIN = 13'h200;
localparam logic [12:0] REG_HEADROOM = 13'h300;
localparam logic [12:0] REG_CREDITS = 13'h400;
localparam logic [12:0] REG_XOFF = 13'h500;
localparam logic [12:0] REG_XON = 13'h600;
localparam logic [12:0] REG_ACTIVE = 13'h800;

// Counters and occupancy
localparam logic [12:0] REG_ADMITTED = 13'h1000;
localparam logic [12:0] REG_DROPPED = 13'h1100;
localparam logic [12:0] REG_XOFF_COUNT = 13'h1200;
localparam logic [12:0] REG_HEADROOM_PEAK = 13'h1300;
localparam logic [12:0] REG_OCCUPANCY = 13'h1400;
localparam logic [12:0] REG_SHARED_USE = 13'h1500;
localparam logic [12:0] REG_HEADROOM_USE = 13'h1600;
localparam logic [12:0] REG_QUEUE_CELLS = 13'h1700;
localparam logic [12:0] REG_QUEUE_PACKETS = 13'h1800;
localparam logic [12:0] REG_INPUT_SHARED = 13'h1900;
localparam logic [12:0] REG_HEADROOM_OVF = 13'h1940;
localparam logic [12:0] REG_CREDIT_VIOL = 13'h1980;
localparam logic [12:0] REG_MALFORMED = 13'h19C0;
localparam logic [12:0] REG_DISABLED_DROPS = 13'h1A00;

localparam logic [31:0] BM_ID = 32'h4342_0100;

// Check bits of CMD_STATUS[21:16], bit 0 of the field is BST_POOLS
localparam int unsigned CHECK_POOLS = 0;
localparam int unsigned CHECK_CREDITS = 1;
localparam int unsigned CHECK_XON = 2;
localparam int unsigned CHECK_HEADROOM = 3;
localparam int unsigned CHECK_THRESHOLD = 4;
localparam int unsigned CHECK_BUSY = 5;
