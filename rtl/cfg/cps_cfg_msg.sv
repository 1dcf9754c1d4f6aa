// Messages made by the switch: error messages, collapsed INTx wires and the gathered PME_TO_Ack.
module cps_cfg_msg
  import cps_pkg::*;
  import cps_cfg_pkg::*;
(
    input logic clk,
    input logic pcie_rst_n,

    input logic [NUM_PORTS-1:0] port_up,

    // ERRORS RECORDED WHILE THEIR MESSAGE IS ALLOWED
    input logic [NUM_PORTS-1:0][NUM_ERR_MSG-1:0] err_set,
    input logic                                  upstream_serr_en,        // function 0's command
    input logic                                  upstream_bridge_serr_en, // and bridge control

    // MESSAGES RECEIVED
    input logic              rx_msg_valid,  // INTx or PME_TO_Ack ended in the local sink
    input logic [       7:0] rx_msg_code,
    input logic [PORT_W-1:0] rx_msg_port,
    input logic              turn_off,      // PME_Turn_Off stored at the upstream port

    // REQUESTER IDS
    input logic [7:0] captured_bus,
    input logic [4:0] captured_dev,
    input logic [7:0] upstream_sec_bus,

    // TO THE LOCAL SOURCE
    output logic msg_valid,
    output msg_t msg,
    input  logic msg_ready
);

  localparam int ERR_REQS = NUM_PORTS * NUM_ERR_MSG;
  localparam int INTX_REQ = ERR_REQS;  // first of the four upstream wires
  localparam int ACK_REQ = ERR_REQS + NUM_INTX;
  localparam int REQS = ACK_REQ + 1;
  localparam int ACK_CNT_W = $clog2(NUM_PORTS);  // one owed answer for each downstream port
  localparam int TURN_OFF_LAG = RX_WRITE_LAG + 2;  // receive pipeline, enqueue and cue register

  logic [REQS-1:0] req;
  logic [REQS-1:0] pick;
  logic            handoff;

  assign handoff = msg_valid && msg_ready;

  // PENDING ERROR MESSAGES
  // An error recorded in the cycle of the handoff sets its flag again, so every error is
  // followed by a message that leaves after it. The messages of functions 1 and up are dropped
  // while function 0's SERR# enables stop them.
  logic [  NUM_PORTS-1:0][NUM_ERR_MSG-1:0] err_pending_q;
  logic [  NUM_PORTS-1:0][NUM_ERR_MSG-1:0] err_taken;
  logic [  NUM_PORTS-1:0][NUM_ERR_MSG-1:0] err_stopped;
  logic [NUM_ERR_MSG-1:0]                  downstream_stopped;

  assign err_taken = handoff ? pick[ERR_REQS-1:0] : '0;

  always_comb begin
    downstream_stopped                   = '0;
    downstream_stopped[ERR_MSG_COR]      = !upstream_bridge_serr_en;
    downstream_stopped[ERR_MSG_NONFATAL] = !(upstream_bridge_serr_en && upstream_serr_en);
    downstream_stopped[ERR_MSG_FATAL]    = !(upstream_bridge_serr_en && upstream_serr_en);
    err_stopped                          = {NUM_PORTS{downstream_stopped}};
    err_stopped[0]                       = '0;
  end

  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      err_pending_q <= '0;
    end else begin
      err_pending_q <= ((err_pending_q & ~err_taken) | err_set) & ~err_stopped;
    end
  end

  // MESSAGES RECEIVED
  logic                 rx_intx;
  logic                 rx_assert;
  logic [          1:0] rx_wire;
  logic [NUM_PORTS-1:1] rx_ack;

  assign rx_intx   = rx_msg_valid && rx_msg_code[7:3] == CODE_ASSERT_INTA[7:3];
  assign rx_assert = !rx_msg_code[2];
  assign rx_wire   = rx_msg_code[1:0];

  always_comb begin
    for (int port = 1; port < NUM_PORTS; port++) begin
      rx_ack[port] = rx_msg_valid && rx_msg_code == CODE_PME_TO_ACK && rx_msg_port == PORT_W'(port);
    end
  end

  // INTX WIRES OF THE DOWNSTREAM PORTS
  logic [NUM_PORTS-1:1][NUM_INTX-1:0] wire_q;

  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      wire_q <= '0;
    end else begin
      for (int port = 1; port < NUM_PORTS; port++) begin
        for (int line = 0; line < NUM_INTX; line++) begin
          if (!port_up[port]) begin
            wire_q[port][line] <= 1'b0;
          end else if (rx_intx && rx_msg_port == PORT_W'(port) && rx_wire == 2'(line)) begin
            wire_q[port][line] <= rx_assert;
          end
        end
      end
    end
  end

  // UPSTREAM WIRES
  // Wire x of port p drives upstream wire (x + p - 1) mod 4.
  logic [NUM_INTX-1:0] up_wire;
  logic [NUM_INTX-1:0] sent_q;  // state of the last message sent for each wire
  logic [NUM_INTX-1:0] intx_taken;

  always_comb begin
    logic [1:0] upstream_line;
    up_wire = '0;
    for (int port = 1; port < NUM_PORTS; port++) begin
      for (int line = 0; line < NUM_INTX; line++) begin
        upstream_line = 2'(unsigned'(line + port - 1));
        if (wire_q[port][line]) begin
          up_wire[upstream_line] = 1'b1;
        end
      end
    end
  end

  assign intx_taken = handoff ? pick[INTX_REQ+:NUM_INTX] : '0;

  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      sent_q <= '0;
    end else begin
      sent_q <= (sent_q & ~intx_taken) | (up_wire & intx_taken);
    end
  end

  // PME_TO_ACK GATHERING
  logic                 waiting_q;
  logic [NUM_PORTS-1:1] wait_q;  // ports that have not answered
  logic [NUM_PORTS-1:1] remaining;
  logic                 gathered;
  logic [ACK_CNT_W-1:0] ack_count_q;  // PME_TO_Ack owed upstream
  logic                 ack_taken;
  logic                 ack_handed_q;  // one handed to the local source that has not left
  logic                 ack_room;
  logic [NUM_PORTS-1:1] up_since_q[TURN_OFF_LAG];  // up in every cycle since the PME_Turn_Off was at the pins

  // The cue comes TURN_OFF_LAG cycles after the PME_Turn_Off's last beat was at the pins, and the
  // ports to wait for are those up then. A port that went down in between has answered.
  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      for (int stage = 0; stage < TURN_OFF_LAG; stage++) begin
        up_since_q[stage] <= '0;
      end
    end else begin
      up_since_q[0] <= port_up[NUM_PORTS-1:1];
      for (int stage = 1; stage < TURN_OFF_LAG; stage++) begin
        up_since_q[stage] <= up_since_q[stage-1] & port_up[NUM_PORTS-1:1];
      end
    end
  end

  assign remaining = wait_q & port_up[NUM_PORTS-1:1] & ~rx_ack;
  assign gathered  = waiting_q && !turn_off && remaining == '0;
  assign ack_taken = handoff && pick[ACK_REQ];
  assign ack_room  = (ACK_CNT_W + 1)'(ack_count_q) + (ACK_CNT_W + 1)'(ack_handed_q) < (ACK_CNT_W + 1)'(NUM_PORTS - 1);

  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      waiting_q    <= 1'b0;
      wait_q       <= '0;
      ack_count_q  <= '0;
      ack_handed_q <= 1'b0;
    end else begin
      if (turn_off) begin
        waiting_q <= 1'b1;
        wait_q    <= up_since_q[TURN_OFF_LAG-1] & port_up[NUM_PORTS-1:1];
      end else begin
        wait_q <= remaining;
        if (gathered) begin
          waiting_q <= 1'b0;
        end
      end

      // An answer beyond the owed ones that can be held is dropped. The local source holds one
      // message, and it leaves once the source is ready again.
      ack_count_q <= ack_count_q + ACK_CNT_W'(gathered && ack_room) - ACK_CNT_W'(ack_taken);
      if (handoff) begin
        ack_handed_q <= pick[ACK_REQ];
      end else if (msg_ready) begin
        ack_handed_q <= 1'b0;
      end
    end
  end

  // ROUND ROBIN OVER THE REQUESTS
  assign req[ERR_REQS-1:0]       = err_pending_q;
  assign req[INTX_REQ+:NUM_INTX] = up_wire ^ sent_q;
  assign req[ACK_REQ]            = ack_count_q != '0;
  assign msg_valid               = |req;

  cps_rr_arbiter #(
      .WIDTH(REQS)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (pcie_rst_n),
      .request(req),
      .grant  (pick),
      .take   (handoff),
      .winner (pick),
      .stay   (1'b0),
      .pointer()
  );

  // MESSAGE OF THE PICKED REQUEST
  function automatic logic [7:0] err_code(input int kind);
    case (kind)
      ERR_MSG_COR:      return CODE_ERR_COR;
      ERR_MSG_NONFATAL: return CODE_ERR_NONFATAL;
      default:          return CODE_ERR_FATAL;
    endcase
  endfunction

  logic [15:0] upstream_id;

  assign upstream_id = {captured_bus, captured_dev, 3'b000};

  // The pick is one-hot, so the fields are an OR of the picked request's fields.
  always_comb begin
    msg.code         = pick[ACK_REQ] ? CODE_PME_TO_ACK : '0;
    msg.routing      = pick[ACK_REQ] ? MSG_GATHERED : '0;
    msg.requester_id = (pick[ACK_REQ] || pick[INTX_REQ+:NUM_INTX] != '0) ? upstream_id : '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int kind = 0; kind < NUM_ERR_MSG; kind++) begin
        if (pick[port*NUM_ERR_MSG+kind]) begin
          msg.code         = msg.code | err_code(kind);
          msg.requester_id = msg.requester_id | ((port == 0) ? upstream_id : {upstream_sec_bus, 5'(port - 1), 3'b000});
        end
      end
    end
    for (int line = 0; line < NUM_INTX; line++) begin
      if (pick[INTX_REQ+line]) begin
        msg.code    = msg.code | ((up_wire[line] ? CODE_ASSERT_INTA : CODE_DEASSERT_INTA) + 8'(line));
        msg.routing = msg.routing | MSG_LOCAL;
      end
    end
  end

endmodule
