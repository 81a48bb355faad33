// Register map

package stm_regs_pkg;

  localparam int ADDR_W = 16;
  localparam int DATA_W = 32;

  // Direct register offsets
  localparam logic [ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [ADDR_W-1:0] REG_CTRL = 16'h0004;
  localparam logic [ADDR_W-1:0] REG_STATUS = 16'h0008;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [ADDR_W-1:0] REG_TIMEOUT = 16'h0020;
  localparam logic [ADDR_W-1:0] REG_RESYNC_INTERVAL = 16'h0024;
  localparam logic [ADDR_W-1:0] REG_WATCHDOG_INTERVAL = 16'h0028;
  localparam logic [ADDR_W-1:0] REG_SHARED_MAX = 16'h002C;
  localparam logic [ADDR_W-1:0] REG_ENGINE_LIFETIME = 16'h0030;
  localparam logic [ADDR_W-1:0] REG_TBL_ID = 16'h0040;
  localparam logic [ADDR_W-1:0] REG_TBL_INDEX = 16'h0044;
  localparam logic [ADDR_W-1:0] REG_TBL_DATA0 = 16'h0048;
  localparam logic [ADDR_W-1:0] REG_TBL_DATA1 = 16'h004C;
  localparam logic [ADDR_W-1:0] REG_TBL_CMD = 16'h0050;
  localparam logic [ADDR_W-1:0] REG_TBL_STATUS = 16'h0054;
  localparam logic [ADDR_W-1:0] REG_TIMEOUT_LOG = 16'h0060;
  localparam logic [ADDR_W-1:0] REG_TIMEOUT_LOG_LOST = 16'h0064;
  localparam logic [ADDR_W-1:0] REG_LATE_LOG = 16'h0068;
  localparam logic [ADDR_W-1:0] REG_LATE_LOG_LOST = 16'h006C;
  localparam logic [ADDR_W-1:0] REG_FLUSH = 16'h0080;
  localparam logic [ADDR_W-1:0] REG_FLUSH_COUNT = 16'h0084;
  localparam logic [ADDR_W-1:0] REG_QUARANTINE_LOG = 16'h0088;
  localparam logic [ADDR_W-1:0] REG_AUDIT_STATUS = 16'h008C;
  localparam logic [ADDR_W-1:0] REG_STUCK_LOG = 16'h0090;
  localparam logic [ADDR_W-1:0] REG_ECC_ADDR_DESC = 16'h00A0;
  localparam logic [ADDR_W-1:0] REG_ECC_ADDR_LINK0 = 16'h00A4;
  localparam logic [ADDR_W-1:0] REG_ECC_ADDR_LINK1 = 16'h00A8;
  localparam logic [ADDR_W-1:0] REG_ECC_ADDR_ROB = 16'h00AC;

  // Counter offsets
  localparam logic [ADDR_W-1:0] REG_CNT_TICKETS = 16'h0100;
  localparam logic [ADDR_W-1:0] REG_CNT_COMPLETIONS = 16'h0104;
  localparam logic [ADDR_W-1:0] REG_CNT_DUPLICATES = 16'h0108;
  localparam logic [ADDR_W-1:0] REG_CNT_LATE = 16'h010C;
  localparam logic [ADDR_W-1:0] REG_CNT_OUT_OF_WINDOW = 16'h0110;
  localparam logic [ADDR_W-1:0] REG_CNT_SKIPS = 16'h0114;
  localparam logic [ADDR_W-1:0] REG_CNT_RELEASED = 16'h0118;
  localparam logic [ADDR_W-1:0] REG_CNT_UNORDERED = 16'h011C;
  localparam logic [ADDR_W-1:0] REG_CNT_TIMEOUTS = 16'h0120;
  localparam logic [ADDR_W-1:0] REG_CNT_ACCEPTED = 16'h0140;
  localparam logic [ADDR_W-1:0] REG_CNT_DEQUEUED = 16'h0144;
  localparam logic [ADDR_W-1:0] REG_CNT_DROP_QUEUE = 16'h0148;
  localparam logic [ADDR_W-1:0] REG_CNT_DROP_GROUP = 16'h014C;
  localparam logic [ADDR_W-1:0] REG_CNT_DROP_SHARED = 16'h0150;
  localparam logic [ADDR_W-1:0] REG_CNT_DROP_POOL = 16'h0154;
  localparam logic [ADDR_W-1:0] REG_CNT_DROP_ERROR = 16'h0158;
  localparam logic [ADDR_W-1:0] REG_CNT_DROP_FLUSH = 16'h015C;
  localparam logic [ADDR_W-1:0] REG_CNT_DROP_QUARANTINE = 16'h0160;
  localparam logic [ADDR_W-1:0] REG_FREE_COUNT = 16'h0164;
  localparam logic [ADDR_W-1:0] REG_CNT_ECC_SINGLE = 16'h0168;
  localparam logic [ADDR_W-1:0] REG_CNT_ECC_DOUBLE = 16'h016C;
  localparam logic [ADDR_W-1:0] REG_CNT_ECC_DROPPED = 16'h0170;
  localparam logic [ADDR_W-1:0] REG_CNT_FLUSHED = 16'h0174;
  localparam logic [ADDR_W-1:0] REG_CNT_SCRUB_FIXED = 16'h0178;
  localparam logic [ADDR_W-1:0] REG_CNT_SENT = 16'h0180;
  localparam logic [ADDR_W-1:0] REG_CNT_RESYNCS = 16'h0184;
  localparam logic [ADDR_W-1:0] REG_CNT_ECC_DESC_SINGLE = 16'h01A0;
  localparam logic [ADDR_W-1:0] REG_CNT_ECC_DESC_DOUBLE = 16'h01A4;
  localparam logic [ADDR_W-1:0] REG_CNT_ECC_LINK_SINGLE = 16'h01A8;
  localparam logic [ADDR_W-1:0] REG_CNT_ECC_LINK_DOUBLE = 16'h01AC;
  localparam logic [ADDR_W-1:0] REG_CNT_ECC_ROB_SINGLE = 16'h01B0;
  localparam logic [ADDR_W-1:0] REG_CNT_ECC_ROB_DOUBLE = 16'h01B4;

  // Fixed values and reset values
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h53544D31;
  localparam logic [DATA_W-1:0] TIMEOUT_RESET = 32'h0000_4000;
  localparam logic [DATA_W-1:0] RESYNC_INTERVAL_RESET = 32'h0000_0400;
  localparam logic [DATA_W-1:0] WATCHDOG_INTERVAL_RESET = 32'h0001_0000;
  localparam logic [DATA_W-1:0] SHARED_MAX_RESET = 32'h0001_0000;
  localparam logic [DATA_W-1:0] ENGINE_LIFETIME_RESET = 32'h0001_0000;

  // Field positions
  localparam int CTRL_SOFT_RESET = 0;
  localparam int STATUS_INIT_DONE = 0;
  localparam int TBL_CMD_READ = 0;
  localparam int TBL_CMD_WRITE = 1;
  localparam int TBL_STATUS_BUSY = 0;
  localparam int TBL_STATUS_ERROR = 1;
  localparam int TBL_ID_W = 8;
  localparam int TBL_INDEX_W = 16;
  localparam int SHARED_MAX_W = 17;
  localparam int LOG_DEPTH = 16;
  localparam int LOG_VALID = 31;
  localparam int LOG_FLOW_LSB = 16;
  localparam int LOG_TICKET_LSB = 0;
  localparam int FLUSH_START = 31;
  localparam int ECC_ADDR_DOUBLE = 31;
  localparam int ECC_ADDR_VALID = 30;

  // Interrupt bits
  localparam int IRQ_INIT_DONE = 0;
  localparam int IRQ_REJECT = 1;
  localparam int IRQ_DROP = 2;
  localparam int IRQ_RESYNC = 3;
  localparam int IRQ_ECC_SINGLE = 4;
  localparam int IRQ_ECC_DOUBLE = 5;
  localparam int IRQ_TIMEOUT = 6;
  localparam int IRQ_QUARANTINE = 7;
  localparam int IRQ_AUDIT = 8;
  localparam int IRQ_STUCK = 9;
  localparam int IRQ_FLUSH_DONE = 10;
  localparam int IRQ_BITS = 11;

  // Access types of the decoder
  typedef enum logic [2:0] {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WO
  } stm_access_e;

endpackage
