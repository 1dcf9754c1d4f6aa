// Scheduler registers in function 0's vendor capability, with a window onto one egress port.
module cps_tas_regs
  import cps_pkg::*;
  import cps_tas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTER PORT, one access a cycle, read data in the same cycle
    input  logic                  req_valid,
    input  logic                  req_write,
    input  logic [REG_ADDR_W-1:0] req_addr,   // dword offset
    input  logic [          31:0] req_wdata,
    input  logic [           3:0] req_strb,
    output logic [          31:0] rsp_rdata,

    // EGRESS PORTS
    output table_cmd_t    table_cmd[NUM_PORTS],
    input  sched_report_t report   [NUM_PORTS],
    output sched_cfg_t    cfg      [NUM_PORTS],
    output logic          irq
);

  localparam int SELECT_FIELD_W = 3;
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = WEIGHT_W'(1);

  // DECODE
  logic                      hit;
  logic                      wr;
  logic                      rd;
  logic [SELECT_FIELD_W-1:0] select_q;
  logic                      select_ok;
  logic [      SELECT_W-1:0] egress;
  logic                      full_word;

  assign hit = req_valid && req_addr >= SREG_SELECT && req_addr <= SREG_INT_ENABLE;
  assign wr  = hit && req_write;
  assign rd  = hit && !req_write;
  if (NUM_PORTS < 2 ** SELECT_FIELD_W) begin : g_select_range
    assign select_ok = select_q < SELECT_FIELD_W'(NUM_PORTS);
  end else begin : g_select_all
    assign select_ok = 1'b1;
  end
  assign egress = SELECT_W'(select_q);
  assign full_word = req_strb == 4'hF;

  function automatic logic [31:0] merge_bytes(input logic [31:0] old, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // TABLE COMMANDS
  table_cmd_t command;

  always_comb begin
    command      = '0;
    command.data = req_wdata;
    case (req_addr)
      SREG_INDEX: begin
        command.valid = wr && req_strb[0];
        command.op    = TOP_INDEX;
      end
      SREG_DATA: begin
        command.valid = (wr && full_word) || rd;
        command.op    = req_write ? TOP_WRITE : TOP_READ;
      end
      SREG_COUNT: begin
        command.valid = wr && full_word;
        command.op    = TOP_COUNT;
      end
      SREG_COMMIT: begin
        command.valid = wr && full_word;
        command.op    = TOP_COMMIT;
      end
      SREG_CANCEL: begin
        command.valid = wr && req_strb[0] && req_wdata[0];
        command.op    = TOP_CANCEL;
      end
      default: begin
      end
    endcase
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_cmd
    always_comb begin
      table_cmd[port]       = command;
      table_cmd[port].valid = command.valid && select_ok && egress == SELECT_W'(port);
    end
  end

  // GLOBAL REGISTERS
  logic [NUM_PORTS-1:0] int_status_q;
  logic [NUM_PORTS-1:0] int_enable_q;
  logic [NUM_PORTS-1:0] reject_set;
  logic [NUM_PORTS-1:0] int_clear;
  logic                 irq_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_reject
    assign reject_set[port] = report[port].events.reject;
  end

  assign int_clear = (wr && req_addr == SREG_INT_STATUS && req_strb[0]) ? req_wdata[NUM_PORTS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_q     <= '0;
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (wr && req_addr == SREG_SELECT && req_strb[0]) begin
        select_q <= req_wdata[SELECT_FIELD_W-1:0];
      end
      int_status_q <= reject_set | (int_status_q & ~int_clear);
      if (wr && req_addr == SREG_INT_ENABLE && req_strb[0]) begin
        int_enable_q <= req_wdata[NUM_PORTS-1:0];
      end
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  assign irq = irq_q;

  // PER EGRESS REGISTERS
  logic    [         NUM_PORTS-1:0] enable_q;
  logic    [         NUM_PORTS-1:0] rejected_q;
  reject_e                          cause_q       [NUM_PORTS];
  logic    [         NUM_PORTS-1:0] refused_q;
  logic    [         NUM_PORTS-1:0] cancel_hit_q;
  logic    [         NUM_PORTS-1:0] cancel_miss_q;
  logic    [            RATE_W-1:0] rate_q        [NUM_PORTS];
  logic    [NUM_PORTS*WEIGHT_W-1:0] weight_q      [NUM_PORTS];
  logic    [          WEIGHT_W-1:0] weight_local_q[NUM_PORTS];
  logic    [                  31:0] min_lead_q    [NUM_PORTS];
  logic    [          LENGTH_W-1:0] min_slot_q    [NUM_PORTS];
  logic    [             REM_W-1:0] window_q      [NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic         here;
    logic         status_clear;
    table_event_t report_events;

    assign here = wr && select_ok && egress == SELECT_W'(port);
    assign status_clear = here && req_addr == SREG_STATUS && req_strb[1];
    assign report_events = report[port].events;

    // Status bits that the table sets in the cycle of a clearing write stay set
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rejected_q[port]    <= 1'b0;
        cause_q[port]       <= REJECT_LEAD;
        refused_q[port]     <= 1'b0;
        cancel_hit_q[port]  <= 1'b0;
        cancel_miss_q[port] <= 1'b0;
      end else begin
        rejected_q[port]    <= report_events.reject || (rejected_q[port] && !(status_clear && req_wdata[8]));
        refused_q[port]     <= report_events.refuse || (refused_q[port] && !(status_clear && req_wdata[9]));
        cancel_hit_q[port]  <= report_events.cancel_hit || (cancel_hit_q[port] && !(status_clear && req_wdata[10]));
        cancel_miss_q[port] <= report_events.cancel_miss || (cancel_miss_q[port] && !(status_clear && req_wdata[11]));
        if (report_events.reject) begin
          cause_q[port] <= report_events.cause;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        enable_q[port]       <= 1'b0;
        rate_q[port]         <= RATE_RESET;
        weight_q[port]       <= {NUM_PORTS{WEIGHT_RESET}};
        weight_local_q[port] <= WEIGHT_RESET;
        min_lead_q[port]     <= MIN_LEAD_RESET;
        min_slot_q[port]     <= MIN_SLOT_RESET;
        window_q[port]       <= WINDOW_RESET;
      end else if (here) begin
        case (req_addr)
          SREG_CTRL: begin
            if (req_strb[0]) begin
              enable_q[port] <= req_wdata[0];
            end
          end
          SREG_RATE: begin
            rate_q[port] <= RATE_W'(merge_bytes(32'(rate_q[port]), req_wdata, req_strb));
          end
          SREG_WEIGHT: begin
            weight_q[port] <= (NUM_PORTS * WEIGHT_W)'(merge_bytes(32'(weight_q[port]), req_wdata, req_strb));
          end
          SREG_WEIGHT_LOCAL: begin
            if (req_strb[0]) begin
              weight_local_q[port] <= req_wdata[WEIGHT_W-1:0];
            end
          end
          SREG_MIN_LEAD: begin
            min_lead_q[port] <= merge_bytes(min_lead_q[port], req_wdata, req_strb);
          end
          SREG_MIN_SLOT: begin
            min_slot_q[port] <= LENGTH_W'(merge_bytes(32'(min_slot_q[port]), req_wdata, req_strb));
          end
          SREG_WINDOW: begin
            window_q[port] <= REM_W'(merge_bytes(32'(window_q[port]), req_wdata, req_strb));
          end
          default: begin
          end
        endcase
      end
    end

    assign cfg[port].enable   = enable_q[port];
    assign cfg[port].rate     = rate_q[port];
    assign cfg[port].min_lead = min_lead_q[port];
    assign cfg[port].min_slot = min_slot_q[port];
    assign cfg[port].window   = window_q[port];

    for (genvar ingress = 0; ingress < NUM_EGRESS; ingress++) begin : g_weight
      if (ingress < NUM_PORTS) begin : g_link
        assign cfg[port].weight[ingress] = weight_q[port][WEIGHT_W*ingress+:WEIGHT_W];
      end else begin : g_local
        assign cfg[port].weight[ingress] = weight_local_q[port];
      end
    end
  end

  // READ
  logic [31:0] read_value;

  always_comb begin
    table_status_t                          state;
    logic          [NUM_PORTS*WEIGHT_W-1:0] weights;

    state      = report[egress].status;
    weights    = weight_q[egress];
    read_value = '0;
    case (req_addr)
      SREG_SELECT:     read_value = 32'(select_q);
      SREG_INT_STATUS: read_value = 32'(int_status_q);
      SREG_INT_ENABLE: read_value = 32'(int_enable_q);
      default: begin
        if (select_ok) begin
          case (req_addr)
            SREG_CTRL:         read_value = 32'(enable_q[egress]);
            SREG_STATUS: begin
              read_value[0]     = state.pending;
              read_value[1]     = state.active_bank;
              read_value[2]     = state.active;
              read_value[3]     = enable_q[egress];
              read_value[8]     = rejected_q[egress];
              read_value[9]     = refused_q[egress];
              read_value[10]    = cancel_hit_q[egress];
              read_value[11]    = cancel_miss_q[egress];
              read_value[13:12] = cause_q[egress];
            end
            SREG_INDEX:        read_value = 32'(state.index);
            SREG_COUNT: begin
              read_value[COUNT_W-1:0] = state.shadow_count;
              read_value[16+:COUNT_W] = state.active_count;
            end
            SREG_COMMIT:       read_value = state.start_ns[31:0];
            SREG_START_HIGH:   read_value = state.start_ns[63:32];
            SREG_RATE:         read_value = 32'(rate_q[egress]);
            SREG_WEIGHT:       read_value = 32'(weights);
            SREG_WEIGHT_LOCAL: read_value = 32'(weight_local_q[egress]);
            SREG_MIN_LEAD:     read_value = min_lead_q[egress];
            SREG_MIN_SLOT:     read_value = 32'(min_slot_q[egress]);
            SREG_WINDOW:       read_value = 32'(window_q[egress]);
            default:           read_value = '0;
          endcase
        end
      end
    endcase
  end

  // The table's read data is its shadow bank's prefetched output, so every register answers in the
  // cycle of its access
  assign rsp_rdata = !rd ? '0 : (req_addr == SREG_DATA && select_ok) ? report[egress].rdata : read_value;

endmodule
