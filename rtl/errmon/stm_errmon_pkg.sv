// Error monitor types

package stm_errmon_pkg;

  import stm_pkg::*;

  // Depth of the quarantine and stuck-queue logs
  localparam int ERR_LOG_DEPTH = 16;

  // Last error of one memory, as the address registers show it
  typedef struct packed {
    logic                  double_bit;
    logic                  valid;
    logic [DESC_IDX_W-1:0] addr;
  } stm_ecc_last_t;

  // Counters, logs and status for the register block
  typedef struct packed {
    stm_ecc_last_t      last_desc;
    stm_ecc_last_t      last_link0;
    stm_ecc_last_t      last_link1;
    stm_ecc_last_t      last_rob;
    logic [31:0]        ecc_single;
    logic [31:0]        ecc_double;
    logic [31:0]        desc_single;
    logic [31:0]        desc_double;
    logic [31:0]        link_single;
    logic [31:0]        link_double;
    logic [31:0]        rob_single;
    logic [31:0]        rob_double;
    logic [31:0]        ecc_dropped;
    logic [1:0]         audit;
    logic               quarantine_log_valid;
    logic [QUEUE_W-1:0] quarantine_log_queue;
    logic               stuck_log_valid;
    logic [QUEUE_W-1:0] stuck_log_queue;
    logic               flush_busy;
    logic [QUEUE_W-1:0] flush_queue;
    logic [COUNT_W-1:0] flush_count;
    logic [31:0]        flushed;
    logic [31:0]        scrub_fixed;
  } stm_errmon_status_t;

  // Interrupt events
  typedef struct packed {
    logic ecc_single;
    logic ecc_double;
    logic quarantine;
    logic audit;
    logic stuck;
    logic flush_done;
  } stm_errmon_irq_t;

endpackage
