// Grants and fairness of a round-robin arbiter, bound into cps_rr_arbiter.
module cps_rr_arbiter_checker #(
    parameter  int WIDTH   = 4,
    parameter  int PICKS   = 1,
    localparam int COUNT_W = $clog2(WIDTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [PICKS-1:0][WIDTH-1:0] request,
    input logic [PICKS-1:0][WIDTH-1:0] grant,
    input logic                        take,
    input logic [WIDTH-1:0]            winner,
    input logic                        stay,
    input logic [WIDTH-1:0]            pointer
);

  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_winner_onehot :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) take |-> $onehot(winner))
  else $error("pointer moved by winner %b", winner);

  a_pointer_onehot :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $onehot(pointer))
  else $error("pointer %b", pointer);

  for (genvar set = 0; set < PICKS; set++) begin : g_set
    logic own_take;  // the taken winner is this set's grant

    assign own_take = take && grant[set] != '0 && winner == grant[set];

    // GRANT
    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $onehot0(grant[set]))
    else $error("set %0d grant %b is not one-hot", set, grant[set]);

    a_grant_requested :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (grant[set] & ~request[set]) == '0)
    else $error("set %0d grant %b without a request (%b)", set, grant[set], request[set]);

    a_grant_given :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) request[set] != '0 |-> grant[set] != '0)
    else $error("set %0d requests %b without a grant", set, request[set]);

    // FAIRNESS
    // A request held high is passed over by fewer than WIDTH takes of this set's grants that move
    // the pointer on. A take of a winner from elsewhere (another set, or a choice made outside
    // the arbiter) may move the pointer back, so the count starts again after it, and a take
    // that stops the pointer at its winner is not counted.
    for (genvar requester = 0; requester < WIDTH; requester++) begin : g_fair
      logic [COUNT_W-1:0] passed;

      always_ff @(posedge clk) begin
        if (!rst_n || !request[set][requester] || (take && !own_take) || (take && winner[requester])) begin
          passed <= '0;
        end else if (own_take && !stay) begin
          passed <= passed + COUNT_W'(1);
        end
      end

      a_fair :
      assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) passed < COUNT_W'(WIDTH))
      else $error("set %0d requester %0d passed over %0d times", set, requester, passed);
    end
  end

endmodule
