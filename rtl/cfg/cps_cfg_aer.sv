// AER capability of one function: sticky status, mask, severity and header log.
module cps_cfg_aer
  import cps_pkg::*;
  import cps_cfg_pkg::*;
#(
    parameter logic [11:0] NEXT_OFFSET = 12'h000
) (
    input logic clk,
    input logic rst_n, // sticky registers follow the core reset only

    // ERROR EVENTS
    input cfg_event_t events[NUM_EVENT_SRC],

    // REGISTER ACCESS
    input  logic                  sel,
    input  logic [REG_ADDR_W-1:0] addr,
    input  logic                  write,
    input  logic [          31:0] wdata,
    input  logic [           3:0] strb,
    output logic [          31:0] rdata,

    // MESSAGE ENABLES
    input logic [3:0] report_en,     // UR, fatal, non-fatal, correctable reporting enables
    input logic       serr_en,
    input logic       cor_passes,    // the upstream bridge passes ERR_COR of this function
    input logic       uncor_passes,  // and ERR_NONFATAL and ERR_FATAL

    // RECORDED ERRORS
    output logic                   set_correctable,
    output logic                   set_nonfatal,
    output logic                   set_fatal,
    output logic                   set_unsupported,
    output logic                   set_parity,
    output logic                   uncorr_pulse,
    output logic                   corr_pulse,
    output logic                   internal_pulse,
    output logic [NUM_ERR_MSG-1:0] msg_set
);

  // REGISTERS
  logic [31:0]       ue_status_q;
  logic [31:0]       ue_mask_q;
  logic [31:0]       ue_severity_q;
  logic              ce_status_q;
  logic              ce_mask_q;
  logic [ 4:0]       fep_q;
  logic [ 3:0][31:0] hdr_log_q;

  // EVENT DECODE
  function automatic logic [4:0] ue_bit_of(input err_kind_e kind);
    case (kind)
      EV_MALFORMED:   return 5'(UE_MALFORMED);
      EV_UR:          return 5'(UE_UR);
      EV_RX_OVERFLOW: return 5'(UE_RX_OVERFLOW);
      EV_POISONED:    return 5'(UE_POISONED);
      EV_UNEXP_CPL:   return 5'(UE_UNEXP_CPL);
      EV_INTERNAL:    return 5'(UE_INTERNAL);
      default:        return 5'(UE_INTERNAL);
    endcase
  endfunction

  logic [NUM_EVENT_SRC-1:0][31:0] event_bits;
  logic [NUM_EVENT_SRC-1:0]       advisory;
  logic [NUM_EVENT_SRC-1:0]       fatal;
  logic [NUM_EVENT_SRC-1:0]       nonfatal;
  logic [NUM_EVENT_SRC-1:0]       unmasked;
  logic [NUM_EVENT_SRC-1:0]       is_ur;
  logic [NUM_EVENT_SRC-1:0]       is_internal;
  logic [             31:0]       ue_set;

  always_comb begin
    ue_set = '0;
    for (int src = 0; src < NUM_EVENT_SRC; src++) begin
      event_bits[src] = events[src].valid ? (32'h1 << ue_bit_of(events[src].kind)) : '0;
      advisory[src] = event_bits[src][UE_POISONED] && !ue_severity_q[UE_POISONED];
      fatal[src] = |(event_bits[src] & ue_severity_q);
      nonfatal[src] = events[src].valid && !fatal[src] && !advisory[src];
      unmasked[src] = |(event_bits[src] & ~ue_mask_q);
      is_ur[src] = event_bits[src][UE_UR];
      is_internal[src] = event_bits[src][UE_INTERNAL];
      ue_set = ue_set | event_bits[src];
    end
  end

  assign set_correctable = |advisory;
  assign set_nonfatal = |nonfatal;
  assign set_fatal = |fatal;
  assign set_unsupported = |is_ur;
  assign set_parity = ue_set[UE_POISONED];
  assign uncorr_pulse = |(unmasked & ~advisory);
  assign corr_pulse = |advisory && !ce_mask_q;
  assign internal_pulse = |is_internal;

  // ERROR MESSAGES
  logic [NUM_EVENT_SRC-1:0] reported;
  logic                     nonfatal_en;
  logic                     fatal_en;

  assign reported    = unmasked & (~is_ur | fatal | {NUM_EVENT_SRC{report_en[3]}});
  assign nonfatal_en = report_en[1] || serr_en;
  assign fatal_en    = report_en[2] || serr_en;

  assign msg_set[ERR_MSG_COR]      = (|advisory) && !ce_mask_q && report_en[0] && cor_passes;
  assign msg_set[ERR_MSG_NONFATAL] = |(reported & nonfatal) && nonfatal_en && uncor_passes;
  assign msg_set[ERR_MSG_FATAL]    = |(reported & fatal) && fatal_en && uncor_passes;

  // FIRST ERROR AND HEADER LOG
  logic         log_valid;
  logic [  4:0] log_bit;
  logic [127:0] log_hdr;
  logic         fep_valid;

  assign fep_valid = ue_status_q[fep_q];

  always_comb begin
    log_valid = 1'b0;
    log_bit   = '0;
    log_hdr   = '0;
    for (int src = NUM_EVENT_SRC - 1; src >= 0; src--) begin
      if (unmasked[src]) begin
        log_valid = 1'b1;
        log_bit   = ue_bit_of(events[src].kind);
        log_hdr   = events[src].hdr;
      end
    end
  end

  // REGISTER DECODE
  logic [31:0] write_mask;
  logic [31:0] write_clear;

  assign write_mask  = (sel && write) ? strobe_mask(strb) : '0;
  assign write_clear = wdata & write_mask;

  always_comb begin
    rdata = '0;
    if (sel) begin
      case (addr)
        REG_AER_HDR:     rdata = {NEXT_OFFSET, 4'h2, 16'h0001};
        REG_UE_STATUS:   rdata = ue_status_q;
        REG_UE_MASK:     rdata = ue_mask_q;
        REG_UE_SEVERITY: rdata = ue_severity_q;
        REG_CE_STATUS:   rdata = 32'(ce_status_q) << CE_ADVISORY;
        REG_CE_MASK:     rdata = 32'(ce_mask_q) << CE_ADVISORY;
        REG_AER_CTL:     rdata = {27'b0, fep_q};
        default: begin
          if (addr >= REG_HDR_LOG0 && addr <= REG_HDR_LOG3) begin
            rdata = hdr_log_q[2'(addr-REG_HDR_LOG0)];
          end
        end
      endcase
    end
  end

  // STICKY REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ue_status_q   <= '0;
      ue_mask_q     <= UE_MASK_RESET;
      ue_severity_q <= UE_SEVERITY_RESET;
      ce_status_q   <= 1'b0;
      ce_mask_q     <= 1'b1;
      fep_q         <= '0;
      hdr_log_q     <= '0;
    end else begin
      if (addr == REG_UE_STATUS) begin
        ue_status_q <= (ue_status_q & ~write_clear) | ue_set;
      end else begin
        ue_status_q <= ue_status_q | ue_set;
      end

      if (addr == REG_UE_MASK) begin
        ue_mask_q <= ((ue_mask_q & ~write_mask) | (wdata & write_mask)) & UE_IMPLEMENTED;
      end

      if (addr == REG_UE_SEVERITY) begin
        ue_severity_q <= ((ue_severity_q & ~write_mask) | (wdata & write_mask)) & UE_IMPLEMENTED;
      end

      if (addr == REG_CE_STATUS && write_clear[CE_ADVISORY]) begin
        ce_status_q <= |advisory;
      end else if (|advisory) begin
        ce_status_q <= 1'b1;
      end

      if (addr == REG_CE_MASK && write_mask[CE_ADVISORY]) begin
        ce_mask_q <= wdata[CE_ADVISORY];
      end

      if (log_valid && !fep_valid) begin
        fep_q <= log_bit;
        hdr_log_q[0] <= log_hdr[127:96];
        hdr_log_q[1] <= log_hdr[95:64];
        hdr_log_q[2] <= log_hdr[63:32];
        hdr_log_q[3] <= log_hdr[125] ? log_hdr[31:0] : 32'h0;
      end
    end
  end

endmodule
