// Build parameters, encodings and shared types of the switch core.
package cps_pkg;

  // BUILD SELECTION
`ifdef CPS_BUILD_SMALL
  localparam int NUM_PORTS = 4;
  localparam int BEAT_DW = 4;
  localparam int LINK_WIDTH = 4;
  localparam int SLOT_ENTRIES = 64;
  localparam int CELL_DW = 8;  // two 128-bit beats
  localparam int EGRESS_BUFFER_BEATS = 128;
`else
  localparam int NUM_PORTS = 8;
  localparam int BEAT_DW = 8;
  localparam int LINK_WIDTH = 8;
  localparam int SLOT_ENTRIES = 256;
  localparam int CELL_DW = 16;  // two 256-bit beats
  localparam int EGRESS_BUFFER_BEATS = 64;
`endif

  // FABRIC
  localparam int BEAT_W = 32 * BEAT_DW;
  localparam int NUM_VC = 2;
  localparam int NUM_CLS = 3;
  localparam int NUM_EGRESS = NUM_PORTS + 1;
  localparam int LOCAL_PORT = NUM_PORTS;
  localparam int PORT_W = $clog2(NUM_EGRESS);
  localparam int NUM_TC = 8;
  localparam int TC_W = $clog2(NUM_TC);
  localparam int RX_WRITE_LAG = 3;  // a first beat at the receive pins reaches the write stage

  // TLP SIZES
  localparam int MAX_PAYLOAD_DW = 128;
  localparam int MAX_TLP_DW = MAX_PAYLOAD_DW + 4;
  localparam int MAX_TLP_BEATS = (MAX_TLP_DW + 1 + BEAT_DW - 1) / BEAT_DW;  // with a digest
  localparam int BEATS_W = $clog2(MAX_TLP_BEATS + 1);
  localparam int LEN_W = 11;  // payload dwords 0 to 1024
  localparam int DCRD_W = 8;  // data credits of one TLP or an availability clip
  localparam int HCRD_W = 2;  // header credit availability clip
  localparam int BACKLOG_DW_W = 12;  // dwords accepted for an egress and not yet on its link

  // EGRESS BUFFER
  localparam int EGRESS_BUFFER_TLPS = 16;  // TLPs accepted for an egress and not yet out of its buffer
  localparam int BEAT_ROOM_W = $clog2(EGRESS_BUFFER_BEATS + 1);
  localparam int TLP_ROOM_W = $clog2(EGRESS_BUFFER_TLPS + 1);
  localparam int SLOT_IDX_W = $clog2(SLOT_ENTRIES);

  // BUFFER SIZES PER PORT
  localparam int HEAD_ENTRIES_VC0 = 64;
  localparam int HEAD_ENTRIES_VC1 = 16;
  localparam int DATA_CELLS_VC0 = 256;
  localparam int DATA_CELLS_VC1 = 64;
  localparam int MAX_TLP_CELLS = (MAX_PAYLOAD_DW + 1 + CELL_DW - 1) / CELL_DW;  // with a digest
  localparam int HEAD_IDX_W = $clog2(HEAD_ENTRIES_VC0);

  // Entries and cells held back from the advertised credits so that a
  // nullified TLP still being read out never takes the space of a TLP that
  // reuses its credits.
  localparam int SPARE_TLPS_VC0 = 2;
  localparam int SPARE_TLPS_VC1 = 1;

  // ADVERTISED CREDITS
  // Header credits sum to at most the head entries less the spares, and data
  // credits are bounded by the cells under the worst packing of TLP sizes.
  // cps_top checks both bounds at elaboration.
  localparam int CRD_PH_VC0 = 24;
  localparam int CRD_NPH_VC0 = 16;
  localparam int CRD_CPLH_VC0 = 16;
  localparam int CRD_PH_VC1 = 6;
  localparam int CRD_NPH_VC1 = 2;
  localparam int CRD_CPLH_VC1 = 4;
`ifdef CPS_BUILD_SMALL
  localparam int CRD_PD_VC0 = 150;
  localparam int CRD_NPD_VC0 = 32;
  localparam int CRD_CPLD_VC0 = 150;
  localparam int CRD_PD_VC1 = 34;
  localparam int CRD_NPD_VC1 = 4;
  localparam int CRD_CPLD_VC1 = 32;
