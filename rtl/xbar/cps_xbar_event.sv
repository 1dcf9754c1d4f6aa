// Round-robin merge of the crossbar's parity error reports onto one event port.
module cps_xbar_event
  import cps_pkg::*;
#(
    parameter int NUM_SOURCES = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic [NUM_SOURCES-1:0]        report_valid,
    input  logic [NUM_SOURCES-1:0][127:0] report_hdr,
    output logic [NUM_SOURCES-1:0]        report_ack,

    cps_event_if.src err_event
);

  logic [NUM_SOURCES-1:0] pick;
  logic [          127:0] pick_hdr;

  cps_rr_arbiter #(
      .WIDTH(NUM_SOURCES)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(report_valid),
      .grant  (pick),
      .take   (|report_valid),
      .winner (pick),
      .stay   (1'b0),
      .pointer()
  );

  always_comb begin
    pick_hdr = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      pick_hdr |= report_hdr[source] & {128{pick[source]}};
    end
  end

  assign report_ack = pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_event.valid <= 1'b0;
    end else begin
      err_event.valid <= |report_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (|report_valid) begin
      err_event.hdr <= pick_hdr;
    end
  end

  assign err_event.kind = EV_INTERNAL;

endmodule
