// Tracker output merge

module mcb_out_tracker_merge #(
    parameter integer N = 2,
    parameter integer W = 8
) (
    input  wire           clk,
    input  wire           rst_n,
    input  wire [  N-1:0] in_valid,
    output wire [  N-1:0] in_ready,
    input  wire [N*W-1:0] in_data,
    output wire           out_valid,
    input  wire           out_ready,
    output reg  [  W-1:0] out_data
);

  wire [N-1:0] rr_grant;
  wire [N-1:0] grant;
  reg          lock_q;
  reg  [N-1:0] lock_grant_q;

  mcb_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (in_valid),
      .advance(out_valid && out_ready && !lock_q),
      .grant  (rr_grant)
  );

  // Keep the winner while the output waits, so the payload holds still
  assign grant = lock_q ? lock_grant_q : rr_grant;
  assign out_valid = |(in_valid & grant);
  assign in_ready = grant & {N{out_ready}};

  always @* begin : select
    integer i;
    out_data = {W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      out_data = out_data | (grant[i] ? in_data[i*W+:W] : {W{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      lock_grant_q <= {N{1'b0}};
    end else begin
      lock_q <= out_valid && !out_ready;
      lock_grant_q <= grant;
    end
  end

endmodule