`else
  localparam int CRD_PD_VC0 = 376;
  localparam int CRD_NPD_VC0 = 32;
  localparam int CRD_CPLD_VC0 = 376;
  localparam int CRD_PD_VC1 = 96;
  localparam int CRD_NPD_VC1 = 8;
  localparam int CRD_CPLD_VC1 = 64;
`endif

  // FLOW CONTROL COUNTERS
  localparam int FC_HDR_W = 8;
  localparam int FC_DATA_W = 12;
  localparam int NUM_FC_TYPES = 6;

  // ENCODINGS
  typedef enum logic [1:0] {
    CLS_P   = 2'd0,
    CLS_NP  = 2'd1,
    CLS_CPL = 2'd2
  } cls_e;

  typedef enum logic [1:0] {
    LINK_DOWN     = 2'd0,
    LINK_L0       = 2'd1,
    LINK_L1       = 2'd2,
    LINK_RECOVERY = 2'd3
  } link_state_e;

  typedef enum logic [2:0] {
    FC_PH   = 3'd0,
    FC_PD   = 3'd1,
    FC_NPH  = 3'd2,
    FC_NPD  = 3'd3,
    FC_CPLH = 3'd4,
    FC_CPLD = 3'd5
  } fc_type_e;

  // Action of the local port on a TLP routed to it
  typedef enum logic [2:0] {
    LOC_NONE     = 3'd0,  // not for the local port
    LOC_CFG      = 3'd1,  // configuration request to one of the switch's functions
    LOC_UR       = 3'd2,  // unsupported request, completed with UR when non-posted
    LOC_MSG      = 3'd3,  // message that ends in the switch
    LOC_CPL_UNEX = 3'd4   // completion that no port claims
  } loc_op_e;

  // End of a TLP on the ingress write side
  typedef enum logic [1:0] {
    END_GOOD = 2'd0,
    END_NULL = 2'd1,  // nullified by the link partner
    END_ERR  = 2'd2   // ended in error (length mismatch)
  } end_status_e;

  // Errors reported to configuration space
  typedef enum logic [2:0] {
    EV_MALFORMED   = 3'd0,
    EV_UR          = 3'd1,
    EV_RX_OVERFLOW = 3'd2,
    EV_POISONED    = 3'd3,
    EV_UNEXP_CPL   = 3'd4,
    EV_INTERNAL    = 3'd5
  } err_kind_e;

  // Hops whose parity check can be tested by injection, and their counters
  typedef enum logic [1:0] {
    HOP_XBAR_IN  = 2'd0,
    HOP_XBAR_OUT = 2'd1,
    HOP_EGRESS   = 2'd2,
    HOP_NONE     = 2'd3
  } hop_e;

  localparam int NUM_HOPS = 3;

  // Parity bit an injection inverts
  typedef enum logic [1:0] {
    INJECT_HDR  = 2'd0,  // descriptor parity of the first beat
    INJECT_PAY0 = 2'd1,  // highest lane of the first beat
    INJECT_LATE = 2'd2,  // lane 0 of the second beat
    INJECT_NONE = 2'd3
  } inject_kind_e;

  // Armed injection as the hops see it. The tag flips with every arming, so
  // a report of an injection made for an older arming clears nothing.
  typedef struct packed {
    logic         armed;
    logic         fresh;  // first cycle of a new arming
    logic         tag;
    hop_e         hop;
    inject_kind_e kind;
    logic [2:0]   port;
  } inject_cmd_t;

  // Descriptor that travels beside every TLP
  typedef struct packed {
    logic [PORT_W-1:0]  egress;
    logic               vc;
    cls_e               cls;
    logic [TC_W-1:0]    tc;
    logic [LEN_W-1:0]   len_dw;
    logic [DCRD_W-1:0]  data_credits;
    logic [BEATS_W-1:0] beats;
    logic               hdr4;
    logic               td;
    logic               ro;
    logic               ido;
    logic               ep;
    logic               bcast;
    logic [15:0]        id;  // requester ID, or completer ID of a completion
    loc_op_e            loc_op;
  } cps_desc_t;

  // One beat with its lane parity
  typedef struct packed {
    logic [BEAT_W-1:0]  data;
    logic [BEAT_DW-1:0] par;   // even parity of each 32-bit lane
    logic [BEAT_DW-1:0] dwen;  // dword valid
    logic               sop;
    logic               eop;
  } cps_beat_t;

  // Bridge registers that routing needs, copied from configuration space
  typedef struct packed {
    logic [7:0]  pri_bus;
    logic [7:0]  sec_bus;
    logic [7:0]  sub_bus;
    logic [31:0] io_base;     // 4 KB granule, low 12 bits zero
    logic [31:0] io_limit;    // low 12 bits ones
    logic [31:0] mem_base;    // 1 MB granule, low 20 bits zero
    logic [31:0] mem_limit;   // low 20 bits ones
    logic [63:0] pref_base;   // 1 MB granule, low 20 bits zero
    logic [63:0] pref_limit;  // low 20 bits ones
    logic        io_en;
    logic        mem_en;
    logic        bus_master;
    logic [2:0]  mps;         // Max_Payload_Size encoding
    logic        d3hot;
  } cps_bridge_cfg_t;

  // FUNCTIONS
  function automatic logic lane_parity(input logic [31:0] lane);
    return ^lane;
  endfunction

  function automatic logic [BEAT_DW-1:0] beat_parity(input logic [BEAT_W-1:0] data);
    logic [BEAT_DW-1:0] par;
    for (int lane = 0; lane < BEAT_DW; lane++) begin
      par[lane] = ^data[32*lane+:32];
    end
    return par;
  endfunction

  // Lanes that hold header dwords in the first beat
  function automatic logic [BEAT_DW-1:0] header_lanes(input logic hdr4);
    logic [BEAT_DW-1:0] mask;
    for (int lane = 0; lane < BEAT_DW; lane++) begin
      mask[lane] = (lane < 3) || (lane == 3 && hdr4);
    end
    return mask;
  endfunction

  // Valid lanes whose parity bit disagrees with their data
  function automatic logic [BEAT_DW-1:0] lane_errors(input logic [BEAT_W-1:0] data, input logic [BEAT_DW-1:0] par,
                                                     input logic [BEAT_DW-1:0] dwen);
    logic [BEAT_DW-1:0] errors;
    for (int lane = 0; lane < BEAT_DW; lane++) begin
      errors[lane] = dwen[lane] && (par[lane] != ^data[32*lane+:32]);
    end
    return errors;
  endfunction

  // What a parity check makes of one beat: a header error drops the TLP, a
  // payload error in the first beat poisons it, a later one ends it nullified
  typedef struct packed {
    logic hdr;
    logic pay0;
    logic late;
  } parity_verdict_t;

  function automatic parity_verdict_t parity_verdict(input logic abort, input logic sop, input logic desc_err,
                                                     input logic [BEAT_DW-1:0] lane_err,
                                                     input logic [BEAT_DW-1:0] hdr_mask);
    parity_verdict_t verdict;
    verdict.hdr  = !abort && sop && (desc_err || |(lane_err & hdr_mask));
    verdict.pay0 = !abort && sop && !verdict.hdr && |(lane_err & ~hdr_mask);
    verdict.late = !abort && !sop && (desc_err || |lane_err);
    return verdict;
  endfunction

  // A TLP qualifies for an injection of this kind at its first beat
  function automatic logic inject_fits(input inject_kind_e kind, input logic [BEAT_DW-1:0] dwen,
                                       input logic [BEAT_DW-1:0] hdr_mask, input logic [BEATS_W-1:0] beats);
    case (kind)
      INJECT_HDR:  return 1'b1;
      INJECT_PAY0: return dwen[BEAT_DW-1] && !hdr_mask[BEAT_DW-1];
      INJECT_LATE: return beats > BEATS_W'(1);
      default:     return 1'b0;
    endcase
  endfunction

  function automatic logic desc_parity(input cps_desc_t desc);
    return ^desc;
  endfunction

  // Header flow-control type of a class
  function automatic fc_type_e hdr_fc_type(input cls_e cls);
    case (cls)
      CLS_P:   return FC_PH;
      CLS_NP:  return FC_NPH;
      default: return FC_CPLH;
    endcase
  endfunction

  // Data credits of a payload, one credit a 16 bytes. The result wraps above
  // 1020 dwords, which only a TLP over the maximum payload can carry, and such
  // a TLP is discarded as malformed before its descriptor is stored.
  function automatic logic [DCRD_W-1:0] data_credits_of(input logic [LEN_W-1:0] len_dw);
    return DCRD_W'((len_dw + LEN_W'(3)) >> 2);
  endfunction

  // Beats of a TLP with the given header, payload and digest
  function automatic logic [BEATS_W-1:0] beats_of(input logic hdr4, input logic [LEN_W-1:0] len_dw,
                                                  input logic td);
    logic [LEN_W+1:0] total_dw;
    total_dw = (LEN_W + 2)'(len_dw) + (LEN_W + 2)'(td) + (hdr4 ? (LEN_W + 2)'(4 + BEAT_DW - 1) : (LEN_W + 2)'(3 + BEAT_DW - 1));
    return BEATS_W'(total_dw >> $clog2(BEAT_DW));
  endfunction

endpackage
