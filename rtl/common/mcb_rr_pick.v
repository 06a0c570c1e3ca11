// Rotating-priority registered pick

module mcb_rr_pick #(
    parameter integer N       = 128,
    parameter integer INDEX_W = (N > 1) ? $clog2(N) : 1,
    parameter integer RECHECK = 0
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [      N-1:0] request,
    input  wire               take,
    output wire               load,
    output reg  [INDEX_W-1:0] load_index,
    output reg                pick_valid,
    output reg  [INDEX_W-1:0] pick_index
);

  // Refill when empty or taken. With RECHECK set, a held pick whose request has gone is
  // replaced too, for callers whose request bits can clear without a take.
  wire held_gone = (RECHECK != 0) && pick_valid && !request[pick_index];
  wire refill = !pick_valid || take || held_gone;

  // Hide the pick being taken, as its request bit clears a cycle later
  reg [N-1:0] taken_mask;
  always @* begin
    taken_mask = {N{1'b0}};
    if (take) begin
      taken_mask[pick_index] = 1'b1;
    end
  end

  wire [N-1:0] open_request = request & ~taken_mask;

  // Requests at or above the pointer win before those below it
  reg  [N-1:0] above_q;
  wire [N-1:0] open_above = open_request & above_q;
  wire [N-1:0] first_above = open_above & ~(open_above - 1'b1);
  wire [N-1:0] first_any = open_request & ~(open_request - 1'b1);
  wire [N-1:0] winner = (open_above != {N{1'b0}}) ? first_above : first_any;

  assign load = refill && (open_request != {N{1'b0}});

  // Encode the one-hot winner
  always @* begin : encode
    integer i;
    load_index = {INDEX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      load_index = load_index | (winner[i] ? i[INDEX_W-1:0] : {INDEX_W{1'b0}});
    end
  end

  // Move the pointer past each loaded winner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q    <= {N{1'b1}};
      pick_valid <= 1'b0;
      pick_index <= {INDEX_W{1'b0}};
    end else if (refill) begin
      pick_valid <= load;
      if (load) begin
        above_q    <= ~(winner | (winner - 1'b1));
        pick_index <= load_index;
      end
    end
  end

endmodule
