// Widths, register offsets and types of the time-aware scheduler.
package cps_tas_pkg;
  import cps_pkg::*;

  // TIME
  localparam int TIME_W = 64;
  localparam int CYCLE_PS = 1875;
  localparam int REM_W = 16;  // saturated nanoseconds ahead of the guard time
  localparam logic [TIME_W-1:0] TIME_MAX = '1;

  // SLOT TABLE
  localparam int LENGTH_W = 16;
  localparam int BITMAP_W = 8;
  localparam int ENTRY_W = LENGTH_W + 2 * BITMAP_W;
  localparam int COUNT_W = $clog2(SLOT_ENTRIES + 1);
  localparam int NAMED_W = BITMAP_W * NUM_TC;  // bit ingress * NUM_TC + tc

  // GUARD
  localparam int RATE_W = 16;  // bytes per ns, unsigned 8.8
  localparam int RATE_FRAC = 8;
  localparam int BUSY_W = 8;  // cycles until an ingress stream is free
  localparam int WEIGHT_W = 4;
  localparam int BEAT_BYTES = 4 * BEAT_DW;
  localparam int TLP_OVERHEAD_BYTES = 8;  // framing token and LCRC on the link
  localparam int GUARD_AGE = 6;  // cycles from ptp_time_ns to the use of a gate made from it

  // EGRESS BACKLOG
  localparam int BACKLOG_BYTES_W = 14;
  localparam int PENDING_TLPS_W = 8;
  localparam int NEED_W = BACKLOG_BYTES_W + 1;  // bytes of a candidate with what is ahead of it
  localparam int AHEAD_FRAC = 8;  // fraction bits of the egress's link-free bound

  // REGISTER PORT
  localparam int REG_ADDR_W = 10;  // dword offset in function 0's space
  localparam int SELECT_W = $clog2(NUM_PORTS);

  localparam logic [REG_ADDR_W-1:0] SREG_SELECT = 10'h056;
  localparam logic [REG_ADDR_W-1:0] SREG_CTRL = 10'h057;
  localparam logic [REG_ADDR_W-1:0] SREG_STATUS = 10'h058;
  localparam logic [REG_ADDR_W-1:0] SREG_INDEX = 10'h059;
  localparam logic [REG_ADDR_W-1:0] SREG_DATA = 10'h05A;
  localparam logic [REG_ADDR_W-1:0] SREG_COUNT = 10'h05B;
  localparam logic [REG_ADDR_W-1:0] SREG_COMMIT = 10'h05C;
  localparam logic [REG_ADDR_W-1:0] SREG_START_HIGH = 10'h05D;
  localparam logic [REG_ADDR_W-1:0] SREG_CANCEL = 10'h05E;
  localparam logic [REG_ADDR_W-1:0] SREG_RATE = 10'h05F;
  localparam logic [REG_ADDR_W-1:0] SREG_WEIGHT = 10'h060;
  localparam logic [REG_ADDR_W-1:0] SREG_WEIGHT_LOCAL = 10'h061;
  localparam logic [REG_ADDR_W-1:0] SREG_MIN_LEAD = 10'h062;
  localparam logic [REG_ADDR_W-1:0] SREG_MIN_SLOT = 10'h063;
  localparam logic [REG_ADDR_W-1:0] SREG_WINDOW = 10'h064;
  localparam logic [REG_ADDR_W-1:0] SREG_INT_STATUS = 10'h065;
  localparam logic [REG_ADDR_W-1:0] SREG_INT_ENABLE = 10'h066;

  // RESET VALUES
`ifdef CPS_BUILD_SMALL
  localparam logic [RATE_W-1:0] RATE_RESET = 16'h07E0;  // 7.875 bytes per ns, Gen4 x4 rounded down
`else
  localparam logic [RATE_W-1:0] RATE_RESET = 16'h0FC0;  // 15.75 bytes per ns, Gen4 x8 rounded down
