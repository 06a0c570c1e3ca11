// Snoop engine registered entry pick

module mcb_snoop_engine_pick #(
    parameter integer N = 64
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [        N-1:0] cand,
    input  wire [        N-1:0] drop,
    output wire                 pick_valid,
    output wire [$clog2(N)-1:0] pick_idx
);

  localparam integer IdxW = $clog2(N);

  wire [N-1:0] req = cand & ~drop;
  wire [N-1:0] grant;

  // Rotate priority every cycle
  mcb_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(1'b1),
      .grant  (grant)
  );

  // Encode the one-hot grant
  reg [IdxW-1:0] grant_idx;
  integer i;

  always @* begin
    grant_idx = {IdxW{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        grant_idx = grant_idx | i[IdxW-1:0];
      end
    end
  end

  // Register the pick for the next cycle
  reg            pick_valid_q;
  reg [IdxW-1:0] pick_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_idx_q   <= {IdxW{1'b0}};
    end else begin
      pick_valid_q <= |req;
      pick_idx_q   <= grant_idx;
    end
  end

  assign pick_valid = pick_valid_q;
  assign pick_idx   = pick_idx_q;

endmodule
