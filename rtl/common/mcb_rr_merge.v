// Round-robin stream merge with a held grant

module mcb_rr_merge #(
    parameter integer N     = 2,
    parameter integer WIDTH = 128,
    parameter integer SEL_W = 1
) (
    input wire clk,
    input wire rst_n,

    // Sources
    input  wire [      N-1:0] in_valid,
    output wire [      N-1:0] in_ready,
    input  wire [N*WIDTH-1:0] in_data,

    // Merged stream and the index of its source
    output wire             out_valid,
    input  wire             out_ready,
    output reg  [WIDTH-1:0] out_data,
    output reg  [SEL_W-1:0] out_source
);

  // Keep the shown source until it is taken, so the payload stays stable. A source must hold
  // its valid until taken, so the held grant still names a requester.
  reg          hold_q;
  reg  [N-1:0] held_q;
  wire [N-1:0] arb_req = hold_q ? held_q : in_valid;
  wire [N-1:0] grant;

  mcb_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .advance(out_valid && out_ready),
      .grant  (grant)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      held_q <= {N{1'b0}};
    end else begin
      hold_q <= out_valid && !out_ready;
      held_q <= grant;
    end
  end

  assign out_valid = |(grant & in_valid);
  assign in_ready  = grant & {N{out_ready}};

  // Select the granted payload
  always @* begin : select
    integer i;
    out_data   = {WIDTH{1'b0}};
    out_source = {SEL_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        out_data   = in_data[i*WIDTH+:WIDTH];
        out_source = i[SEL_W-1:0];
      end
    end
  end

endmodule
