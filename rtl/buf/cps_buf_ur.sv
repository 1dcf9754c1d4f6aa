// UR set of an ingress buffer: flushed requests that keep their entries until their UR records are handed over.
module cps_buf_ur
  import cps_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // REQUESTS LEAVING THE QUEUES OF A FLUSHED EGRESS
    input logic [NUM_VC-1:0]                 move_valid,
    input logic [NUM_VC-1:0][HEAD_IDX_W-1:0] move_entry,

    // HEADER READ FROM THE HEAD STORE
    output logic [    NUM_VC-1:0]                     read_valid,
    output logic [HEAD_IDX_W-1:0]                     read_entry,
    input  logic [    NUM_VC-1:0][BEAT_W+BEAT_DW-1:0] read_beat,

    // RELEASE OF THE ENTRY, ITS CELLS AND CREDITS
    output logic [    NUM_VC-1:0] release_valid,
    output logic [HEAD_IDX_W-1:0] release_entry,
    input  logic [    NUM_VC-1:0] release_ready,

    // HANDOVER TO THE LOCAL SINK
    cps_hdr_if.src ur
);

  localparam int HDR_DW = 4;

  typedef enum logic [2:0] {
    UR_IDLE,
    UR_READ,
    UR_CAPTURE,
    UR_OFFER,
    UR_RELEASE
  } ur_state_e;

  // SETS AND PICKS PER VC
  logic [NUM_VC-1:0]                 pick_valid;
  logic [NUM_VC-1:0][HEAD_IDX_W-1:0] pick_entry;
  logic [NUM_VC-1:0]                 take;

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
    localparam int ENTRIES = vc == 0 ? HEAD_ENTRIES_VC0 : HEAD_ENTRIES_VC1;

    logic [ENTRIES-1:0] set_q;
    logic [ENTRIES-1:0] lowest;

    // The order among flushed requests is free, so the lowest entry goes first
    assign lowest = set_q & (~set_q + ENTRIES'(1));
    assign pick_valid[vc] = |set_q;

    always_comb begin
      pick_entry[vc] = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (lowest[entry]) begin
          pick_entry[vc] = pick_entry[vc] | HEAD_IDX_W'(entry);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        set_q <= '0;
      end else begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (move_valid[vc] && move_entry[vc] == HEAD_IDX_W'(entry)) begin
            set_q[entry] <= 1'b1;
          end else if (take[vc] && lowest[entry]) begin
            set_q[entry] <= 1'b0;
          end
        end
      end
    end
  end

  // HANDOVER SEQUENCE
  // One request at a time: read its header, offer it until the sink takes it, then free it.
  // The head store answers in the cycle after its read.
  ur_state_e                      state_q;
  logic                           vc_q;
  logic                           last_vc_q;
  logic      [    HEAD_IDX_W-1:0] entry_q;
  logic                           start;
  logic                           start_vc;
  logic      [        HDR_DW-1:0] hdr_lane_ok;
  logic      [             127:0] hdr;
  logic                           hdr_ok;
  logic      [BEAT_W+BEAT_DW-1:0] beat;

  // When both VCs hold requests, the one not served last goes first
  assign start    = state_q == UR_IDLE && |pick_valid;
  assign start_vc = &pick_valid ? !last_vc_q : pick_valid[1];
  assign take     = start ? NUM_VC'(1) << start_vc : '0;

  assign beat     = read_beat[vc_q];

  always_comb begin
    for (int lane = 0; lane < HDR_DW; lane++) begin
      hdr[127-32*lane-:32] = beat[32*lane+:32];
      hdr_lane_ok[lane]    = beat[BEAT_W+lane] == ^beat[32*lane+:32];
    end
  end

  // A header that fails its lane parity makes no record, and the request is only freed
  assign hdr_ok = &hdr_lane_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q    <= UR_IDLE;
      vc_q       <= 1'b0;
      last_vc_q  <= 1'b0;
      read_valid <= '0;
      ur.valid   <= 1'b0;
    end else begin
      read_valid <= '0;
      unique case (state_q)
        UR_IDLE: begin
          if (start) begin
            state_q    <= UR_READ;
            vc_q       <= start_vc;
            last_vc_q  <= start_vc;
            read_valid <= take;
          end
        end
        UR_READ: begin
          state_q <= UR_CAPTURE;
        end
        UR_CAPTURE: begin
          ur.valid <= hdr_ok;
          state_q  <= hdr_ok ? UR_OFFER : UR_RELEASE;
        end
        UR_OFFER: begin
          if (ur.ready) begin
            ur.valid <= 1'b0;
            state_q  <= UR_RELEASE;
          end
        end
        UR_RELEASE: begin
          if (release_ready[vc_q]) begin
            state_q <= UR_IDLE;
          end
        end
        default: state_q <= UR_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      entry_q <= pick_entry[start_vc];
    end
    if (state_q == UR_CAPTURE) begin
      ur.hdr <= hdr;
    end
  end

  assign read_entry    = entry_q;
  assign release_valid = state_q == UR_RELEASE ? NUM_VC'(1) << vc_q : '0;
  assign release_entry = entry_q;
  assign ur.port       = PORT_W'(PORT);

endmodule