`endif
  localparam logic [31:0] MIN_LEAD_RESET = 32'd8192;
  localparam logic [LENGTH_W-1:0] MIN_SLOT_RESET = 16'd16;
  localparam logic [REM_W-1:0] WINDOW_RESET = 16'd96;

  // Why a commit was rejected
  typedef enum logic [1:0] {
    REJECT_LEAD  = 2'd0,  // start less than the minimum lead after the write
    REJECT_COUNT = 2'd1,  // entry count zero or above the table size
    REJECT_SHORT = 2'd2,  // an entry shorter than the minimum slot length
    REJECT_LATE  = 2'd3   // the start came before the table check had finished
  } reject_e;

  // Table operation of the register block on one egress
  typedef enum logic [2:0] {
    TOP_INDEX  = 3'd0,
    TOP_WRITE  = 3'd1,
    TOP_READ   = 3'd2,
    TOP_COUNT  = 3'd3,
    TOP_COMMIT = 3'd4,
    TOP_CANCEL = 3'd5
  } table_op_e;

  // One slot table entry, as in TABLE_DATA
  typedef struct packed {
    logic [LENGTH_W-1:0] length;   // ns
    logic [BITMAP_W-1:0] tc;
    logic [BITMAP_W-1:0] ingress;
  } slot_entry_t;

  // A protected slot in absolute time
  typedef struct packed {
    logic                valid;
    logic [BITMAP_W-1:0] ingress;
    logic [BITMAP_W-1:0] tc;
    logic [TIME_W-1:0]   start_ns;
    logic [TIME_W-1:0]   end_ns;
  } prot_slot_t;

  typedef struct packed {
    logic        valid;
    table_op_e   op;
    logic [31:0] data;
  } table_cmd_t;

  // Table state shown in the registers
  typedef struct packed {
    logic                  pending;
    logic                  active;        // a table is in force
    logic                  active_bank;
    logic [SLOT_IDX_W-1:0] index;
    logic [COUNT_W-1:0]    shadow_count;
    logic [COUNT_W-1:0]    active_count;
    logic [TIME_W-1:0]     start_ns;      // of the last accepted commit
  } table_status_t;

  // Reports of the table in the cycle of their cause
  typedef struct packed {
    logic    reject;
    reject_e cause;
    logic    refuse;       // a shadow access while a commit was pending
    logic    cancel_hit;   // a cancel withdrew a pending commit
    logic    cancel_miss;  // a cancel found nothing pending
  } table_event_t;

  // Protected slots ahead of the guard time on one egress, for the other egresses
  typedef struct packed {
    logic [1:0]               valid;
    logic [1:0][BITMAP_W-1:0] ingress;
    logic [1:0][REM_W-1:0]    rem;
  } ahead_t;

  // Earliest protected slot naming one ingress, over all egresses
  typedef struct packed {
    logic [REM_W-1:0] first;
    logic [SELECT_W-1:0] first_egress;
    logic [REM_W-1:0] second;  // earliest on an egress other than first_egress
  } ingress_slot_t;

  // Schedule settings of one egress, from the registers
  typedef struct packed {
    logic                                enable;
    logic [RATE_W-1:0]                   rate;
    logic [NUM_EGRESS-1:0][WEIGHT_W-1:0] weight;
    logic [31:0]                         min_lead;
    logic [LENGTH_W-1:0]                 min_slot;
    logic [REM_W-1:0]                    window;
  } sched_cfg_t;

  // Table state and read data of one egress, for the registers
  typedef struct packed {
    table_status_t status;
    table_event_t  events;
    logic [31:0]   rdata;
  } sched_report_t;

  // Guard time ahead of the sampled time: the guard's age and the grant-to-pins pipeline, rounded
  // up, and one more ns for the granularity of ptp_time_ns
  function automatic int guard_delay_ns(input int grant_to_pins);
    return ((grant_to_pins + GUARD_AGE) * CYCLE_PS + 999) / 1000 + 1;
  endfunction

endpackage
